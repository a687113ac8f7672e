-f rtl/common/common.f
-f dv/macros/macros.f
rtl/chx_pkg.sv
rtl/chx_tag_pipe_arb.sv
rtl/chx_tag_pipe_tagq.sv
rtl/chx_tag_pipe_state.sv
rtl/chx_tag_pipe_victim.sv
rtl/chx_tag_pipe_snoop.sv
rtl/chx_tag_pipe_snoop_queue.sv
rtl/chx_tag_pipe_resolve.sv
rtl/chx_tag_pipe.sv
rtl/chx_data_array.sv
-f rtl/common/chk/common_chk.f
rtl/chk/chx_tag_pipe_chk.sv
rtl/chk/chx_tag_pipe_wdb_chk.sv
rtl/chk/chx_tag_pipe_inv_chk.sv
rtl/chk/chx_tag_pipe_snoop_queue_chk.sv
rtl/chk/chx_data_array_chk.sv
+incdir+dv/unit/tag_pipe

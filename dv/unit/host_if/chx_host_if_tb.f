-f rtl/common/common.f
-f rtl/common/chk/common_chk.f
-f dv/macros/macros.f
rtl/chx_pkg.sv
rtl/chx_host_if_vio_queue.sv
rtl/chx_host_if_d2h_credit.sv
rtl/chx_host_if_age.sv
rtl/chx_host_if_h2d.sv
rtl/chx_host_if_d2h.sv
rtl/chx_host_if.sv
dv/unit/host_if/chx_host_if_tb.sv
rtl/chk/chx_host_if_chk.sv
rtl/chk/chx_host_if_h2d_chk.sv
rtl/chk/chx_host_if_vio_queue_chk.sv
rtl/chk/chx_host_if_d2h_chk.sv

-f dv/unit/tag_pipe/chx_tag_pipe_dut.f
dv/unit/tag_pipe/chx_tag_pipe_tb.sv

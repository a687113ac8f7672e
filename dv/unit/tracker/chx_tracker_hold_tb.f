-f dv/unit/tracker/chx_tracker_dut.f
dv/unit/tracker/chx_tracker_hold_tb.sv

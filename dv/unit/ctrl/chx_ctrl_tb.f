-f rtl/common/common.f
-f rtl/common/chk/common_chk.f
rtl/chx_pkg.sv
rtl/chx_ctrl_walk.sv
rtl/chx_ctrl_drain.sv
rtl/chx_ctrl_vlog.sv
rtl/chx_ctrl_stats.sv
rtl/chx_ctrl_regs.sv
rtl/chx_ctrl.sv
dv/unit/ctrl/chx_ctrl_tb.sv
rtl/chk/chx_ctrl_chk.sv
rtl/chk/chx_ctrl_walk_chk.sv
rtl/chk/chx_ctrl_drain_chk.sv

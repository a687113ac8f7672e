-f rtl/common/common.f
-f rtl/common/chk/common_chk.f
rtl/chx_pkg.sv
rtl/chx_snoop_engine_dispatch.sv
rtl/chx_snoop_engine_rsp.sv
rtl/chx_snoop_engine_rules.sv
rtl/chx_snoop_engine.sv
rtl/chk/chx_snoop_engine_chk.sv
rtl/chk/chx_snoop_engine_rules_chk.sv
rtl/chk/chx_snoop_engine_ref.sv
rtl/chk/chx_snoop_engine_inv_chk.sv
dv/unit/snoop/chx_snoop_engine_tb.sv

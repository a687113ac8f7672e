-f rtl/chx_dcoh.f
-f rtl/chx_dcoh_chk.f
-f dv/macros/macros.f
+incdir+dv/tests
dv/tb/chx_tb_pkg.sv
dv/tb/chx_model_dpi_pkg.sv
dv/tb/chx_tb_host.sv
dv/tb/chx_tb_axi.sv
dv/tb/chx_tb_apb.sv
dv/tb/chx_tb_cov.sv
dv/tb/chx_tb_bound.sv
dv/tb/tb.sv

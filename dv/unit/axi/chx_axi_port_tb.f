-f rtl/common/common.f
-f rtl/common/chk/common_chk.f
-f dv/macros/macros.f
rtl/chx_pkg.sv
rtl/chx_axi_order_list.sv
rtl/chx_axi_split.sv
rtl/chx_axi_rdb.sv
rtl/chx_axi_offer.sv
rtl/chx_axi_wdb.sv
rtl/chx_axi_wdb_arb.sv
rtl/chx_axi_pull.sv
rtl/chx_axi_bresp.sv
rtl/chx_axi_port.sv
rtl/chk/chx_axi_order_list_chk.sv
rtl/chk/chx_axi_split_chk.sv
rtl/chk/chx_axi_rdb_chk.sv
rtl/chk/chx_axi_wdb_chk.sv
rtl/chk/chx_axi_wdb_arb_chk.sv
rtl/chk/chx_axi_pull_chk.sv
rtl/chk/chx_axi_bresp_chk.sv
rtl/chk/chx_axi_port_chk.sv
rtl/chk/chx_axi_order_list_inv_chk.sv
rtl/chk/chx_axi_bresp_inv_chk.sv
rtl/chk/chx_axi_port_inv_chk.sv
dv/unit/axi/chx_axi_port_tb.sv

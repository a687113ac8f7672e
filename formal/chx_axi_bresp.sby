[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top chx_axi_bresp_props chx_pkg.sv chx_find_first.sv chx_rr_arb.sv chx_axi_order_list.sv chx_axi_bresp.sv chx_axi_bresp_props.sv
prep -top chx_axi_bresp_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_rr_arb.sv
../rtl/chx_axi_order_list.sv
../rtl/chx_axi_bresp.sv
chx_axi_bresp_props.sv

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 104

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top chx_axi_wdb_arb_props chx_pkg.sv chx_axi_wdb_arb.sv chx_axi_wdb_arb_props.sv
prep -top chx_axi_wdb_arb_props

[files]
../rtl/chx_pkg.sv
../rtl/chx_axi_wdb_arb.sv
chx_axi_wdb_arb_props.sv

[tasks]
prove_e4_i2 prove e4_i2
cover_e4_i2 cover e4_i2

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
e4_i2: read_slang --top chx_axi_order_list_props -G ENTRIES=4 -G IDS=2 chx_axi_order_list.sv chx_axi_order_list_props.sv
prep -top chx_axi_order_list_props

[files]
../rtl/chx_axi_order_list.sv
chx_axi_order_list_props.sv

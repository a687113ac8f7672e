[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 110

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top chx_axi_wdb_share_props -G BOUND=5 -G TRACKER_PERIODS=4 -G TRACKER_CYCLES=80 chx_pkg.sv chx_tag_pipe_arb.sv chx_axi_wdb_arb.sv chx_axi_wdb_share_props.sv
prep -top chx_axi_wdb_share_props

[files]
../rtl/chx_pkg.sv
../rtl/chx_tag_pipe_arb.sv
../rtl/chx_axi_wdb_arb.sv
chx_axi_wdb_share_props.sv

[tasks]
prove_entries4 prove entries4
cover_entries4 cover entries4

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
entries4: read_slang --top chx_snoop_engine_dispatch_props -G ENTRIES=4 chx_pkg.sv chx_fifo.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_dispatch_props.sv
prep -top chx_snoop_engine_dispatch_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_fifo.sv
../rtl/chx_snoop_engine_dispatch.sv
chx_snoop_engine_dispatch_props.sv

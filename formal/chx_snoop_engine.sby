[tasks]
prove_once once prove
prove_bound bound prove
cover_once once cover
cover_bound bound cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
once: read_slang --top chx_snoop_engine_props -G ENTRIES=2 -G BOUND=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_rsp.sv chx_snoop_engine_rules.sv chx_snoop_engine.sv chx_snoop_engine_ref.sv chx_snoop_engine_props.sv
bound: read_slang --top chx_snoop_engine_props -G ENTRIES=2 -G BOUND=3 -G HEAD_MODEL=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_rsp.sv chx_snoop_engine_rules.sv chx_snoop_engine.sv chx_snoop_engine_ref.sv chx_snoop_engine_props.sv
prep -top chx_snoop_engine_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_fifo.sv
../rtl/common/chx_find_first.sv
../rtl/chx_snoop_engine_dispatch.sv
../rtl/chx_snoop_engine_rsp.sv
../rtl/chx_snoop_engine_rules.sv
../rtl/chx_snoop_engine.sv
../rtl/chk/chx_snoop_engine_ref.sv
chx_snoop_engine_props.sv

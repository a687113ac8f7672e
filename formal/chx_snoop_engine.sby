[tasks]
prove_once
prove_bound
cover_once
cover_bound

[options]
prove_once: mode prove
prove_bound: mode prove
cover_once: mode cover
cover_once: depth 24
cover_bound: mode cover
cover_bound: depth 24

[engines]
prove_once: abc pdr
prove_bound: abc pdr
cover_once: smtbmc yices
cover_bound: smtbmc yices

[script]
prove_once: read_slang --top chx_snoop_engine_props -G ENTRIES=2 -G BOUND=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_rr_arb.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_rsp.sv chx_snoop_engine_rules.sv chx_snoop_engine.sv chx_snoop_engine_ref.sv chx_snoop_engine_props.sv
cover_once: read_slang --top chx_snoop_engine_props -G ENTRIES=2 -G BOUND=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_rr_arb.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_rsp.sv chx_snoop_engine_rules.sv chx_snoop_engine.sv chx_snoop_engine_ref.sv chx_snoop_engine_props.sv
prove_bound: read_slang --top chx_snoop_engine_props -G ENTRIES=2 -G BOUND=4 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_rr_arb.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_rsp.sv chx_snoop_engine_rules.sv chx_snoop_engine.sv chx_snoop_engine_ref.sv chx_snoop_engine_props.sv
cover_bound: read_slang --top chx_snoop_engine_props -G ENTRIES=2 -G BOUND=4 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_rr_arb.sv chx_snoop_engine_dispatch.sv chx_snoop_engine_rsp.sv chx_snoop_engine_rules.sv chx_snoop_engine.sv chx_snoop_engine_ref.sv chx_snoop_engine_props.sv
prep -top chx_snoop_engine_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_fifo.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_rr_arb.sv
../rtl/chx_snoop_engine_dispatch.sv
../rtl/chx_snoop_engine_rsp.sv
../rtl/chx_snoop_engine_rules.sv
../rtl/chx_snoop_engine.sv
../rtl/chk/chx_snoop_engine_ref.sv
chx_snoop_engine_props.sv

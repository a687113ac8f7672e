[tasks]
prove_e4_r2
cover

[options]
prove_e4_r2: mode prove
cover: mode cover
cover: depth 16

[engines]
prove_e4_r2: abc pdr
cover: smtbmc yices

[script]
prove_e4_r2: read_slang --top chx_tracker_limit_props -G ENTRIES=4 -G EVICT_RESERVE=2 chx_pkg.sv chx_find_first.sv chx_tracker_tokens.sv chx_tracker_limit_props.sv
cover: read_slang --top chx_tracker_limit_props -G ENTRIES=4 -G EVICT_RESERVE=2 chx_pkg.sv chx_find_first.sv chx_tracker_tokens.sv chx_tracker_limit_props.sv
prep -top chx_tracker_limit_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/chx_tracker_tokens.sv
chx_tracker_limit_props.sv

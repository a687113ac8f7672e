[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top chx_tag_pipe_arb_props -G BOUND=5 -G NEW_PERIODS=7 -G TRACKER_PERIODS=2 chx_pkg.sv chx_tag_pipe_arb.sv chx_tag_pipe_arb_props.sv
prep -top chx_tag_pipe_arb_props

[files]
../rtl/chx_pkg.sv
../rtl/chx_tag_pipe_arb.sv
chx_tag_pipe_arb_props.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top chx_tag_pipe_state_props chx_pkg.sv chx_find_first.sv chx_rr_arb.sv chx_tag_pipe_victim.sv chx_tag_pipe_snoop.sv chx_tag_pipe_resolve.sv chx_tag_pipe_state.sv chx_tag_pipe_state_props.sv
prep -top chx_tag_pipe_state_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_rr_arb.sv
../rtl/chx_tag_pipe_victim.sv
../rtl/chx_tag_pipe_snoop.sv
../rtl/chx_tag_pipe_resolve.sv
../rtl/chx_tag_pipe_state.sv
chx_tag_pipe_state_props.sv

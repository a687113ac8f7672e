[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top chx_tracker_progress_props -G ENTRIES=2 -G BOUND=9 chx_pkg.sv chx_find_first.sv chx_rr_arb.sv chx_fifo.sv chx_tracker_entry.sv chx_tracker_issue.sv chx_tracker_progress_props.sv
prep -top chx_tracker_progress_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_rr_arb.sv
../rtl/common/chx_fifo.sv
../rtl/chx_tracker_entry.sv
../rtl/chx_tracker_issue.sv
chx_tracker_progress_props.sv

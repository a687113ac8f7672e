[tasks]
prove_entries4
cover_entries4

[options]
prove_entries4: mode prove
cover_entries4: mode cover
cover_entries4: depth 24

[engines]
prove_entries4: abc pdr
cover_entries4: smtbmc yices

[script]
read_slang --top chx_tracker_issue_props -G ENTRIES=4 -G BOUND=6 chx_pkg.sv chx_find_first.sv chx_rr_arb.sv chx_fifo.sv chx_tracker_issue.sv chx_tracker_issue_props.sv
prep -top chx_tracker_issue_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_rr_arb.sv
../rtl/common/chx_fifo.sv
../rtl/chx_tracker_issue.sv
chx_tracker_issue_props.sv

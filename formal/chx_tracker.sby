[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top chx_tracker_props -G ENTRIES=4 chx_pkg.sv chx_find_first.sv chx_rr_arb.sv chx_fifo.sv chx_tracker_cam.sv chx_tracker_drain.sv chx_tracker_entry.sv chx_tracker_host.sv chx_tracker_issue.sv chx_tracker_snoop_list.sv chx_tracker_tokens.sv chx_tracker_vio.sv chx_tracker.sv chx_tracker_props.sv
prep -top chx_tracker_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_rr_arb.sv
../rtl/common/chx_fifo.sv
../rtl/chx_tracker_cam.sv
../rtl/chx_tracker_drain.sv
../rtl/chx_tracker_entry.sv
../rtl/chx_tracker_host.sv
../rtl/chx_tracker_issue.sv
../rtl/chx_tracker_snoop_list.sv
../rtl/chx_tracker_tokens.sv
../rtl/chx_tracker_vio.sv
../rtl/chx_tracker.sv
chx_tracker_props.sv

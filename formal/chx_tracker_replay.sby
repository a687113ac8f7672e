[tasks]
prove_lists
bmc_snoops
cover

[options]
prove_lists: mode prove
bmc_snoops: mode bmc
bmc_snoops: depth 24
cover: mode cover
cover: depth 24

[engines]
prove_lists: abc pdr
bmc_snoops: smtbmc yices
cover: smtbmc yices

[script]
prove_lists: read_slang --top chx_tracker_replay_props -G SNOOPS=0 chx_pkg.sv chx_tracker_entry.sv chx_tracker_replay_props.sv
bmc_snoops: read_slang --top chx_tracker_replay_props -G SNOOPS=1 -G LIST_MAX=1 chx_pkg.sv chx_tracker_entry.sv chx_tracker_replay_props.sv
cover: read_slang --top chx_tracker_replay_props -G SNOOPS=1 chx_pkg.sv chx_tracker_entry.sv chx_tracker_replay_props.sv
prep -top chx_tracker_replay_props

[files]
../rtl/chx_pkg.sv
../rtl/chx_tracker_entry.sv
chx_tracker_replay_props.sv

[tasks]
bmc_progress
bmc_offer
cover

[options]
bmc_progress: mode bmc
bmc_progress: depth 24
bmc_offer: mode bmc
bmc_offer: depth 20
cover: mode cover
cover: depth 24

[engines]
bmc_progress: smtbmc bitwuzla
bmc_offer: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc_progress: read_slang --top chx_tracker_deadlock_props -G ENTRIES=4 -G EVICT_RESERVE=2 -G HOST_BOUND=2 -G RETRY_BOUND=2 -G PROGRESS_BOUND=7 -G CHECK_OFFER=0 chx_pkg.sv chx_find_first.sv chx_tracker_tokens.sv chx_tracker_deadlock_props.sv
bmc_offer: read_slang --top chx_tracker_deadlock_props -G ENTRIES=4 -G EVICT_RESERVE=2 -G HOST_BOUND=2 -G RETRY_BOUND=2 -G OFFER_BOUND=4 -G CHECK_PROGRESS=0 chx_pkg.sv chx_find_first.sv chx_tracker_tokens.sv chx_tracker_deadlock_props.sv
cover: read_slang --top chx_tracker_deadlock_props -G ENTRIES=4 -G EVICT_RESERVE=2 -G HOST_BOUND=2 -G RETRY_BOUND=2 -G PROGRESS_BOUND=7 -G OFFER_BOUND=4 chx_pkg.sv chx_find_first.sv chx_tracker_tokens.sv chx_tracker_deadlock_props.sv
prep -top chx_tracker_deadlock_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_find_first.sv
../rtl/chx_tracker_tokens.sv
chx_tracker_deadlock_props.sv

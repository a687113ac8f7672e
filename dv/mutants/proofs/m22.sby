[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top chx_evict_engine_miter chx_pkg.sv chx_find_first.sv chx_rr_arb.sv chx_ram_1r1w.sv chx_evict_engine_send.sv chx_evict_engine.sv chx_evict_engine_mutant.sv chx_evict_engine_miter.sv
prep -top chx_evict_engine_miter

[files]
../../../rtl/chx_pkg.sv
../../../rtl/common/chx_find_first.sv
../../../rtl/common/chx_rr_arb.sv
../../../rtl/common/chx_ram_1r1w.sv
../../../rtl/chx_evict_engine_send.sv
../../../rtl/chx_evict_engine.sv
chx_evict_engine_mutant.sv
chx_evict_engine_miter.sv

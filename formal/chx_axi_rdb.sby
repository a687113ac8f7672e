[tasks]
prove_order order prove
prove_beats beats prove
prove_bound bound prove
cover_order order cover
cover_bound bound cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
order: read_slang --top chx_axi_rdb_props -G BOUND=-1 -G ORDER=1 -G BEATS=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_ram_1r1w.sv chx_axi_order_list.sv chx_axi_offer.sv chx_axi_rdb.sv chx_axi_rdb_props.sv
beats: read_slang --top chx_axi_rdb_props -G BOUND=-1 -G ORDER=0 -G BEATS=1 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_ram_1r1w.sv chx_axi_order_list.sv chx_axi_offer.sv chx_axi_rdb.sv chx_axi_rdb_props.sv
bound: read_slang --top chx_axi_rdb_props -G BOUND=2 -G ORDER=0 -G BEATS=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_ram_1r1w.sv chx_axi_order_list.sv chx_axi_offer.sv chx_axi_rdb.sv chx_axi_rdb_props.sv
prep -top chx_axi_rdb_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_fifo.sv
../rtl/common/chx_find_first.sv
../rtl/common/chx_ram_1r1w.sv
../rtl/chx_axi_order_list.sv
../rtl/chx_axi_offer.sv
../rtl/chx_axi_rdb.sv
chx_axi_rdb_props.sv

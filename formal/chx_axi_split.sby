[tasks]
prove_read read prove
prove_write write prove
cover_read read cover
cover_write write cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read: read_slang --top chx_axi_split_props -G WRITE=0 -G BOUND=0 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_axi_split.sv chx_axi_split_props.sv
write: read_slang --top chx_axi_split_props -G WRITE=1 -G BOUND=1 chx_pkg.sv chx_fifo.sv chx_find_first.sv chx_axi_split.sv chx_axi_split_props.sv
prep -top chx_axi_split_props

[files]
../rtl/chx_pkg.sv
../rtl/common/chx_fifo.sv
../rtl/common/chx_find_first.sv
../rtl/chx_axi_split.sv
chx_axi_split_props.sv

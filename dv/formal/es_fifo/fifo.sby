# One FIFO of the elastic store at 12 slots and a depth of 4. The proof is
# unbounded, by k-induction, and the cover task shows that its checks fire.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_es_pkg.sv fzo_ram_1r1w.sv fzo_es_mem.sv fzo_es_wr.sv fzo_es_rd.sv fzo_es_fifo_formal.sv --top fzo_es_fifo_formal
prep -top fzo_es_fifo_formal
memory_map
opt -fast
async2sync

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/es/fzo_es_pkg.sv
../../../rtl/common/fzo_ram_1r1w.sv
../../../rtl/es/fzo_es_mem.sv
../../../rtl/es/fzo_es_wr.sv
../../../rtl/es/fzo_es_rd.sv
fzo_es_fifo_formal.sv

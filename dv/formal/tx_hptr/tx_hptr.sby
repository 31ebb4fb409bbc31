[tasks]
prove
cover_bmc

[options]
prove: mode prove
prove: depth 20
cover_bmc: mode cover
cover_bmc: depth 60

[engines]
prove: smtbmc yices
cover_bmc: smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_tx_pkg.sv fzo_tx_hptr.sv fzo_ptr_seq_pkg.sv fzo_tx_hptr_slot_formal.sv --top fzo_tx_hptr_slot_formal
prep -top fzo_tx_hptr_slot_formal
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/tx/fzo_tx_pkg.sv
../../../rtl/tx/fzo_tx_hptr.sv
../../chk/fzo_ptr_seq_pkg.sv
fzo_tx_hptr_slot_formal.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 72
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_tx_lpg_pkg.sv fzo_tx_lpg_j2.sv fzo_tx_lpg_j2_formal.sv --top fzo_tx_lpg_j2_formal
prep -top fzo_tx_lpg_j2_formal
memory_map
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/tx/fzo_tx_lpg_pkg.sv
../../../rtl/tx/fzo_tx_lpg_j2.sv
fzo_tx_lpg_j2_formal.sv

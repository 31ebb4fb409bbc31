[tasks]
prove
cover_bmc

[options]
prove: mode prove
cover_bmc: mode cover
cover_bmc: depth 24

[engines]
prove: abc pdr
cover_bmc: smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_ptr_pkg.sv fzo_rx_lpi_pkg.sv fzo_ptr_class.sv fzo_ptr_fsm.sv fzo_rx_lpi_trib_formal.sv --top fzo_rx_lpi_trib_formal
prep -top fzo_rx_lpi_trib_formal
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/common/fzo_ptr_pkg.sv
../../../rtl/lpi/fzo_rx_lpi_pkg.sv
../../../rtl/common/fzo_ptr_class.sv
../../../rtl/common/fzo_ptr_fsm.sv
fzo_rx_lpi_trib_formal.sv

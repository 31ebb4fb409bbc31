[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_trace_pkg.sv fzo_rx_lpm_pkg.sv fzo_rx_hpm_filt.sv fzo_trace_frame.sv fzo_trace_check.sv fzo_rx_lpm_upd.sv fzo_rx_lpm_record.sv fzo_rx_lpm_record_formal.sv --top fzo_rx_lpm_record_formal
prep -top fzo_rx_lpm_record_formal
async2sync
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/common/fzo_trace_pkg.sv
../../../rtl/lpm/fzo_rx_lpm_pkg.sv
../../../rtl/hpm/fzo_rx_hpm_filt.sv
../../../rtl/common/fzo_trace_frame.sv
../../../rtl/common/fzo_trace_check.sv
../../../rtl/lpm/fzo_rx_lpm_upd.sv
../../../rtl/lpm/fzo_rx_lpm_record.sv
fzo_rx_lpm_record_formal.sv

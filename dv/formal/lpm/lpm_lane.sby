[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D FZO_TRACK_ENTRY=37 fzo_pkg.sv fzo_trace_pkg.sv fzo_rx_lpm_pkg.sv fzo_ram_1r1w_one_entry.sv fzo_ram_sp_one_entry.sv fzo_lane_mem.sv fzo_rx_hpm_filt.sv fzo_trace_frame.sv fzo_trace_check.sv fzo_rx_lpm_upd.sv fzo_rx_lpm_record.sv fzo_rx_lpm_lane.sv fzo_rx_lpm_lane_formal.sv --top fzo_rx_lpm_lane_formal
prep -top fzo_rx_lpm_lane_formal
setundef -undriven -anyseq
async2sync
memory_map
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/common/fzo_trace_pkg.sv
../../../rtl/lpm/fzo_rx_lpm_pkg.sv
../common/fzo_ram_1r1w_one_entry.sv
../common/fzo_ram_sp_one_entry.sv
../../../rtl/common/fzo_lane_mem.sv
../../../rtl/hpm/fzo_rx_hpm_filt.sv
../../../rtl/common/fzo_trace_frame.sv
../../../rtl/common/fzo_trace_check.sv
../../../rtl/lpm/fzo_rx_lpm_upd.sv
../../../rtl/lpm/fzo_rx_lpm_record.sv
../../../rtl/lpm/fzo_rx_lpm_lane.sv
fzo_rx_lpm_lane_formal.sv

[options]
mode prove
depth 75

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_trace_pkg.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_2048x39.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fzo_ram_sp.sv fzo_ram_1r1w.sv fzo_lane_mem.sv fzo_lane_mem_chk.sv fzo_tx_lpg_pkg.sv fzo_tx_lpg_flags.sv fzo_tx_lpg_poh.sv fzo_tx_lpg_lane.sv fzo_ptr_seq_pkg.sv fzo_tx_lpg_trib_formal.sv --top fzo_tx_lpg_trib_formal
prep -top fzo_tx_lpg_trib_formal
memory_map
opt -fast
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/common/fzo_trace_pkg.sv
../../../rtl/asap7/fakeram7_64x21.sv
../../../rtl/asap7/fakeram7_64x25.sv
../../../rtl/asap7/fakeram7_64x28.sv
../../../rtl/asap7/fakeram7_128x64.sv
../../../rtl/asap7/fakeram7_256x32.sv
../../../rtl/asap7/fakeram7_256x34.sv
../../../rtl/asap7/fakeram7_2048x39.sv
../../../rtl/asap7/fakeram7_64x256.sv
../../../rtl/asap7/fakeram7_256x256.sv
../../../rtl/asap7/fakeregfile_32x46.sv
../../../rtl/asap7/fakeregfile_64x64.sv
../../../rtl/asap7/fakeregfile_128x64.sv
../../../rtl/common/fzo_ram_sp.sv
../../../rtl/common/fzo_ram_1r1w.sv
../../../rtl/common/fzo_lane_mem.sv
../../chk/fzo_lane_mem_chk.sv
../../../rtl/tx/fzo_tx_lpg_pkg.sv
../../../rtl/tx/fzo_tx_lpg_flags.sv
../../../rtl/tx/fzo_tx_lpg_poh.sv
../../../rtl/tx/fzo_tx_lpg_lane.sv
../../chk/fzo_ptr_seq_pkg.sv
fzo_tx_lpg_trib_formal.sv

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G BANKS=3 -G FORWARD=1 fzo_pkg.sv fzo_ram_sp.sv fzo_lane_mem.sv fzo_lane_mem_chk.sv fzo_lane_mem_formal.sv --top fzo_lane_mem_formal
prep -top fzo_lane_mem_formal
memory_map
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/common/fzo_ram_sp.sv
../../../rtl/common/fzo_lane_mem.sv
../../../dv/chk/fzo_lane_mem_chk.sv
fzo_lane_mem_formal.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL fzo_pkg.sv fzo_ram_sp.sv fzo_lane_mem.sv fzo_lane_mem_repeat_formal.sv --top fzo_lane_mem_repeat_formal
prep -top fzo_lane_mem_repeat_formal
memory_map
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/common/fzo_ram_sp.sv
../../../rtl/common/fzo_lane_mem.sv
fzo_lane_mem_repeat_formal.sv

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D FZO_TRACK_ENTRY=37 fzo_pkg.sv fzo_dcpm_pkg.sv fzo_ram_1r1w_one_entry.sv fzo_dcpm_trib_back.sv fzo_dcpm_trib_lane.sv fzo_dcpm_trib_formal.sv --top fzo_dcpm_trib_formal
prep -top fzo_dcpm_trib_formal
setundef -undriven -anyseq
async2sync
opt -fast

[files]
../../../rtl/pkg/fzo_pkg.sv
../../../rtl/dcpm/fzo_dcpm_pkg.sv
../common/fzo_ram_1r1w_one_entry.sv
../../../rtl/dcpm/fzo_dcpm_trib_back.sv
../../../rtl/dcpm/fzo_dcpm_trib_lane.sv
fzo_dcpm_trib_formal.sv

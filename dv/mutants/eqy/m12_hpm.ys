# =============================================================================
# m12_hpm.ys : path monitor miter for mutant 12 as an AIGER
# =============================================================================

# Mutant 12 turns the OR of the lane init flags into an AND. From the
# repository root:
#   mkdir -p build/mutfix/m12
#   sed -e '259s/|lane_init_busy/\&lane_init_busy/' \
#       -e 's/^module fzo_rx_hpm #/module fzo_rx_hpm_m12 #/' \
#       rtl/hpm/fzo_rx_hpm.sv > build/mutfix/m12/fzo_rx_hpm_m12.sv
#   yosys -q dv/mutants/eqy/m12_hpm.ys
#   yosys-abc -c "read_aiger build/mutfix/m12.aig; dprove"
# dprove must report that the networks are equivalent. Run it again with
# -G STS_NUM=192 added to read_slang for the full-size build.

read_slang -D FORMAL rtl/pkg/fzo_pkg.sv rtl/asap7/fakeram7_128x64.sv rtl/asap7/fakeram7_2048x39.sv rtl/asap7/fakeram7_256x256.sv rtl/asap7/fakeram7_256x32.sv rtl/asap7/fakeram7_256x34.sv rtl/asap7/fakeram7_64x21.sv rtl/asap7/fakeram7_64x25.sv rtl/asap7/fakeram7_64x256.sv rtl/asap7/fakeram7_64x28.sv rtl/asap7/fakeregfile_128x64.sv rtl/asap7/fakeregfile_32x46.sv rtl/asap7/fakeregfile_64x64.sv rtl/common/fzo_ram_sp.sv rtl/common/fzo_ram_1r1w.sv rtl/common/fzo_lane_mem.sv rtl/common/fzo_trace_mem.sv rtl/common/fzo_trace_pkg.sv rtl/common/fzo_trace_frame.sv rtl/common/fzo_trace_check.sv rtl/common/fzo_irq_reg.sv rtl/hpm/fzo_rx_hpm_pkg.sv rtl/hpm/fzo_rx_hpm_filt.sv rtl/hpm/fzo_rx_hpm_upd.sv rtl/hpm/fzo_rx_hpm_b3.sv rtl/hpm/fzo_rx_hpm_lane.sv rtl/hpm/fzo_rx_hpm_host.sv rtl/hpm/fzo_rx_hpm.sv build/mutfix/m12/fzo_rx_hpm_m12.sv dv/mutants/eqy/m12_hpm_miter.sv --top m12_hpm_miter
prep -top m12_hpm_miter
flatten
opt_clean
memory_map
opt -fast

# Bit-level model
chformal -lower
async2sync
dffunmap

# Start values are masked by the forced reset, so zero is as good as any
setundef -zero -init
setundef -undriven -anyseq
opt -fast -nosdff -nodffe
formalff -clk2ff
techmap
opt -fast -keepdc
abc -g AND
opt_clean
write_aiger -zinit build/mutfix/m12.aig

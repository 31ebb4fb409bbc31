# =============================================================================
# m15_soh.ys : section monitor miter for mutant 15 as an AIGER
# =============================================================================

# Mutant 15 resets k1_stb_q2 to 1. From the repository root:
#   mkdir -p build/mutfix/m15
#   sed -e "160s/k1_stb_q2  <= 1'b0;/k1_stb_q2  <= 1'b1;/" \
#       -e 's/^module fzo_rx_soh #/module fzo_rx_soh_m15 #/' \
#       rtl/soh/fzo_rx_soh.sv > build/mutfix/m15/fzo_rx_soh_m15.sv
#   yosys -q dv/mutants/eqy/m15_soh.ys
#   yosys-abc -c "read_aiger build/mutfix/m15.aig; dprove"
# dprove must report that the networks are equivalent.

read_slang -D FORMAL rtl/pkg/fzo_pkg.sv rtl/common/fzo_irq_reg.sv rtl/soh/fzo_rx_soh_b2.sv rtl/soh/fzo_rx_soh_j0.sv rtl/soh/fzo_rx_soh_aps.sv rtl/soh/fzo_rx_soh_s1.sv rtl/soh/fzo_rx_soh_evt.sv rtl/soh/fzo_rx_soh_regs.sv rtl/soh/fzo_rx_soh.sv build/mutfix/m15/fzo_rx_soh_m15.sv dv/mutants/eqy/m15_soh_miter.sv --top m15_soh_miter
prep -top m15_soh_miter
flatten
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
write_aiger -zinit build/mutfix/m15.aig

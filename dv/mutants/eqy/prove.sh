#!/usr/bin/env bash
# =============================================================================
# prove.sh : equivalence proofs of surviving mutants
# =============================================================================
# Each proof writes the mutated copy into build/, renames its module where a
# miter needs both, and must end in a proof of equivalence.
set -u
cd "$(dirname "$0")/../../.."
work=build/mutants_eqy
rm -rf "$work"
mkdir -p "$work"
export TMPDIR=/tmp
passed=0
failed=0

report() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
    echo "equivalent  mutant $1"
  else
    failed=$((failed + 1))
    echo "NOT PROVED  mutant $1, see $work/m$1.log"
  fi
}

# Miter proofs: yosys writes an AIGER miter, abc's dprove must close it
miter() {
  local id=$1 ys=$2 aig=$3
  yosys -q "$ys" >"$work/m$id.log" 2>&1 &&
    yosys-abc -c "read_aiger $aig; dprove" >>"$work/m$id.log" 2>&1 &&
    grep -q "Networks are equivalent" "$work/m$id.log"
  report "$id" $?
}

# ---- mutant 6: host link window loop ----------------------------------------
mkdir -p build/mutfix/m6/rtl/host
sed '265s/u < UNIT_NUM; u++/u <= UNIT_NUM; u++/' rtl/host/fzo_host_link.sv \
  >build/mutfix/m6/rtl/host/fzo_host_link.sv
eqy -f -d "$work/m6_eqy" dv/mutants/eqy/m6_host_link.eqy >"$work/m6.log" 2>&1
report 6 $?

# ---- mutant 12: path monitor init flag --------------------------------------
mkdir -p build/mutfix/m12
sed -e '259s/|lane_init_busy/\&lane_init_busy/' \
  -e 's/^module fzo_rx_hpm #/module fzo_rx_hpm_m12 #/' \
  rtl/hpm/fzo_rx_hpm.sv >build/mutfix/m12/fzo_rx_hpm_m12.sv
miter 12 dv/mutants/eqy/m12_hpm.ys build/mutfix/m12.aig

# ---- mutant 14: J0 mismatch reset value -------------------------------------
mkdir -p build/mutfix/m14
sed -e "283s/mismatch_q <= 1'b0;/mismatch_q <= 1'b1;/" \
  -e 's/^module fzo_rx_soh_j0 /module fzo_rx_soh_j0_m14 /' \
  rtl/soh/fzo_rx_soh_j0.sv >build/mutfix/m14/fzo_rx_soh_j0_m14.sv
miter 14 dv/mutants/eqy/m14_soh_j0.ys build/mutfix/m14.aig

# ---- mutant 15: K1 strobe reset value ---------------------------------------
mkdir -p build/mutfix/m15
sed -e "155s/k1_stb_q2  <= 1'b0;/k1_stb_q2  <= 1'b1;/" \
  -e 's/^module fzo_rx_soh #/module fzo_rx_soh_m15 #/' \
  rtl/soh/fzo_rx_soh.sv >build/mutfix/m15/fzo_rx_soh_m15.sv
miter 15 dv/mutants/eqy/m15_soh.ys build/mutfix/m15.aig

echo "$passed proved equivalent, $failed not proved"
[ "$failed" -eq 0 ]

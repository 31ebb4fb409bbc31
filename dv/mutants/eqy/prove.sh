#!/usr/bin/env bash
# =============================================================================
# prove.sh : equivalence proofs of surviving mutants
# =============================================================================
# Each proof writes the mutated copy into build/, renames its module where a
# miter needs both, and must end in a proof of equivalence.
#
# A proof is reused only when every file it reads (this script, its proof
# script, and each source named on its read lines) hashes to the value
# recorded in proved.sha256 when it last closed. Any other proof is run. With
# --record, the hashes of the proofs that close in this run are written back.
set -u
cd "$(dirname "$0")/../../.."
work=build/mutants_eqy
record=0
[ "${1:-}" = "--record" ] && record=1
manifest=dv/mutants/eqy/proved.sha256
rm -rf "$work"
mkdir -p "$work"
export TMPDIR=/tmp
passed=0
reused=0
failed=0

# Combined hash of the files one proof reads
inputs_hash() {
  local proof=$1 files
  files=$(grep -E '^\s*read_slang' "$proof" | tr ' ' '\n' | grep -E '\.sv$' |
    grep -v '^build/' | sort -u)
  # shellcheck disable=SC2086
  sha256sum dv/mutants/eqy/prove.sh "$proof" $files | sha256sum | cut -d' ' -f1
}

# True when the recorded hash of mutant $1 equals $2
recorded() {
  [ -f "$manifest" ] && grep -qx "$1 $2" "$manifest"
}

report() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
    echo "equivalent  mutant $1"
    [ $record -eq 1 ] && echo "$1 $3" >>"$work/proved.new"
  else
    failed=$((failed + 1))
    echo "NOT PROVED  mutant $1, see $work/m$1.log"
  fi
}

# Skips a proof whose inputs are unchanged since it last closed
reuse() {
  if [ $record -eq 0 ] && recorded "$1" "$2"; then
    passed=$((passed + 1))
    reused=$((reused + 1))
    echo "equivalent  mutant $1 (proof reused, every input file unchanged)"
    return 0
  fi
  return 1
}

# Miter proofs: yosys writes an AIGER miter, abc's dprove must close it
miter() {
  local id=$1 ys=$2 aig=$3 hash
  hash=$(inputs_hash "$ys")
  reuse "$id" "$hash" && return
  yosys -q "$ys" >"$work/m$id.log" 2>&1 &&
    yosys-abc -c "read_aiger $aig; dprove" >>"$work/m$id.log" 2>&1 &&
    grep -q "Networks are equivalent" "$work/m$id.log"
  report "$id" $? "$hash"
}

# ---- mutant 6: host link window loop ----------------------------------------
mkdir -p build/mutfix/m6/rtl/host
sed '265s/u < UNIT_NUM; u++/u <= UNIT_NUM; u++/' rtl/host/fzo_host_link.sv \
  >build/mutfix/m6/rtl/host/fzo_host_link.sv
hash=$(inputs_hash dv/mutants/eqy/m6_host_link.eqy)
if ! reuse 6 "$hash"; then
  eqy -f -d "$work/m6_eqy" dv/mutants/eqy/m6_host_link.eqy >"$work/m6.log" 2>&1
  report 6 $? "$hash"
fi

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
sed -e "160s/k1_stb_q2  <= 1'b0;/k1_stb_q2  <= 1'b1;/" \
  -e 's/^module fzo_rx_soh #/module fzo_rx_soh_m15 #/' \
  rtl/soh/fzo_rx_soh.sv >build/mutfix/m15/fzo_rx_soh_m15.sv
miter 15 dv/mutants/eqy/m15_soh.ys build/mutfix/m15.aig

if [ $record -eq 1 ] && [ "$failed" -eq 0 ]; then
  sort -n "$work/proved.new" >"$manifest"
  echo "recorded the input hashes in $manifest"
fi
echo "$passed proved equivalent ($reused reused), $failed not proved"
[ "$failed" -eq 0 ]

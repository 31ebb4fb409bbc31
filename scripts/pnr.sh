#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of one unit to detailed route
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

# Units past 40,000 cells at full size are laid out in the 12-slot build
sizes=(fzo_rx_frm:192 fzo_host:192 fzo_rx_soh:12 fzo_rx_hpi:12 fzo_rx_hpm:12
       fzo_es:12 fzo_rx_lpm:12 fzo_rx_lpi:12 fzo_dcpm:12 fzo_tx:12)

if [ $# -eq 0 ]; then
  failed=0
  for entry in "${sizes[@]}"; do
    bash "$0" "${entry%:*}" || failed=1
  done
  exit "$failed"
fi

design=$1
sts_num=${2:-}
for entry in "${sizes[@]}"; do
  if [ -z "$sts_num" ] && [ "${entry%:*}" = "$design" ]; then
    sts_num=${entry#*:}
  fi
done
[ -n "$sts_num" ] || { echo "pnr: no size for $design, give STS_NUM"; exit 1; }
variant=pnr_sts${sts_num}
work=$root/build/pnr
config=$root/syn/config.mk
summary=$work/${design}_${variant}.txt
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
export NUM_CORES=${NUM_CORES:-$(nproc)}

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
      DESIGN_NAME="$design" FLOW_VARIANT="$variant")
if [ "$sts_num" != 192 ]; then
  flow+=(VERILOG_TOP_PARAMS="STS_NUM $sts_num")
fi

# =============================================================================
# Flow to detailed route
# =============================================================================

timeout "${PNR_TIMEOUT:-4h}" "${flow[@]}" route ||
  { echo "pnr: flow failed or timed out for $design"; exit 1; }

results=$work/results/asap7/$design/$variant
logs=$work/logs/asap7/$design/$variant
[ -s "$results/5_route.odb" ] || { echo "pnr: no routed layout"; exit 1; }

# =============================================================================
# Sign-off report
# =============================================================================

# The routed layout is timed against the project's own constraints. The flow
# times recovery and removal at every step, and the report names them again,
# because the synthesis timing switches them off.
cp "$root/syn/constraint.sdc" "$results/5_signoff.sdc"
script=$work/report_${design}_${variant}.tcl
report=$work/report_${design}_${variant}.log
cat >"$script" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_signoff.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# Signal nets with a driver and a load, and those without wires
set nets 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr open
  }
}
puts "PNR nets $nets open $open"

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] == "CORE" && ![string match {*TAPCELL*} [$master getName]]
      && ![string match {FILLER*} [$master getName]] && ![string match {DECAP*} [$master getName]]} {
    incr cells
  }
}
puts "PNR cells $cells"
report_design_area

foreach corner {WC BC} {
  foreach delay {max min} {
    puts "PNR groups $corner $delay"
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 \
      -endpoint_path_count 1 -format end -no_line_splits
    puts "PNR paths $corner $delay"
    report_checks -scenes $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1 -slack_max 0 -format summary -no_line_splits
  }
}

if {[llength [get_clocks -quiet pclk]] > 0} {
  foreach {from to} {pclk clk clk pclk} {
    puts "PNR crossing $from $to"
    report_checks -scenes WC -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
      -group_path_count 1000 -endpoint_path_count 1 -format end -no_line_splits
  }
}
puts "PNR end"
EOF
"${flow[@]}" run RUN_SCRIPT="$script" >"$report" 2>&1 ||
  { echo "pnr: report failed, see $report"; exit 1; }
grep -q '^PNR end' "$report" || { echo "pnr: report cut short, see $report"; exit 1; }

# =============================================================================
# Summary
# =============================================================================

number() {
  [[ "$2" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "pnr: cannot read $1" >&2; exit 1; }
  echo "$2"
}

# Worst slack of each path group in one section, the recovery and removal
# checks in the asynchronous group
worst() {
  awk -v section="PNR groups $1 $2" -v want="$3" '
    /^PNR / { on = ($0 == section); next }
    on && /group / { group = $NF }
    on && /\((MET|VIOLATED)\)$/ {
      async = (group == "asynchronous")
      if ((want == "async") == async) {
        slack = $(NF-1) + 0
        if (!seen || slack < best) { best = slack; seen = 1 }
      }
    }
    END { if (seen) print best }' "$report"
}

crossing() {
  awk -v section="PNR crossing $1 $2" -v want="$3" '
    /^PNR / { on = ($0 == section); next }
    on && /\((MET|VIOLATED)\)$/ {
      n++; slack = $(NF-1) + 0
      if (n == 1 || slack < best) best = slack
    }
    END { if (want == "count") print n + 0; else if (n) print best }' "$report"
}

read -r nets open < <(awk '$1 == "PNR" && $2 == "nets" { print $3, $5 }' "$report")
nets=$(number "net count" "${nets:-}")
open=$(number "unrouted nets" "${open:-}")
drc=$(number "router DRC count" \
  "$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" | tail -1)")

setup_wc=$(number "WC setup slack" "$(worst WC max data)")
hold_wc=$(number "WC hold slack" "$(worst WC min data)")
setup_bc=$(number "BC setup slack" "$(worst BC max data)")
hold_bc=$(number "BC hold slack" "$(worst BC min data)")
recovery_wc=$(number "WC recovery slack" "$(worst WC max async)")
removal_wc=$(number "WC removal slack" "$(worst WC min async)")
recovery_bc=$(number "BC recovery slack" "$(worst BC max async)")
removal_bc=$(number "BC removal slack" "$(worst BC min async)")

cells=$(number "cell count" "$(awk '$1 == "PNR" && $2 == "cells" { print $3 }' "$report")")
area=$(sed -n 's/^Design area \([0-9.]*\) um^2 \([0-9]*\)% utilization.*/\1, \2/p' "$report" | tail -1)

{
  printf '%-34s %s\n' "Design" "$design" \
    "Build" "STS_NUM = $sts_num" \
    "Commit" "$(git -C "$root" rev-parse --short HEAD)$(git -C "$root" diff --quiet HEAD -- rtl syn || echo ' (modified)')" \
    "Standard cells" "$cells" \
    "Design area (um2, utilization %)" "${area:--}" \
    "Signal nets" "$nets" \
    "Unrouted nets" "$open" \
    "Router DRC violations" "$drc" \
    "Worst setup slack WC (ps)" "$setup_wc" \
    "Worst hold slack WC (ps)" "$hold_wc" \
    "Worst setup slack BC (ps)" "$setup_bc" \
    "Worst hold slack BC (ps)" "$hold_bc" \
    "Worst recovery slack WC (ps)" "$recovery_wc" \
    "Worst removal slack WC (ps)" "$removal_wc" \
    "Worst recovery slack BC (ps)" "$recovery_bc" \
    "Worst removal slack BC (ps)" "$removal_bc"
  if grep -q '^PNR crossing' "$report"; then
    printf '%-34s %s\n' \
      "Crossing pclk to clk (endpoints)" "$(crossing pclk clk count)" \
      "Crossing pclk to clk, WC (ps)" "$(crossing pclk clk slack)" \
      "Crossing clk to pclk (endpoints)" "$(crossing clk pclk count)" \
      "Crossing clk to pclk, WC (ps)" "$(crossing clk pclk slack)"
  fi
} | tee "$summary"

# =============================================================================
# Verdict
# =============================================================================

failed=0
[ "$open" = 0 ] || { echo "pnr: $open nets not routed"; failed=1; }
[ "$drc" = 0 ] || { echo "pnr: $drc router DRC violations"; failed=1; }
for slack in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" \
             "$recovery_wc" "$removal_wc" "$recovery_bc" "$removal_bc"; do
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    failed=1
  fi
done
if [ "$failed" = 1 ]; then
  echo "pnr: $design fails, failing paths in $report"
  exit 1
fi
echo "pnr: $design passes"

#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and timing at both corners
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
design=${1:-fzo_top}
sts_num=${2:-192}
variant=sts${sts_num}
work=$root/build/synth
config=$root/syn/config.mk
sdc=$root/syn/constraint.sdc
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
      DESIGN_NAME="$design" FLOW_VARIANT="$variant")
if [ "$sts_num" != 192 ]; then
  flow+=(VERILOG_TOP_PARAMS="STS_NUM $sts_num")
fi

# =============================================================================
# Synthesis
# =============================================================================

"${flow[@]}" synth

results=$work/results/asap7/$design/$variant
reports=$work/reports/asap7/$design/$variant
netlist=$results/1_2_yosys.v
stat=$reports/synth_stat.txt
[ -s "$netlist" ] || { echo "synth: no netlist $netlist"; exit 1; }
[ -s "$stat" ]    || { echo "synth: no report $stat"; exit 1; }

# Bits that the RAM wrappers ask for, from the parameters slang elaborates
ram_report=$work/ram_${design}_${variant}.txt
top_params=()
if [ "$sts_num" != 192 ]; then
  top_params=(-G "STS_NUM=$sts_num")
fi
(cd "$root" && slang -q -f rtl/fzo.f --top "$design" -D SYNTHESIS "${top_params[@]}" \
   --ast-json - | python3 syn/ram_bits.py) >"$ram_report" ||
  { echo "synth: cannot read the RAM wrappers"; exit 1; }

# =============================================================================
# Timing
# =============================================================================

lib_files() {
  "${flow[@]}" -s --no-print-directory "print-$1_LIB_FILES" | sed -n "s/^$1_LIB_FILES: //p"
}

# Resets stay unbuffered until placement, so only data pins are checked here
run_sta() {
  local corner=$1 script=$work/sta_${design}_${variant}_$1.tcl libs
  libs=$(lib_files "$corner")
  [ -n "$libs" ] || { echo "synth: no $corner libraries"; return 1; }
  cat >"$script" <<EOF
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design $design
read_sdc $sdc
set sta_recovery_removal_checks_enabled 0
report_worst_slack -max
report_worst_slack -min
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 \\
  -format summary -no_line_splits
EOF
  # Every endpoint of the whole design, for the slack of each unit
  if [ "$design" = fzo_top ] && [ "$corner" = WC ]; then
    printf '%s\n' "report_checks -path_delay max -group_path_count 100000000 \\" \
      "  -endpoint_path_count 1 -format end -no_line_splits > $work/sta_${design}_${variant}_endpoints.txt" \
      >>"$script"
  fi
  sta -no_init -no_splash -exit "$script" >"$work/sta_${design}_${variant}_$corner.log" 2>&1
}

run_sta WC &
wc_pid=$!
run_sta BC &
bc_pid=$!
wait "$wc_pid" || { echo "synth: WC timing failed"; exit 1; }
wait "$bc_pid" || { echo "synth: BC timing failed"; exit 1; }

# =============================================================================
# Summary
# =============================================================================

number() {
  [[ "$2" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "synth: cannot read $1" >&2; exit 1; }
  echo "$2"
}

# A hierarchical netlist lists every kept module and then the design's
# totals, which follow the last "including submodules" header
totals=$work/stat_${design}_${variant}_totals.txt
if grep -q '^=== design hierarchy ===' "$stat"; then
  awk '/Count including submodules/ { n++ } { line[NR] = $0; at[NR] = n }
       END { for (i = 1; i <= NR; i++) if (at[i] == n) print line[i] }' "$stat" >"$totals"
else
  cp "$stat" "$totals"
fi
cells=$(number "cell count" "$(awk '$3 == "cells" { print $1; exit }' "$totals")")
area=$(sed -n "s/^ *Chip area for top module '.$design': *//p" "$stat")
[ -n "$area" ] || area=$(sed -n "s/^ *Chip area for module '.$design': *//p" "$stat")
area=$(number "area" "$area")

# Flops are the platform's DFF cells, macro bits come from the macro shapes
flops=$(awk '$3 ~ /^(DFF|SDF|ASYNC_DFF)/ { n += $1 } END { print n + 0 }' "$totals")
macros=$(awk '$3 ~ /^fake/ { n += $1 } END { print n + 0 }' "$totals")
macro_bits=$(awk '$3 ~ /^fake/ { split($3, shape, "_"); split(shape[2], size, "x")
                                 n += $1 * size[1] * size[2] } END { print n + 0 }' "$totals")
ram_used=$(number "RAM bits used" "$(awk '$1 == "total" { print $4 }' "$ram_report")")
ram_tiles=$(number "RAM tiles" "$(awk '$1 == "total" { print $2 }' "$ram_report")")
[ "$ram_tiles" = "$macros" ] ||
  { echo "synth: $ram_tiles wrapper tiles but $macros macros in the netlist"; exit 1; }
setup=$(number "WC setup slack" \
  "$(awk '/^worst slack max/ { print $4 }' "$work/sta_${design}_${variant}_WC.log")")
hold=$(number "BC hold slack" \
  "$(awk '/^worst slack min/ { print $4 }' "$work/sta_${design}_${variant}_BC.log")")
# Bit and tile indices are folded so the list shows ten different paths
paths=$(awk '/^-+$/ { table = 1; next }
             table && NF >= 3 && $NF ~ /^-?[0-9.]+$/ { print $1, $(NF-2), $NF }' \
  "$work/sta_${design}_${variant}_WC.log" | sort -g -k3 |
  awk '{ key = $1 " " $2; gsub(/\[[0-9]+\]/, "[*]", key) }
       !seen[key]++ && shown++ < 10 { print key, $3 }')
[ -n "$paths" ] || { echo "synth: cannot read the WC paths"; exit 1; }

printf '%-28s %s\n' "Design" "$design" \
  "Build" "STS_NUM = $sts_num" \
  "Cells" "$cells" \
  "Flops" "$flops" \
  "Macros" "$macros" \
  "Macro bits" "$macro_bits" \
  "Macro bits used" "$ram_used" \
  "Area (um2)" "$area" \
  "Worst setup slack WC (ps)" "$setup" \
  "Worst hold slack BC (ps)" "$hold"
echo
echo "Ten worst setup paths at WC, indices folded (start, end, slack in ps)"
echo "$paths" | column -t
if [ "$design" = fzo_top ]; then
  echo
  echo "Units of the hierarchical netlist (setup slack at WC in ps)"
  python3 "$root/syn/unit_table.py" "$stat" "$ram_report" \
    "$work/sta_${design}_${variant}_endpoints.txt" || { echo "synth: no unit table"; exit 1; }
fi

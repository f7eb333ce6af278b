#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
unit=${UNIT:?UNIT names the unit to lay out, for example UNIT=seq}
lanes=${LANES:-24}
build_r=${BUILD_R:-0}
cores=${NUM_CORES:-2}
export TMPDIR=/tmp

# SETUP
fail() {
  echo "pnr: FAIL: $unit: $*"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
for tool in make yosys openroad sta python3; do
  command -v "$tool" > /dev/null || fail "$tool is not installed"
done
[ -f "$root/rtl/$unit/files.f" ] || fail "rtl/$unit/files.f is missing"

design=prs_$unit
nickname=${design}_l${lanes}_r${build_r}
work=$root/build/pnr_${unit}_l${lanes}_r${build_r}
results=$work/results/asap7/$nickname/base
reports=$work/reports/asap7/$nickname/base
logs=$work/logs/asap7/$nickname/base
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" LANES="$lanes" BUILD_R="$build_r" NUM_CORES="$cores")
mkdir -p "$work"
cd "$work"
echo "pnr: $design LANES=$lanes BUILD_R=$build_r in $work"

# FLOW
# The flow stops on a step error and on unrouted nets after detailed routing.
start=$(date +%s)
flow_status=0
"${flow[@]}" finish > flow.log 2>&1 || flow_status=$?
echo "pnr: flow took $(( $(date +%s) - start )) s"
if [ "$flow_status" -ne 0 ]; then
  tail -30 flow.log
  fail "the flow stopped (flow.log)"
fi
for file in "$results/6_final.v" "$results/6_final.spef" "$results/6_final.odb" "$logs/5_2_route.json"; do
  [ -s "$file" ] || fail "no $file"
done

# ROUTING
drc=$(python3 -c '
import json, sys
metrics = json.load(open(sys.argv[1]))
print(metrics["detailedroute__route__drc_errors"])
' "$logs/5_2_route.json") || fail "no DRC count in 5_2_route.json"
grep -q "Design has unrouted nets" flow.log && fail "unrouted nets (flow.log)"

# TIMING
# The routed netlist is timed at both corners with its extracted parasitics.
wc_libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
[ -n "$wc_libs" ] && [ -n "$bc_libs" ] || fail "no corner libraries from the flow"
rm -f timing.log timing.rpt setup_*.rpt hold_*.rpt check_setup.rpt
sta_status=0
NETLIST=$results/6_final.v SPEF=$results/6_final.spef DESIGN=$design \
  SDC=$root/syn/constraint.sdc REPORT_DIR=$work WC_LIBS=$wc_libs BC_LIBS=$bc_libs \
  sta -no_splash -exit "$root/syn/sta.tcl" > timing.log 2>&1 || sta_status=$?
sed -n '/^== cells/,$p' timing.log > timing.rpt
[ "$sta_status" -eq 0 ] || fail "timing stopped (timing.log)"

# REPORT CHECK
for section in '^instances [0-9]+$' '^macros [0-9]+$' \
  '^setup WC worst slack -?[0-9.]+ ps$' '^hold WC worst slack -?[0-9.]+ ps$' \
  '^setup BC worst slack -?[0-9.]+ ps$' '^hold BC worst slack -?[0-9.]+ ps$' '^== end'; do
  grep -Eq "$section" timing.rpt || fail "timing report has no line matching '$section'"
done
[ ! -s check_setup.rpt ] || fail "constraint check found problems (check_setup.rpt)"
area=$(sed -nE 's/^Design area ([0-9.]+) um\^2.*/\1/p' "$logs/6_report.log" | tail -1)
[ -n "$area" ] || fail "no design area in 6_report.log"

# RESULT
summary=$work/pnr.rpt
{
  echo "unit $design LANES=$lanes BUILD_R=$build_r"
  grep -E '^(instances|macros) ' timing.rpt
  echo "area $area um2"
  grep -E '^(setup|hold) (WC|BC) worst slack' timing.rpt
  echo "route drc $drc"
} > "$summary"
cat "$summary"
status=0
[ "$drc" -eq 0 ] || { echo "pnr: $drc router DRC violations (5_route_drc.rpt)"; status=1; }
for check in setup hold; do
  for corner in WC BC; do
    slack=$(sed -nE "s/^$check $corner worst slack (-?[0-9.]+) ps$/\1/p" timing.rpt)
    if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
      echo "pnr: $check fails at $corner, worst slack $slack ps"
      status=1
    fi
  done
done
[ "$status" -eq 0 ] || fail "see $summary"
echo "pnr: PASS $design"

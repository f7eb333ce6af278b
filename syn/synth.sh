#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
lanes=${LANES:-96}
build_r=${BUILD_R:-0}
unit=${UNIT:-top}
export TMPDIR=/tmp

# SETUP
fail() {
  echo "synth: FAIL: $*"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
for tool in make yosys sta python3; do
  command -v "$tool" > /dev/null || fail "$tool is not installed"
done
if [ "$unit" = top ]; then
  units="common seq wf dec act tbl lut dq cor top"
  work=$root/build/synth_l${lanes}_r${build_r}
else
  units="common $unit"
  work=$root/build/synth_${unit}_l${lanes}_r${build_r}
fi
for name in $units; do
  [ -f "$root/rtl/$name/files.f" ] || fail "rtl/$name/files.f is missing"
done

design=prs_$unit
nickname=${design}_l${lanes}_r${build_r}
results=$work/results/asap7/$nickname/base
reports=$work/reports/asap7/$nickname/base
netlist=$results/1_2_yosys.v
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" LANES="$lanes" BUILD_R="$build_r" NUM_CORES=2)
mkdir -p "$work"
cd "$work"
echo "synth: $design LANES=$lanes BUILD_R=$build_r in $work"

# SYNTHESIS
# The flow tracks sources and libraries but not its configuration or the file
# lists, so a newer one of those clears the old synthesis first.
if [ -f "$netlist" ] && [ -n "$(find "$root/syn/config.mk" "$root"/rtl/*/files.f -newer "$netlist")" ]; then
  "${flow[@]}" clean_synth > /dev/null
fi
synth_status=0
"${flow[@]}" synth > flow.log 2>&1 || synth_status=$?

# MEMORIES
# Synthesis refuses a memory over 4,096 bits that did not map to a macro.
if [ -f "$results/mem.json" ]; then
  echo "== memories"
  memory_status=0
  python3 "$FLOW_HOME/scripts/mem_dump.py" --max-bits 4096 "$results/mem.json" \
    > memories.rpt 2>&1 || memory_status=$?
  grep -E '^- (Total inferred|Largest|Status)' memories.rpt || true
  awk -F'|' '$1 + 0 > 0 && $1 * $2 > 4096 { print "over 4096 bits:" $0 }' memories.rpt
  [ "$memory_status" -eq 0 ] || fail "a memory over 4096 bits is not a macro (memories.rpt)"
fi
if [ "$synth_status" -ne 0 ]; then
  tail -30 flow.log
  fail "synthesis stopped (flow.log)"
fi
[ -s "$netlist" ] || fail "no netlist at $netlist"
cp "$reports/synth_stat.txt" synth_stat.rpt

# TIMING
wc_libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
[ -n "$wc_libs" ] && [ -n "$bc_libs" ] || fail "no corner libraries from the flow"
rm -f timing.log timing.rpt setup_*.rpt hold_*.rpt check_setup.rpt
sta_status=0
NETLIST=$netlist DESIGN=$design SDC=$root/syn/constraint.sdc REPORT_DIR=$work \
  WC_LIBS=$wc_libs BC_LIBS=$bc_libs \
  sta -no_splash -exit "$root/syn/sta.tcl" > timing.log 2>&1 || sta_status=$?
sed -n '/^== cells/,$p' timing.log > timing.rpt
cat timing.rpt
[ "$sta_status" -eq 0 ] || fail "timing stopped (timing.log)"

# REPORT CHECK
for section in '^== cells' '^instances [0-9]+$' '^flops [0-9]+$' '^macros [0-9]+$' \
  '^setup WC worst slack -?[0-9.]+ ps$' '^hold WC worst slack -?[0-9.]+ ps$' \
  '^setup BC worst slack -?[0-9.]+ ps$' '^hold BC worst slack -?[0-9.]+ ps$' \
  '^== setup paths WC' '^== hold paths BC' '^== setup per unit WC' '^== hold per unit BC' '^== end'; do
  grep -Eq "$section" timing.rpt || fail "timing report has no line matching '$section'"
done
for report in setup_wc.rpt setup_bc.rpt hold_bc.rpt hold_wc.rpt; do
  grep -q "slack" "$report" || fail "$report has no path"
done
[ ! -s check_setup.rpt ] || fail "constraint check found problems (check_setup.rpt)"

# RESULT
# Hold is reported but not judged here, because hold buffers go in after the
# clock tree is built and the layout run signs hold off.
status=0
for corner in WC BC; do
  slack=$(sed -nE "s/^setup $corner worst slack (-?[0-9.]+) ps$/\1/p" timing.rpt)
  if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
    echo "synth: setup fails at $corner, worst slack $slack ps"
    status=1
  fi
done
[ "$status" -eq 0 ] || fail "negative setup slack (setup_wc.rpt, setup_bc.rpt)"
echo "synth: PASS setup at WC and BC"

#!/usr/bin/env bash
# Synthesizes prs_top at the given LANES with the OpenROAD flow and times the
# netlist at the slow and fast corners.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
lanes=${LANES:-96}
build_r=${BUILD_R:-0}
work=$root/build/synth_l${lanes}_r${build_r}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  LANES="$lanes" BUILD_R="$build_r" NUM_CORES="$(nproc)" synth
netlist=$(ls "$work"/results/asap7/prs_top_l${lanes}_r${build_r}/base/1_synth.v 2>/dev/null || true)
[ -n "$netlist" ] || netlist=$(ls "$work"/results/asap7/prs_top_l${lanes}_r${build_r}/base/1_2_yosys.v)
NETLIST=$netlist SDC=$root/syn/constraint.sdc sta -no_splash -exit "$root/syn/sta.tcl" | tee "$work/timing.rpt"
grep -q "^worst setup slack" "$work/timing.rpt" || { echo "timing report incomplete"; exit 1; }

#!/usr/bin/env bash
# Synthesize mct_top with the ORFS flow and report it per unit at the ASAP7 slow corner
set -euo pipefail
build=${1:?usage: run.sh large|small [output directory]}
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${2:-$root/build/synth_$build}" && cd "${2:-$root/build/synth_$build}" && pwd)
flow=${FLOW_HOME:?set FLOW_HOME to the flow directory of OpenROAD-flow-scripts}
export TMPDIR=/tmp

cd "$root"
orfs=(make -f "$flow/Makefile" DESIGN_CONFIG=syn/mct_top/config.mk BUILD="$build" WORK_HOME="$out")
start=$(date +%s)
if ! "${orfs[@]}" synth > "$out/synth.log" 2>&1; then
  tail -20 "$out/synth.log"
  echo "synthesis failed, see $out/synth.log" >&2
  exit 1
fi
echo "synthesis took $(($(date +%s) - start)) s"

export RESULTS_DIR=$out/results/asap7/mct_top_$build/base
export LIB_FILES=$("${orfs[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
export PATHS_PER_UNIT=${PATHS_PER_UNIT:-5}
[ -n "$LIB_FILES" ] || { echo "no Liberty files from the flow" >&2; exit 1; }
sta -no_init -no_splash -exit syn/mct_top/report.tcl > "$out/sta.log" 2>&1 || {
  tail -20 "$out/sta.log"
  echo "timing failed, see $out/sta.log" >&2
  exit 1
}
syn/mct_top/report.py "$build" "$out/sta.log" "$out/report.txt"
echo "synthesis and timing took $(($(date +%s) - start)) s"

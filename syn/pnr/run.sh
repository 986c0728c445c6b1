#!/usr/bin/env bash
# Lay out the blocks of one build with the ORFS flow, one at a time, then tabulate them
set -euo pipefail
build=${1:?usage: run.sh large|small [block ...]}
root=$(cd "$(dirname "$0")/../.." && pwd)
flow=${FLOW_HOME:?set FLOW_HOME to the flow directory of OpenROAD-flow-scripts}
export TMPDIR=/tmp
cd "$root"

shift
blocks=${*:-$(sed -n "s/^$build //p" syn/pnr/blocks.txt)}
for block in $blocks; do
  [ -f "syn/pnr/$block/config.mk" ] || { echo "no layout config for $block" >&2; exit 1; }
  out=$root/build/pnr/$build/$block
  mkdir -p "$out"
  orfs=(nice make -f "$flow/Makefile" DESIGN_CONFIG="syn/pnr/$block/config.mk"
    BUILD="$build" WORK_HOME="$out")
  echo "$block: layout started $(date +%H:%M)"
  if ! "${orfs[@]}" finish > "$out/flow.log" 2>&1; then
    tail -20 "$out/flow.log"
    echo "$block: layout failed, see $out/flow.log" >&2
    exit 1
  fi
  "${orfs[@]}" run RUN_SCRIPT="$root/syn/pnr/timing.tcl" > "$out/timing.log" 2>&1 || {
    tail -20 "$out/timing.log"
    echo "$block: corner timing failed, see $out/timing.log" >&2
    exit 1
  }
  echo "$block: layout finished $(date +%H:%M)"
done

syn/pnr/report.py "$build" "$root/build/pnr/$build" $blocks

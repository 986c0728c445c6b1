#!/usr/bin/env bash
# Synthesize mct_smu with the ORFS flow and time it at the ASAP7 slow corner
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-$root/build/synth_smu}" && cd "${1:-$root/build/synth_smu}" && pwd)
flow=${FLOW_HOME:?set FLOW_HOME to the flow directory of OpenROAD-flow-scripts}
export TMPDIR=/tmp

cd "$root"
make -f "$flow/Makefile" DESIGN_CONFIG=syn/mct_smu/config.mk WORK_HOME="$out" synth \
  > "$out/synth.log" 2>&1

lib_dir=$flow/platforms/asap7/lib/NLDM
export RESULTS_DIR=$out/results/asap7/mct_smu/base
export LIB_FILES="$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | tr '\n' ' ')"
sta -no_init -exit syn/mct_smu/sta.tcl | tee "$out/sta.log"

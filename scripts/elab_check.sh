#!/usr/bin/env bash
# Elaborate one build with Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
log="$out/elab_$build.log"
export TMPDIR=/tmp

yosys -q -l "$log" -p "
  read_slang syn/macros/asap7_macros_blackbox.sv -f rtl/mct_$build.f --top mct_top -D SYNTHESIS
  hierarchy -check -top mct_top
  proc
  flatten
  opt_clean
  tee -o $out/latches_$build.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  tee -o $out/check_$build.txt check
  check -assert
" >/dev/null 2>&1 || {
  echo "elab $build: FAILED, see $log"
  grep -E "ERROR|Warning|found|latch" "$log" | head -40
  exit 1
}
echo "elab $build: no latch, loop, undriven or multiply driven net"

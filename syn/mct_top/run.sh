#!/usr/bin/env bash
# Synthesize mct_top with the ORFS synthesis steps and report it per unit at the ASAP7 slow corner
set -euo pipefail
build=${1:?usage: run.sh large|small [output directory]}
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${2:-$root/build/synth_$build}" && cd "${2:-$root/build/synth_$build}" && pwd)
flow=${FLOW_HOME:?set FLOW_HOME to the flow directory of OpenROAD-flow-scripts}
jobs=${SYNTH_JOBS:-4}
job_mem_mb=${SYNTH_JOB_MEM_MB:-8000}
export TMPDIR=/tmp FLOW_HOME=$flow

cd "$root"
# Variables of the flow for this design
names=(LIB_FILES DONT_USE_CELLS ABC_DRIVER_CELL ABC_LOAD_IN_FF TIEHI_CELL_AND_PORT
  TIELO_CELL_AND_PORT MIN_BUF_CELL_AND_PORTS LATCH_MAP_FILE SCRIPTS_DIR YOSYS_EXE
  SYNTH_MEMORY_MAX_BITS VERILOG_FILES VERILOG_TOP_PARAMS ADDITIONAL_LIBS)
variables=$(make -s -f "$flow/Makefile" DESIGN_CONFIG=syn/mct_top/config.mk BUILD="$build" \
  WORK_HOME="$out" "${names[@]/#/print-}")
for name in "${names[@]}"; do
  value=$(sed -n "s/^$name: //p" <<< "$variables")
  [ -n "$value" ] || { echo "no $name from the flow" >&2; exit 1; }
  export "$name=$value"
done
yosys=$YOSYS_EXE
start=$(date +%s)

# Elaborate the build and merge identical modules
slang_args=(-D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top mct_top)
set -- $VERILOG_TOP_PARAMS
while [ $# -ge 2 ]; do
  slang_args+=(-G "$1=$2")
  shift 2
done
for lib in $ADDITIONAL_LIBS; do
  slang_args+=(--blackboxed-module "$(basename "$lib" .lib)")
done
cat > "$out/elab.ys" <<EOF
read_slang ${slang_args[*]} $VERILOG_FILES
setattr -unset init
hierarchy -check -top mct_top
opt_clean -purge
write_rtlil $out/elab.il
EOF
# An elaboration newer than the sources, the file lists and the configuration is kept
if [ ! -f "$out/elab.il" ] || [ -n "$(find $VERILOG_FILES rtl/*.f syn/mct_top/config.mk \
  -newer "$out/elab.il")" ] || ! cmp -s "$out/elab.ys" "$out/elab.ys.done"; then
  rm -f "$out/elab.il" "$out/elab.ys.done"
  /usr/bin/time -v -o "$out/elab.time" "$yosys" -q -l "$out/elab.log" "$out/elab.ys" > /dev/null
  cp "$out/elab.ys" "$out/elab.ys.done"
fi
mkdir -p "$out/shares"
rm -f "$out"/shares/share_*.txt
syn/mct_top/dedupe.py "$out/elab.il" "$out" 16
echo "elaboration took $(($(date +%s) - start)) s"

# Map the shares side by side, each under its own memory cap. A share whose
# netlist came from the same design, list and script is kept.
export ELAB_RTLIL=$out/dedup.il
map_share() {
  local share=$1
  local name=${share%.txt}
  local key
  key=$(cat "$ELAB_RTLIL" "$share" "$root/syn/mct_top/synth.tcl" | sha256sum)
  if [ -f "$name.v" ] && [ "$(cat "$name.key" 2>/dev/null)" = "$key" ]; then
    echo "kept $(basename "$name")"
    return 0
  fi
  rm -f "$name.v" "$name.key"
  (
    ulimit -v $((job_mem_mb * 1024))
    SHARE_FILE=$share SHARE_OUT=$name /usr/bin/time -v -o "$name.time" \
      "$yosys" -q -l "$name.log" -c "$root/syn/mct_top/synth.tcl" > /dev/null 2>&1
  ) || { echo "share $(basename "$name") failed, see $name.log" >&2; return 1; }
  echo "$key" > "$name.key"
  echo "mapped $(basename "$name") ($(paste -sd' ' "$share"))"
}
export -f map_share
export root job_mem_mb yosys
if ! ls "$out"/shares/share_*.txt | xargs -P "$jobs" -I{} bash -c 'map_share {}'; then
  echo "synthesis failed" >&2
  exit 1
fi

# Stitch the shares and check that every module was mapped exactly once
shares=$(ls "$out"/shares/share_*.txt)
cat ${shares//.txt/.v} > "$out/mct_top.v"
diff <(cat $shares | sort) \
  <(sed -n 's/^module \\\?\([^ (]*\).*/\1/p' "$out/mct_top.v" | sort) > /dev/null || {
  echo "the stitched netlist does not hold every module once" >&2
  exit 1
}
peak=$(cat "$out/elab.time" ${shares//.txt/.time} |
  sed -n 's/.*Maximum resident set size (kbytes): //p' | sort -n | tail -1)
echo "synthesis took $(($(date +%s) - start)) s, largest process $((peak / 1024)) MB"

# Time the blocks bottom-up, each distinct module once with the blocks below
# it as timing models, then the paths between units on the top and decoder
export CLOCK_PERIOD=3125 PATHS_PER_UNIT=${PATHS_PER_UNIT:-5}
export SDC_FILE=$root/syn/mct_top/constraint.sdc
rm -rf "$out/modules" "$out/units"
mkdir -p "$out/modules" "$out/units"
awk -v dir="$out/modules" '/^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v" }
  file != "" { print > file } /^endmodule/ { close(file); file = "" }' "$out/mct_top.v"
blocks=$(cut -f2 "$out/blocks.tsv")
for file in "$out"/modules/*.v; do
  module=$(basename "$file" .v)
  if [ "$module" != mct_top ] && ! grep -q -F -x "$module" <<< "$blocks"; then
    cat "$file"
  fi
done > "$out/leaves.v"
time_block() {
  local module=$1
  local name=$out/units/$module
  (
    ulimit -v $((job_mem_mb * 1024))
    UNIT_MODULE=$module MODEL=$name.lib NETLISTS="$out/leaves.v $out/modules/$module.v" \
      /usr/bin/time -v -o "$name.time" \
      sta -no_init -no_splash -exit "$root/syn/mct_top/unit.tcl" > "$name.log" 2>&1
  ) || { echo "timing of $module failed, see $name.log" >&2; return 1; }
  echo "timed $module"
}
export -f time_block
export out
for level in $(cut -f1 "$out/blocks.tsv" | sort -n -u); do
  export MODELS=$(ls "$out"/units/*.lib 2> /dev/null || true)
  if ! awk -v level="$level" '$1 == level { print $2 }' "$out/blocks.tsv" |
    xargs -P "$jobs" -I{} bash -c 'time_block {}'; then
    echo "timing failed" >&2
    exit 1
  fi
done

MODELS=$(ls "$out"/units/*.lib) NETLISTS="$out/leaves.v $out/modules/mct_top.v" \
  /usr/bin/time -v -o "$out/top.time" \
  sta -no_init -no_splash -exit syn/mct_top/top.tcl > "$out/top.log" 2>&1 || {
  tail -20 "$out/top.log"
  echo "timing between units failed, see $out/top.log" >&2
  exit 1
}
syn/mct_top/report.py "$build" "$out" "$out/report.txt"
peak=$(cat "$out/top.time" "$out"/units/*.time |
  sed -n 's/.*Maximum resident set size (kbytes): //p' | sort -n | tail -1)
echo "synthesis and timing took $(($(date +%s) - start)) s, largest timing process $((peak / 1024)) MB"

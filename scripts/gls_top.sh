#!/usr/bin/env bash
# Top-level tests and a reset check from X on a synthesized or routed netlist
set -euo pipefail
usage="usage: gls_top.sh netlist output-directory [test ...]"
netlist=${1:?$usage}
build=${GLS_BUILD:-small}
case $build in
  large | small) ;;
  *) echo "GLS_BUILD must be large or small" >&2; exit 1 ;;
esac
out=$(mkdir -p "${2:?$usage}/$build" && cd "$2/$build" && pwd)
shift 2
tests=${*:-decode_harq encode}
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:?set FLOW_HOME to the flow directory of OpenROAD-flow-scripts}
cells=$flow/platforms/asap7/verilog/stdcell
libs=$flow/platforms/asap7/lib/NLDM
jobs=${GLS_JOBS:-2}
units=${GLS_UNITS:-mct_reset_sync mct_cb_buffer mct_axi_dma mct_regs_queues mct_desc_ctx
  mct_rate_recovery mct_encoder mct_decoder}
reset_check=${GLS_RESET:-1}
# The reset bench is written for the small build's ports, and the large build's whole
# netlist is beyond what Icarus can hold here
if [ "$build" = large ] && [ "$reset_check" != 0 ]; then
  echo "FAIL gls_reset.top: the reset check runs on the small build only, set GLS_RESET=0"
  echo "0 passed, 1 failed"
  exit 1
fi
# Units whose netlist Yosys flattens with the same cell models before Verilator reads it.
# Verilator's front end had not finished the encoder's 332,142 cell instances after 50
# minutes, and takes about 8 minutes for the flat netlist.
flatten_units=${GLS_FLATTEN:-mct_encoder}
export TMPDIR=/tmp

if [ ! -f "$netlist" ]; then
  echo "FAIL gls_top: no netlist at $netlist (run make synth BUILD=$build first, which takes hours)"
  echo "0 passed, 1 failed"
  exit 1
fi
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
echo "gate-level run of mct_top from $netlist"
rm -f "$out"/*.log "$out"/*/*.log

# Verilator turns the UDPs of the platform's flop models into blocking assignments, so a
# process that reads a flop later in the same edge sees its new value. Its cell models are
# therefore written from the Liberty functions, whose flops use nonblocking assignments.
# Icarus keeps the platform's models. RAM wrappers left in flops are simulated by models,
# as the macros are.
models=("$cells"/*RVT*.v "$cells/empty.v" "$root/dv/gls/mct_macro_models.sv")
read_libs=""
for lib in "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_*.lib*; do
  read_libs+="read_liberty -ignore_miss_func $lib; "
done
if ! yosys -q -l "$out/cells.log" -p "$read_libs write_verilog -noattr $out/cells.v.new" \
  > /dev/null 2>&1; then
  echo "FAIL gls_top: no cell models from Liberty, see $out/cells.log"
  echo "0 passed, 1 failed"
  exit 1
fi
cmp -s "$out/cells.v.new" "$out/cells.v" || mv "$out/cells.v.new" "$out/cells.v"
rm -f "$out/cells.v.new"
verilator_models=("$out/cells.v" "$cells/empty.v" "$root/dv/gls/mct_macro_models.sv")
rtl=$(sed -n 's/^\(rtl\/.*\.sv\)$/\1/p' "$root/rtl/mct_common.f")
params=$(grep '^-G' "$root/rtl/mct_$build.f" | paste -sd' ')
checkers=$(sed -n 's/^\(rtl\/sva\/.*\.sv\)$/\1/p' "$root/rtl/mct_sva.f")

# True when a file made from the unit's netlist is missing or older than its inputs
stale() {
  [ "$dir/unit.v" -nt "$1" ] || [ "$out/cells.v" -nt "$1" ]
}

# A file is only replaced when its contents change, so that make sees an old build as current
prepare() {
  local file=$1
  shift
  "$root/scripts/gls_netlist.py" "$netlist" "$file.new" "$@" || return 1
  cmp -s "$file.new" "$file" || mv "$file.new" "$file"
  rm -f "$file.new"
}

# The whole netlist takes about 20 kB a distinct cell in Verilator, more than this machine
# has beside the other jobs, so the testbench runs on the RTL with one unit replaced by its
# netlist at a time. The unit's bound checker goes with its RTL, and the tests rely on
# the testbench's port-level checks. Parameters the RTL passes to the netlist are dropped.
for unit in $units; do
  dir=$out/$unit
  mkdir -p "$dir"
  if ! prepare "$dir/unit.v" --unit "$unit"; then
    echo "FAIL gls_top.$unit: the unit is not in the netlist"
    continue
  fi
  netlist_sources="$dir/unit.v ${verilator_models[*]}"
  sim=$dir/sim
  if grep -qw "$unit" <<< "$flatten_units"; then
    if stale "$dir/flat.v"; then
      if ! /usr/bin/time -v -o "$dir/flat.time" nice yosys -q -l "$dir/flat.log" -p "read_verilog $out/cells.v;
          read_verilog -sv -lib $root/syn/macros/asap7_macros_blackbox.sv;
          read_verilog $dir/unit.v; hierarchy -top $unit; proc; flatten; opt_clean -purge;
          write_verilog -noattr $dir/flat.v" > /dev/null 2>&1; then
        rm -f "$dir/flat.v"
        echo "FAIL gls_top.$unit: Yosys did not flatten the netlist, see $dir/flat.log"
        continue
      fi
    fi
    netlist_sources="$dir/flat.v $cells/empty.v $root/dv/gls/mct_macro_models.sv"
    # A build of the flat netlist has its own folder, so that neither kind is taken for the other
    sim=$dir/sim_flat
    if [ "$dir/flat.v" -nt "$sim/Vmct_top" ]; then
      rm -f "$sim/Vmct_top"
    fi
  fi
  sources="$params $(grep -v -x "rtl/$unit.sv" <<< "$rtl" | paste -sd' ')"
  sources+=" $(grep -v -x "rtl/sva/${unit}_checker.sv" <<< "$checkers" | paste -sd' ')"
  sources+=" $netlist_sources"
  make_args=(-C "$root/dv/tb" BUILD="$build" BUILD_DIR="$sim" VERILATOR_JOBS="$jobs"
    DUT_SOURCES="$sources" EXTRA_VERILATOR_FLAGS="-Wno-SPECIFYIGN -Wno-PINNOTFOUND")
  if stale "$sim/Vmct_top"; then
    rm -f "$sim/Vmct_top"
  fi
  if ! /usr/bin/time -v -o "$dir/build.time" nice make "${make_args[@]}" build \
    > "$dir/build.log" 2>&1; then
    grep -E '%Error|error:|Killed' "$dir/build.log" | head -5 || true
    echo "FAIL gls_top.$unit: the build failed, see $dir/build.log"
    continue
  fi
  /usr/bin/time -v -o "$dir/bench.time" nice make -s "${make_args[@]}" run TESTS="$tests" \
    > "$dir/bench.log" 2>&1 || true
  for test in $tests; do
    line=$(grep -E "^(PASS|FAIL) $test[ :]" "$dir/bench.log" || true)
    if [ -n "$line" ]; then
      echo "${line%% *} gls_top.$unit.${line#* }"
    else
      echo "FAIL gls_top.$unit.$test: no test result, see $dir/bench.log"
    fi
  done
done | tee "$out/units.log"

# Icarus keeps X, so every flop without a reset starts unknown
reset_status=0
: > "$out/reset.log"
if [ "$reset_check" = 0 ]; then
  echo "reset check left out (GLS_RESET=0)"
elif prepare "$out/netlist.v"; then
  /usr/bin/time -v -o "$out/iverilog.time" nice iverilog -g2012 -o "$out/reset.vvp" \
    -s tb_top_reset "${models[@]}" "$out/netlist.v" "$root/dv/gls/tb_top_reset.sv" \
    > "$out/iverilog.log" 2>&1 || reset_status=1
else
  reset_status=1
fi
if grep -qi "port.*expects\|error" "$out/iverilog.log" 2>/dev/null; then
  grep -i "port.*expects\|error" "$out/iverilog.log" | head -5
  reset_status=1
fi
if [ $reset_status -eq 0 ] && [ "$reset_check" != 0 ]; then
  /usr/bin/time -v -o "$out/reset.time" nice vvp -n "$out/reset.vvp" \
    > "$out/reset.log" 2>&1 || reset_status=1
fi
if grep -E '^(PASS|FAIL) ' "$out/reset.log" 2>/dev/null; then
  :
elif [ "$reset_check" != 0 ]; then
  echo "FAIL gls_reset.top: no test result, see $out/iverilog.log and $out/reset.log" |
    tee -a "$out/reset.log"
fi

# Run times and the largest process of each step
for file in "$out"/*/flat.time "$out"/*/build.time "$out"/*/bench.time "$out"/iverilog.time "$out"/reset.time; do
  if [ -f "$file" ]; then
    wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$file")
    peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$file")
    echo "${file#"$out"/}: $wall, largest process $((peak / 1024)) MB"
  fi
done

passed=$(cat "$out/units.log" "$out/reset.log" | grep -c '^PASS ' || true)
failed=$(cat "$out/units.log" "$out/reset.log" | grep -c '^FAIL ' || true)
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

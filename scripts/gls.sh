#!/usr/bin/env bash
# Gate-level run of one block through its unit bench in Verilator and a reset check in Icarus
set -euo pipefail
usage="usage: gls.sh siso|qpp|<unit of mct_axi_dma or mct_desc_ctx>|<encoder stage> netlist output-directory"
block=${1:?$usage}
netlist=${2:?$usage}
out=$(mkdir -p "${3:?$usage}" && cd "$3" && pwd)
build=${GLS_BUILD:-large}
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:?set FLOW_HOME to the flow directory of OpenROAD-flow-scripts}
cells=$flow/platforms/asap7/verilog/stdcell
libs=$flow/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

case $block in
  siso | mct_siso) block=siso top=mct_siso ;;
  qpp | mct_qpp_agu) block=qpp top=mct_qpp_agu ;;
  mct_dma_read | mct_dma_write) top=$block block=dma ;;
  mct_desc_ctx_fetch | mct_desc_ctx_check | mct_desc_ctx_setup | mct_desc_ctx_jobs | \
    mct_desc_ctx_enc | mct_desc_ctx_retire) top=$block block=ctx ;;
  mct_enc_setup | mct_enc_input | mct_enc_trellis | mct_enc_staging | mct_enc_matrix | \
    mct_enc_select | mct_enc_output) top=$block block=enc ;;
  *) echo "unknown block '$block', use siso, qpp, a unit of the DMA or context unit or an encoder stage" >&2; exit 1 ;;
esac
case $build in
  large) width=256 ;;
  small) width=128 ;;
  *) echo "GLS_BUILD must be large or small" >&2; exit 1 ;;
esac

if [ ! -f "$netlist" ]; then
  echo "FAIL gls.$block: no netlist at $netlist (lay the block out first with make pnr BUILD=large BLOCK=$top, which takes hours, or set NETLIST to a netlist of $top)"
  echo "0 passed, 1 failed"
  exit 1
fi
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
echo "gate-level run of $top from $netlist"
rm -f "$out"/*.log

# Verilator has no UDPs, so the cells take their functions from Liberty. Tap, filler
# and decap cells carry no logic and are dropped.
read_libs=""
for lib in "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_*.lib*; do
  read_libs+="read_liberty -ignore_miss_func $lib; "
done
if ! yosys -q -l "$out/flatten.log" -p "$read_libs
  read_verilog -lib $cells/empty.v
  read_verilog -sv -lib $root/syn/macros/asap7_macros_blackbox.sv
  read_verilog $netlist
  hierarchy -check -top $top
  flatten
  delete t:TAPCELL_* t:FILLER* t:DECAP*
  hierarchy -top $top
  write_verilog -noattr $out/${top}_flat.v" >/dev/null 2>&1; then
  grep -i error "$out/flatten.log" | head -5
  echo "FAIL gls.$block: netlist could not be flattened, see $out/flatten.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# A unit of the DMA master or the context unit runs in its block's bench, with the other
# units as RTL. Parameters that the block passes to the netlist are dropped.
bench_status=0
printf '`verilator_config\nlint_off -rule PINNOTFOUND\n' > "$out/netlist.vlt"
unit_sources="$out/netlist.vlt $out/${top}_flat.v $root/dv/gls/mct_macro_models.sv"
case $block in
  dma)
    rtl=$(make -s -C "$root/dv/unit/dma" -p -n clean 2>/dev/null | sed -n 's/^DMA_RTL := //p')
    # The DMA checker is left out. Its reset check samples the outputs at the first clock
    # edge, before any edge of the reset has cleared the cell flops, whose models start at
    # zero on QN. The bench checks the same outputs after every clock in reset.
    make -C "$root/dv/unit/dma" run BUILD="$out/verilator" WIDTHS=$width DMA_SVA= \
      DMA_RTL="$(tr ' ' '\n' <<< "$rtl" | grep -v "/$top.sv$" | paste -sd' ') $unit_sources" \
      > "$out/bench.log" 2>&1 || bench_status=1
    ;;
  ctx)
    rtl=$(make -s -C "$root/dv/unit/ctx" -p -n clean 2>/dev/null | sed -n 's/^CTX_RTL := //p')
    # The block checker reads a few flops inside the job tables and the retire unit by
    # name, so it is left out when one of those units is the netlist
    drop="/$top.sv$"
    if grep -q "u_${top#mct_desc_ctx_}\." "$root/rtl/sva/mct_desc_ctx_checker.sv"; then
      drop+="\|/mct_desc_ctx_checker.sv$"
      echo "the block checker is left out, it reads flops inside $top"
    fi
    sources="$(tr ' ' '\n' <<< "$rtl" | grep -v "$drop" | paste -sd' ') $unit_sources"
    { make -C "$root/dv/unit/ctx" BUILD="$out/verilator" CTX_RTL="$sources" \
        "$out/verilator/$build/Vmct_desc_ctx" &&
      "$out/verilator/$build/Vmct_desc_ctx" +verilator+rand+reset+2; } \
      > "$out/bench.log" 2>&1 || bench_status=1
    ;;
  enc)
    enc_vars=$(make -s -C "$root/dv/unit/encoder" -p -n clean 2>/dev/null)
    rtl=$(sed -n 's/^ENC_RTL := //p' <<< "$enc_vars")
    sva=$(sed -n 's/^ENC_SVA := //p' <<< "$enc_vars")
    if grep -q "u_${top#mct_enc_}\." "$root/rtl/sva/mct_encoder_checker.sv"; then
      sva=$(tr ' ' '\n' <<< "$sva" | grep -v "/mct_encoder_checker.sv$" | paste -sd' ')
      echo "the encoder checker is left out, it reads flops inside $top"
    fi

    # A stage laid out at a reduced size leaves its package copies in its layout folder. The
    # whole encoder is then built from them, and only the cases that fit every reduced size
    # run (K up to 1,008 and N up to 212). With only the half selection window the selection
    # rate and throughput checks are left out, because the window halves the rate.
    cases=("")
    copies=$(find "${netlist%/results/*}" -maxdepth 1 -name 'mct_*pkg*.sv' 2>/dev/null | sort)
    for copy in $copies; do
      package=$(sed -n 's/^package \([a-z_0-9]*\);$/\1/p' "$copy")
      rtl=$(tr ' ' '\n' <<< "$rtl" | sed "s|.*/rtl/$package\.sv$|$copy|" | paste -sd' ')
      echo "built with $copy in place of rtl/$package.sv"
      case $package in
        mct_pkg) cases=(k40_rv0 k48_rv1 k104_rv2 k512_rv3 k1008_rv0 db_n24_ db_n212_ db_n48_) ;;
      esac
    done
    if [ -n "$copies" ] && [ -z "${cases[0]}" ]; then
      cases=(k40_rv0 k48_rv1 k104_rv2 k512_rv3 k1008_rv0 k2048_rv1 k4096_rv2 k6136_rv3 k6144_rv0to3
        repetition short_ncb filler column_permutation random abort dma_errors db_n db_rates db_mixed)
    fi
    sources="$(tr ' ' '\n' <<< "$rtl" | grep -v "/$top.sv$" | paste -sd' ') $sva $unit_sources"
    bench=$out/verilator/$build/Vmct_encoder
    if make -C "$root/dv/unit/encoder" BUILD="$out/verilator" ENC_RTL="$sources" ENC_SVA= "$bench" \
      > "$out/bench.log" 2>&1; then
      for case in "${cases[@]}"; do
        "$bench" +verilator+rand+reset+2 $case >> "$out/bench.log" 2>&1 || bench_status=1
      done
    else
      bench_status=1
    fi
    ;;
  *)
    make -C "$root/dv/unit/$block" gls NETLIST="$out/${top}_flat.v" GLS_OUT="$out/verilator" \
      > "$out/bench.log" 2>&1 || bench_status=1
    ;;
esac
grep -E '^(PASS|FAIL) ' "$out/bench.log" || true

# Icarus keeps X, with the platform's own cell models. A unit of the DMA master or the
# context unit has a reset check only where dv/gls holds a bench for it.
case $block in
  siso | qpp) reset_name=$block ;;
  *) reset_name=${top#mct_} ;;
esac
reset_bench=$root/dv/gls/tb_${reset_name}_reset.sv
reset_status=0
if [ ! -f "$reset_bench" ] && [ "$reset_name" != "$block" ]; then
  echo "no reset check for $top, there is no reset bench for it"
  reset_status=skipped
else
  width_param=()
  if [ "$block" = dma ] || [ "$top" = mct_enc_output ]; then
    width_param=(-P "tb_${reset_name}_reset.AxiDataW=$width")
  fi
  iverilog -g2012 "${width_param[@]}" -o "$out/reset.vvp" -s "tb_${reset_name}_reset" \
    "$cells"/*RVT*.v "$cells/empty.v" "$root/dv/gls/mct_macro_models.sv" "$netlist" \
    "$reset_bench" \
    > "$out/iverilog.log" 2>&1 || reset_status=1
  if grep -qi "port.*expects" "$out/iverilog.log"; then
    grep -i "port.*expects" "$out/iverilog.log" | head -5
    reset_status=1
  fi
  if [ $reset_status -eq 0 ]; then
    vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 || reset_status=1
    grep -E '^(PASS|FAIL) ' "$out/reset.log" || true
  fi
fi

# A step that ended without its own FAIL line still counts as a failure
passed=$(cat "$out/bench.log" "$out/reset.log" 2>/dev/null | grep -c '^PASS ' || true)
failed=$(cat "$out/bench.log" "$out/reset.log" 2>/dev/null | grep -c '^FAIL ' || true)
if [ $bench_status -ne 0 ] || ! grep -q '^PASS ' "$out/bench.log"; then
  if ! grep -q '^FAIL ' "$out/bench.log"; then
    echo "FAIL gls.$block.bench: no test result, see $out/bench.log"
    failed=$((failed + 1))
  fi
fi
if [ "$reset_status" != skipped ] &&
  { [ "$reset_status" != 0 ] || ! grep -q '^PASS ' "$out/reset.log" 2>/dev/null; }; then
  if ! grep -q '^FAIL ' "$out/reset.log" 2>/dev/null; then
    echo "FAIL gls.$block.reset: no test result, see $out/iverilog.log and $out/reset.log"
    failed=$((failed + 1))
  fi
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

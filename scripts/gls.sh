#!/usr/bin/env bash
# Gate-level run of one block through its unit bench in Verilator and a reset check in Icarus
set -euo pipefail
usage="usage: gls.sh siso|qpp|<unit of mct_axi_dma, mct_desc_ctx, mct_regs_queues, mct_rate_recovery, mct_iter_ctrl or mct_bnd_store>|<encoder stage> netlist output-directory"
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
  mct_regs_apb) top=$block block=regs ;;
  mct_desc_ctx_fetch | mct_desc_ctx_check | mct_desc_ctx_setup | mct_desc_ctx_jobs | \
    mct_desc_ctx_enc | mct_desc_ctx_retire) top=$block block=ctx ;;
  mct_rr_job_seq | mct_rr_fetch | mct_rr_hout_write | mct_rr_db_fill | mct_rr_llr_align | \
    mct_rr_db_rows | mct_rr_walk_array | mct_rr_deint_stream) top=$block block=rr ;;
  mct_iter_seq | mct_iter_block | mct_iter_post) top=$block block=decoder ;;
  mct_iter_hd_plane) top=$block block=hd_store ;;
  mct_bnd_store) top=$block block=store ;;
  mct_bnd_store_gather | mct_bnd_store_scatter) layout=$block top=mct_lane_net block=lane ;;
  mct_enc_setup | mct_enc_input | mct_enc_trellis | mct_enc_staging | mct_enc_matrix | \
    mct_enc_select | mct_enc_output) top=$block block=enc ;;
  *) echo "unknown block '$block', use siso, qpp, an encoder stage or a unit of the DMA, context unit, register file, rate recovery, iteration control or boundary store" >&2
    exit 1 ;;
esac
layout=${layout:-$top}
case $build in
  large) width=256 queues=8 ;;
  small) width=128 queues=4 ;;
  *) echo "GLS_BUILD must be large or small" >&2; exit 1 ;;
esac

# The QPP unit is laid out at the lane count of one decoder segment (the engine count over
# pack_segments in mct_pkg), unless QPP_LANES names the netlist's own count
num_siso=$(sed -n 's/^-GNumSiso=//p' "$root/rtl/mct_$build.f")
qpp_lanes=${QPP_LANES:-$((num_siso / (num_siso >= 16 ? 4 : 2)))}

if [ ! -f "$netlist" ]; then
  echo "FAIL gls.$block: no netlist at $netlist (lay the block out first with make pnr BUILD=$build BLOCK=$layout, which takes hours, or set NETLIST to a netlist of $top)"
  echo "0 passed, 1 failed"
  exit 1
fi
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
echo "gate-level run of $top from $netlist"
rm -f "$out"/*.log

# Sizes of a netlist whose parameters the layout chose, from the widths of its ports
port_width() {
  sed -n "s/^ *input \[\([0-9]*\):0\] $1;/\1/p" "$netlist" | head -1
}

# A lane network has no flops, so Icarus runs it with the platform's cell models against
# the lane map, at the sizes its ports give
if [ "$block" = lane ]; then
  lanes=$(( $(port_width fence_mask) + 1 ))
  segments=$(( ($(port_width group_log) + 1) / 2 ))
  bits=$(( ($(port_width in_data) + 1) / lanes ))
  scatter=0
  [ "$layout" = mct_bnd_store_scatter ] && scatter=1
  bench_status=0
  iverilog -g2012 -o "$out/bench.vvp" -s tb_lane_net -P tb_lane_net.N=$lanes \
    -P tb_lane_net.Segments=$segments -P tb_lane_net.Width=$bits -P tb_lane_net.Scatter=$scatter \
    "$cells"/*RVT*.v "$cells/empty.v" "$netlist" "$root/dv/gls/tb_lane_net.sv" \
    > "$out/iverilog.log" 2>&1 || bench_status=1
  if [ $bench_status -eq 0 ]; then
    vvp -n "$out/bench.vvp" > "$out/bench.log" 2>&1 || bench_status=1
  fi
  grep -E '^(PASS|FAIL) ' "$out/bench.log" 2>/dev/null || true
  echo "no reset check for $layout, the network has no flops"
  if [ $bench_status -eq 0 ] && grep -q '^PASS ' "$out/bench.log"; then
    echo "1 passed, 0 failed"
    exit 0
  fi
  grep -q '^FAIL ' "$out/bench.log" 2>/dev/null ||
    echo "FAIL gls.$layout: no test result, see $out/iverilog.log and $out/bench.log"
  echo "0 passed, 1 failed"
  exit 1
fi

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

# A unit of the DMA master, the context unit or the register file runs in its block's bench,
# with the other units as RTL. Parameters that the block passes to the netlist are dropped.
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
  regs)
    rtl=$(make -s -C "$root/dv/unit/regs" -p -n clean 2>/dev/null | sed -n 's/^REGS_RTL := //p')
    # The queue checker is left out, as the DMA checker is, because its reset check
    # samples pready at the first clock edge, before the reset has cleared the cell flops
    drop="/$top.sv$\|/mct_regs_queues_checker.sv$"
    sources="$(tr ' ' '\n' <<< "$rtl" | grep -v "$drop" | paste -sd' ') $unit_sources"
    { make -C "$root/dv/unit/regs" BUILD="$out/verilator" REGS_RTL="$sources" \
        "$out/verilator/$build/Vmct_regs_queues" &&
      "$out/verilator/$build/Vmct_regs_queues"; } \
      > "$out/bench.log" 2>&1 || bench_status=1
    ;;
  rr)
    # The fetch unit and the deinterleave stream are laid out at the small build's widths
    if [ "$build" = large ] && grep -qw "$top" <<< "mct_rr_fetch mct_rr_deint_stream"; then
      echo "FAIL gls.rr: $top is laid out at the small build's size, run it with GLS_BUILD=small" \
        > "$out/bench.log"
      bench_status=1
    else
      rtl=$(make -s -C "$root/dv/unit/rr" -p -n clean 2>/dev/null | sed -n 's/^RR_RTL := //p')
      drop="/$top.sv$"
      if grep -q "u_${top#mct_rr_}\." "$root/rtl/sva/mct_rate_recovery_checker.sv"; then
        drop+="\|/mct_rate_recovery_checker.sv$"
        echo "the rate recovery checker is left out, it reads signals inside $top"
      fi
      # An array or stream unit is laid out for one kind of its instances, and a wrapper in
      # dv/gls gives the netlist to those and the RTL to the others
      if [ -f "$root/dv/gls/${top}_pick.sv" ]; then
        sed "s/^module $top\b/module ${top}_gate/" "$out/${top}_flat.v" > "$out/${top}_gate.v"
        sed "s/^module $top\b/module ${top}_rtl/" "$root/rtl/$top.sv" > "$out/${top}_rtl.sv"
        unit_sources="$out/netlist.vlt $out/${top}_gate.v $out/${top}_rtl.sv"
        unit_sources+=" $root/dv/gls/${top}_pick.sv $root/dv/gls/mct_macro_models.sv"
      fi
      sources="$(tr ' ' '\n' <<< "$rtl" | grep -v "$drop" | paste -sd' ') $unit_sources"
      { make -C "$root/dv/unit/rr" BUILD="$out/verilator" RR_RTL="$sources" \
          "$out/verilator/$build/Vmct_rate_recovery" &&
        "$out/verilator/$build/Vmct_rate_recovery" +verilator+rand+reset+2; } \
        > "$out/bench.log" 2>&1 || bench_status=1
    fi
    ;;
  qpp)
    echo "QPP bench at $qpp_lanes lanes"
    make -C "$root/dv/unit/qpp" gls NETLIST="$out/${top}_flat.v" GLS_OUT="$out/verilator" \
      GLS_LANES="$qpp_lanes" > "$out/bench.log" 2>&1 || bench_status=1
    ;;
  decoder | hd_store)
    # A unit laid out at one value of a parameter that differs between its instances gets a
    # wrapper in dv/gls, which takes the netlist under the name <unit>_netlist and may fall
    # back to the RTL under the name <unit>_rtl
    sources="$out/netlist.vlt $out/${top}_flat.v"
    if [ -f "$root/dv/gls/${top}_gls.sv" ]; then
      sed -i "s/^module $top\b/module ${top}_netlist/" "$out/${top}_flat.v"
      sed "s/^module $top\b/module ${top}_rtl/" "$root/rtl/$top.sv" > "$out/${top}_rtl.sv"
      sources+=" $root/dv/gls/${top}_gls.sv $out/${top}_rtl.sv"
    fi
    if [ "$block" = decoder ]; then
      # Every packed case of the decoder bench, whole-array blocks up to K=6,144, the CRC
      # and stability stops, fences and output write errors, unless GLS_CASES names others
      cases=${GLS_CASES:-pack,k6144,crc,stability,fence,dmaerr}
      rtl=$(make -s -C "$root/dv/unit/decoder" -p -n clean BUILD="$build" 2>/dev/null |
        sed -n 's/^SOURCES := //p')
      make -C "$root/dv/unit/decoder" run BUILD="$build" OUT="$out/verilator" \
        SOURCES="$rtl $sources" CASES="$cases" > "$out/bench.log" 2>&1 || bench_status=1
    else
      rtl=$(make -s -C "$root/dv/unit/hd_store" -p -n clean 2>/dev/null | sed -n 's/^SOURCES := //p')
      lanes=$num_siso
      { make -C "$root/dv/unit/hd_store" "$out/verilator/s$lanes/Vtb_hd_store" \
          OUT="$out/verilator" SOURCES="$(tr ' ' '\n' <<< "$rtl" | grep -v "/$top.sv$" |
          paste -sd' ') $sources" && "$out/verilator/s$lanes/Vtb_hd_store"; } \
        > "$out/bench.log" 2>&1 || bench_status=1
    fi
    ;;
  store)
    # The store is laid out at fewer engines than either build has, so the decoder bench
    # is built at the netlist's engine count and runs every case on the RTL and on the
    # netlist. The netlist must pass every case that the RTL passes. Blocks beyond the
    # banks of so few engines fail in RTL as well, and because cases share the buffer's
    # ring, both runs take the same list in the same order. The store checker reads flops
    # inside the store and is left out.
    engines=$(( $(port_width fence_mask) + 1 ))
    echo "decoder bench at $engines engines"
    rtl=$(make -s -C "$root/dv/unit/decoder" -p -n clean NUM_SISO="$engines" 2>/dev/null |
      sed -n 's/^SOURCES := //p')
    sources="$(tr ' ' '\n' <<< "$rtl" | grep -v "/mct_bnd_store_checker.sv$" | paste -sd' ')"
    { make -C "$root/dv/unit/decoder" build BUILD="$build" NUM_SISO="$engines" \
        OUT="$out/rtl" &&
      "$out/rtl/Vmct_decoder_tb_top" +cases=all; } > "$out/rtl.log" 2>&1 || true
    { make -C "$root/dv/unit/decoder" build BUILD="$build" NUM_SISO="$engines" \
        OUT="$out/verilator" SOURCES="$sources $unit_sources" &&
      "$out/verilator/Vmct_decoder_tb_top" +cases=all; } > "$out/netlist.log" 2>&1 || true
    rtl_passed=$(sed -n 's/^PASS \([^ :]*\).*/\1/p' "$out/rtl.log")
    echo "$(grep -c '^PASS ' "$out/rtl.log") cases pass and $(grep -c '^FAIL ' "$out/rtl.log") fail in RTL at $engines engines"
    : > "$out/bench.log"
    if [ -z "$rtl_passed" ]; then
      echo "FAIL gls.store.rtl: no case passes in RTL, see $out/rtl.log" >> "$out/bench.log"
    fi
    for name in $rtl_passed; do
      if grep -q "^PASS $name " "$out/netlist.log"; then
        echo "PASS gls.store.$name" >> "$out/bench.log"
      else
        echo "FAIL gls.store.$name: passes in RTL, not on the netlist, see $out/netlist.log" \
          >> "$out/bench.log"
      fi
    done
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

# Icarus keeps X, with the platform's own cell models. A unit of the DMA master, the context
# unit, the register file or rate recovery has a reset check only where dv/gls holds a bench
# for it.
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
  if [ "$block" = dma ] || [ "$block" = rr ] || [ "$top" = mct_enc_output ]; then
    width_param=(-P "tb_${reset_name}_reset.AxiDataW=$width")
  elif [ "$block" = regs ] || [ "$block" = ctx ]; then
    width_param=(-P "tb_${reset_name}_reset.NumQueues=$queues")
  elif [ "$block" = qpp ]; then
    width_param=(-P "tb_qpp_reset.Lanes=$qpp_lanes")
  elif [ "$top" = mct_iter_block ]; then
    width_param=(-P "tb_${reset_name}_reset.NumSiso=$num_siso")
  elif [ "$top" = mct_iter_post ]; then
    width_param=(-P "tb_${reset_name}_reset.NumSiso=$num_siso" -P "tb_${reset_name}_reset.AxiDataW=$width")
  elif [ "$block" = store ]; then
    for pair in NumSiso:fence_mask Segments:rd_valid CfgW:ctx_cfg SegCtxW:seg_ctx \
      RankW:engine_rank IssueW:rd_issue TailW:tail_beta; do
      width_param+=(-P "tb_bnd_store_reset.${pair%%:*}=$(( $(port_width "${pair#*:}") + 1 ))")
    done
    width_param+=(-P "tb_bnd_store_reset.MetricsW=$(( ($(port_width out_beta) + 1) / engines ))")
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

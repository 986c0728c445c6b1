# Microcline-TDEC

Microcline-TDEC is a turbo encoder and decoder subsystem for LTE shared
channels, written in SystemVerilog. Software posts 64-byte descriptors in
per-queue rings, rings a doorbell over APB4, and finds a completion record in
the queue's completion ring. Decode jobs pass through rate recovery into a
banked code block buffer and run on up to 16 radix-4 SISO engines with QPP
interleaving. Encode jobs run on their own encoder and rate matcher beside
them. The same units run the duo-binary tail-biting turbo code of DVB-RCS.

```
   APB4                                            AXI4 master (256 or 128 bits)
     |                                                  |
+----v-----------------+   completion records  +-------+------------------+
| mct_regs_queues      |---------------------->| mct_axi_dma              |
| registers, rings,    |                       | one read ID per client,  |
| WRR, flush, stats,   |                       | write clients; carries   |
| interrupt, counters  |                       | the memory traffic of    |
+----+-------------+---+                       | every unit below         |
     |             ^ |                         +--------------------------+
     |  completions| | heads, accepts, abort, flush
     |           +-+-v------------------+
     |           | mct_desc_ctx         |
     |           | fetch, validation,   |
     |           | job tables, shadow   |
     |           | slots, retirement    |
     |           +--+-----------+----+--+
     |       decode |    commit |    | encode
     |  +-----------v------+    |  +-v-------------+
     |  | mct_rate_recovery|    |  | mct_encoder   |
     |  | combine, HARQ,   |    |  | PCCC, QPP,    |
     |  | deinterleave     |    |  | interleaver,  |
     |  +--------+---------+    |  | bit selection |
     |           |              |  +---------------+
     |  +--------v---------+ +--v---------------+
     |  | mct_cb_buffer    |>| mct_decoder      |
     |  | banked LLR pool  | | SISO array, QPP, |
     |  +------------------+ | networks, CRC    |
     +--fence, counters----->+------------------+
```

This is release 1.0 of the LTE block with the duo-binary tail-biting mode
of the interface specification built through the whole data path, and with
small code blocks of both codes packed onto engine groups, several decoding
at once. Every feature of the specification, LTE and duo-binary, is built in
both builds and passes its tests, and LTE and duo-binary jobs mix in every
queue and on the array. The figures below are of this RTL unless a row says otherwise, and the
known issues at the end list every missed target, every check that is not in
CI or has not run, and every weakness found so far.

## Builds

| build | SISO engines | queues | AXI data bits |
|---|---|---|---|
| large | 16 | 8 | 256 |
| small | 4 | 4 | 128 |

The build is selected by the file list (`rtl/mct_large.f` or
`rtl/mct_small.f`), which sets the top-level parameters.

## Documents

- `doc/interface.rst`: ports, reset, registers, descriptor, completion record,
  validation, defined points.
- `doc/architecture.rst`: microarchitecture and the bit-exact arithmetic.
- `doc/verification.rst`: verification plan, benches, proofs, coverage and
  the results of the longer runs.
- `doc/design_review.rst`: review findings, their fixes and covering tests.
- `dv/tb/README.rst`: the top-level testbench and its command language.
- `dv/model/README.rst`: the reference model, its channel and the accuracy
  run.
- `dv/mutants/README.rst`: the deliberate test bugs, their waivers, miters
  and the last run of the whole table.
- `sw/include/mct_regs.h`: register header for software.

## Running

The test command, as `.ci/run` gives it on eight cores, is:

```
make -j4 lint test elab mutants MUTANT_JOBS=3
```

`.ci/run` takes both job counts from `nproc` (`-j2` and one mutant at a time on
two cores), and the suites run `nproc / 2` entries side by side.

`make lint` runs Verible's format check, Verilator `-Wall` and slang on both
builds with the checkers bound. `make test` runs the unit and top-level
suites listed in `dv/suites/` side by side, for both builds (it takes no
`BUILD`), and ends with one `N passed, N failed` line. The top-level tests of
one build alone run with `make -C dv/tb ci BUILD=small` (or `large`). `make elab` elaborates both builds with Yosys and
fails on a latch, a combinational loop, an undriven or a multiply driven net.
`make mutants` applies the first draws of the deliberate test bugs in
`dv/mutants/mutants.tsv` (rows M01 to M37), the duo-binary rows that name a
unit bench (M72 to M92) and the rows drawn over the packed decoder (M93 to
M111) to copies of the tree and fails if
one survives that is neither waived with a proof nor listed in
`dv/known_failures.txt`. Verilator 5.052, slang, Yosys with `read_slang`,
Verible, ccache and g++ are needed, and `.ci/run` installs what Debian
provides. `make mutants` also runs the eqy proof of its waived row (M05),
which needs eqy with SymbiYosys and yices.

`make formal` also needs bitwuzla. `make synth`, `make synth-smu`,
`make synth-qpp`, `make pnr`, `make gls` and `make gls-top` need
OpenROAD-flow-scripts with its ASAP7 platform and `FLOW_HOME` set to its
`flow` directory, and both gate-level targets need Icarus Verilog as well. These run outside CI, each on its own:

| command | what it does | time on this machine |
|---|---|---|
| `make -C dv/tb long BUILD=large` (or `small`) | longer top-level tests | 8 minutes for the large build, 80 s for the small one, after `make test` has built the testbench |
| `make -C dv/tb db BUILD=small` (or `large`) | the duo-binary tests of the CI list alone | a part of the CI list's time (1.5 minutes for the small build's whole list and 4.4 for the large one, after `make test` has built the testbench) |
| `make mutants-long` | every row of the mutant table, with the eqy proofs of the two waivers and the miters of the listed survivors | not run whole on this table of 111 rows. Before packing, 38.7 minutes for all 92 rows then in it with `MUTANT_JOBS=3` on a fresh clone beside CI and layouts, miters included, half an hour of it the M36 miter's time-out |
| `make formal JOBS=4` | SymbiYosys proofs of `formal/` and the same properties in Verilator | 10.2 minutes with `JOBS=3` beside other builds, all 70 passed (37 proofs and 33 Verilator runs), the packed iteration control proofs included |
| `make coverage BUILD=large` (or `small`) | line, branch and named cover point coverage over the CI list | 9.6 minutes for the large build and 5.7 for the small one on a fresh clone held to two cores before the encoder abort sweep was added (19 and 16 minutes with it, build included, on a machine loaded with layouts) |
| `make accuracy` | frame error rates of the C++ models and the FER 1e-2 crossings of the LTE and duo-binary blocks, one thread a core (`ACCURACY_ARGS="--threads N"` limits it, `--code lte` or `--code db` runs one block) | 20 minutes for the LTE block with `--threads 4` on a fresh clone, beside a detailed route, and 29 minutes for the duo-binary block with `--threads 3` beside other jobs |
| `make synth BUILD=small` (or `large`) | whole-design synthesis, each distinct module mapped once, and timing unit by unit | 19 to 32 minutes for the large build with `SYNTH_JOBS=2` beside layouts, 7.4 to 23 minutes for the small build beside layouts (59 minutes with `SYNTH_JOBS=2` on a more heavily loaded machine, when the encoder's input stage alone took 29 minutes to map) |
| `make pnr BUILD=large BLOCK=mct_qpp_agu` | layout of one block (or of several, named in `BLOCK`) with the stock OpenROAD flow; without `BLOCK` every block of the build | 10 to 30 minutes for the small encoder stages, 2 to 40 minutes for the small register file units and an hour for its ring unit, 50 minutes to 1 hour 30 minutes for the QPP unit, 1 hour 30 minutes for the encoder's selection stage and 1 hour 12 minutes to 1 hour 40 minutes for the SISO engine (its detailed route peaks at 16 to 17 GB) on a shared machine; one detailed route of the register file and queue manager needs over 20 GB |
| `make gls BLOCK=mct_qpp_agu` (or `mct_siso`) | the block's unit bench on the routed netlist of a finished `make pnr BUILD=large BLOCK=...` run, or on the netlist given by `NETLIST=`, and a reset check from X in Icarus | 6 to 11 minutes once a netlist exists |
| `make gls-top` | the top-level tests `decode_harq` and `encode` with each of the eight units of the small build's synthesized netlist in turn in place of its RTL, and a reset check from X on the whole netlist in Icarus, once `make synth BUILD=small` has run | 1 to 3 minutes a unit on a loaded machine, 31 to 37 minutes and 4.2 GB for rate recovery, 15 to 20 minutes for the encoder (its flattening peaks at 9.2 GB) and 19 to 58 minutes and 8.2 GB for the decoder (the longer beside CI and the whole mutant table), almost all of it the Verilator build, and 4.2 minutes and 11 GB for the Icarus reset check; 1.5 to 2.5 hours in all |
| `make synth-smu`, `make synth-qpp` | synthesis and timing of the state metric engine and the QPP address unit | minutes on a quiet machine |

## Features in this release

- APB4 register file with the full register map of the interface
  specification, 8 (4) descriptor and completion rings with wrap-bit indices
  and forward-only doorbells, weighted round-robin, pause and resume, interrupt
  coalescing, per-queue statistics read through a snapshot (completions by
  status, decoded bits, iterations, early stops), and performance counters
  including the longest idle gap of the array.
- Queue abort and flush at the defined points of the interface
  specification: an aborted job stops at its next defined point in whatever
  stage it is and completes ABORTED, a flush pauses the queue, aborts its jobs
  and completes every unaccepted descriptor FLUSHED as completion slots free
  up, and other queues run on bit-exact.
- Head prefetch and validation for every queue, with every rule of the error
  table including the QPP permutation check, context capture of the live
  tables, an 8-entry decode job table, two shadow slots, a 2-entry encode
  table, and completions retired per queue, so no queue waits for another.
- AXI4 DMA master with one read ID per client, 32 outstanding read bursts,
  buffer space reserved before issue, and response errors mapped to job errors.
- Rate recovery from any redundancy version with repetition, filler and
  null handling, the LTE parity-2 offset, HARQ store and combine with
  saturation, HARQ write-back, and HARQ ordering across jobs.
- Decoder core with up to 16 radix-4 SISO engines, Log-MAP or Max-Log-MAP per
  job, P from 1 to S, QPP address units, banked extrinsic memory and
  permutation networks, sliding windows, CRC and stability stops, iteration
  counts, and lanes run in passes over the unfenced engines.
- Turbo encoder and rate matcher: the 8-state PCCC at 8 information bits a
  cycle in both constituents, with interleaved addresses from the QPP address
  unit in its encoder mode, LTE trellis termination, sub-block interleaving
  with the parity-2 offset, and bit selection of 64 circular-buffer positions
  a cycle with null skipping, limited buffers and repetition. The next job
  encodes while the previous one selects.

- Duo-binary tail-biting turbo code of DVB-RCS, N = 24 to 2,400 couples,
  decode and encode, in the same units as the LTE code. Validation of the
  mode's descriptors and setup of every derived value (P, M, windows, ARP
  seeds, N mod 7, E), the address unit's ARP mode for the decoder lanes and
  the encoder, the SISO engine's duo-binary gammas with the spread clip,
  trellis select, symbol metrics, extrinsics and decisions, rate recovery's
  depuncturing into the decoder layout, and the encoder's two passes with
  circulation states, ARP order, puncturing and the stream order. In the
  decoder the boundary store wraps lane 0 and lane P-1 for the tail-biting
  code, the extrinsic banks hold the three values of a couple in 12 bits a
  half, the level-1 swap is applied between the networks and the engines, and
  the CRC and stability stops run over the 2N decisions. Abort, flush, fence,
  the defined points and completion order apply to the mode's jobs as to LTE
  jobs, and QSTAT_BITS counts 2N for them.
- Packing of small code blocks onto engine groups, for both codes. A block
  whose P is small takes an aligned group of G engines and the banks of the
  same indices (G = 4, 8 or 16 in the large build, so up to four blocks at
  once, and G = 2 or 4 in the small one, up to two). Setup picks the
  smallest G that holds the block's layout in every store and keeps its
  region within a (Q + 2)-th of the pool. The head shadow slot commits into
  the free group of its size with the most unfenced engines, a skipped block
  is reported at once without a group, and blocks end in any order while
  code block regions are released in commit order. Each running block has
  its own sequencer, address unit segments, boundary latches and retiring
  context, the boundary store's networks rotate per group, engines take their
  lane from their rank among the block's unfenced engines, and the CRC and
  output unit is shared. Fences, aborts and flushes apply per block as the
  interface specification states, and PERF_ENGINE_BUSY, PERF_RUNNING_MAX and
  PERF_DRAIN_WAIT count the array's use. Results are bit-exact with one
  block at a time, so the reference model is unchanged.

## Test status

A run of `.ci/run` on a fresh clone of this tree's code with an empty HOME,
on eight cores while one layout used the same cores, passed in 11.4
minutes: `make lint`, `make test` with 1,241 passed, 0 failed and no listed
test passing, `make elab` on both builds, and `make mutants` over rows M01
to M37 and M72 to M111 of the table. Of those 77 rows, 56 were killed, 5 are
rejected by slang (not built), 1 is waived with an eqy proof of equivalence
(M05), 9 are listed survivors (M20, M36, M77, M78, M90, M95, M97, M102 and
M104, all but M97 with their proofs named) and 6 have their line gone.
After that run one function of the top-level testbench was restructured
without changing what it checks; its seven DMA error, completion error and
abort tests were run again in both builds and pass.

## Measured results

| figure | large | small | target | measured by |
|---|---|---|---|---|
| throughput, back-to-back K=6,144, HARQ combine, 6 iterations, 100-cycle memory with 25 % stalls | 2.334 bits/clock | 0.645 bits/clock | 2.2 / 0.6 | `make test` (top `throughput`) |
| array idle per block boundary with the next block ready, mixed sequence | 1 cycle (largest, PERF_IDLE_MAX), 1.1 (mean) | 1 cycle (largest), 1.1 (mean) | at most 64 | `make test` (top `reconfig`) |
| cycles per block boundary with a segment free and the next block not yet loaded (PERF_IDLE_NOT_READY), same sequence | 227.5 cycles (mean) | 410.5 cycles (mean) | reported separately | `make test` (top `reconfig`) |
| array idle from an abort of the active block to the next block's first read | 7 to 10 cycles | 7 to 10 cycles | at most 64 | `make test` (`decoder_large`, `decoder_small`) |
| decode throughput beside a queue of K=6,144 encode jobs, 6 iterations | 2.335 bits/clock (2.315 alone) | 0.645 (0.640 alone) | unaffected | `make test` (top `encode_mixed`) |
| encoder, K=6,144, E=18,444, 100-cycle memory with 25 % stalls | 902 cycles a job back to back, 1,620 for one job | 991 and 1,846 | 8 information bits a cycle (768 cycles a job) | `make test` (top `encode_cycles`) |
| encoder, same job, 100-cycle memory without stalls | 773 cycles a job back to back | 773 | 768 | `make test` (`encoder`) |
| duo-binary encoder, rate 1/3, 100-cycle memory without stalls | 1,207 cycles a job back to back at N=2,400, 383 at N=752 | 1,207 and 383 | keep up with the array | `make test` (`encoder`) |
| encoder bit selection, slowest block size (K=40, E=3·(K+4)) | 32.4 values a cycle | 32.6 | 24 | `make test` (`encoder`) |
| half-iteration, K=6,144, 6 iterations | 221.7 cycles (P=16) | 797.7 cycles (P=4) | 222 / 798 | `make test` (`decoder_smoke_large`, `decoder_smoke_small`) |
| duo-binary half-iteration, one block at a time, 6 against 3 iterations | 109.0 cycles at N=864 (P=12), 189.0 at N=2,400 (P=15) | 253.0 at N=864, 637.0 at N=2,400 (P=4) | M + L + 14: 110 and 190 / 254 and 638 | `make test` (top `db_throughput_864`, `db_throughput_2400`) |
| duo-binary throughput, back-to-back blocks, rate 1/3, 6 iterations, 100-cycle memory with 25 % stalls | 1.285 bits/clock at N=864, 2.109 at N=2,400 | 0.564 and 0.628 | reported | `make test` (top `db_throughput_864`, `db_throughput_2400`) |
| array idle per block boundary with the next block ready, LTE and duo-binary blocks alternating | 1 cycle (largest), 1.1 (mean) | 1 cycle (largest), 1.1 (mean) | at most 64 | `make test` (top `db_reconfig`) |
| packed decoding, back-to-back K=128 blocks (K=64 in the small build), rate 1/3, no HARQ, 6 iterations, no early stop, every queue, 100-cycle memory with 25 % stalls | 0.931 bits/clock, 4 blocks at once | 0.236 bits/clock, 2 at once | 0.7 / 0.18 | `make test` (top `pack_throughput`) |
| idle cycles of a group between its blocks, with the next block ready and a free group of its size | 1 cycle (largest, `pack_throughput`), 3 (largest, `pack_reconfig`) | 1 and 2 | at most 64 | `make test` (top `pack_throughput`, `pack_reconfig`) |
| busy cycles of four small blocks of different stop rules decoded together, against one at a time | 0.40 | 0.54 (two at a time) | below 0.85 (the test's own limit) | `make test` (top `pack_decisions`) |
| rate recovery, back-to-back K=6,144 combine jobs, 100-cycle memory with 25 % stalls | 1,712 cycles a job | 3,754 cycles a job | inside the block's decode time | `make test` (`rr`) |
| rate recovery, a stream of K=128 jobs (K=64 in the small build), E=3K+12, no HARQ, 100-cycle memory with 25 % stalls | 127.0 cycles a job | 116.1 cycles a job | 140 / 355.6 | `make test` (`rr`) |
| fixed-point Log-MAP gap to double-precision Log-MAP at FER 1e-2 | 0.121 dB (95 % interval 0.107 to 0.125) | same model | 0.25 dB | `make accuracy` |
| Max-Log-MAP, scale 0.75, gap at FER 1e-2 | 0.248 dB (95 % interval 0.227 to 0.250) | same model | 0.4 dB | `make accuracy` |
| duo-binary, N = 752, rate 1/3, 8 iterations: fixed-point Log-MAP gap to double-precision Log-MAP at FER 1e-2 | 0.106 dB (95 % interval 0.087 to 0.119) | same model | 0.25 dB | `make accuracy` (`--code db`) |
| duo-binary, same block: Max-Log-MAP, scale 0.75, gap at FER 1e-2 | 0.195 dB (95 % interval 0.168 to 0.200) | same model | 0.4 dB | `make accuracy` (`--code db`) |
| state metric loop slack, ASAP7 slow corner, 3,125 ps, after synthesis | +714.5 ps with the duo-binary neighbour select (+441.4 ps before it) | same unit | 0 | `make synth-smu` |
| QPP address unit worst slack, same conditions | +975.0 ps (every path, with the ARP mode), +967 ps before it | not run | 0 | `make synth-qpp` |
| whole design, worst register-to-register slack, same conditions, before placement | +744.0 ps between units (the same counting the top's ports), +1,059.7 ps inside them, TNS 0 | +1,024.0 ps between units (+887.3 ps counting the top's ports), +1,082.8 ps inside them, TNS 0 | 0 | `make synth BUILD=large`, `BUILD=small` |
| whole design, cells and area before placement | 2,471,572 cells, 395,592 µm², 497 macros | 1,186,100 cells, 230,116 µm², 336 macros | none | `make synth BUILD=large`, `BUILD=small` |
| iteration control, cells before placement | 115,776 cells, 15,467 µm² | 102,051 cells, 13,705 µm² | none | `make synth BUILD=large`, `BUILD=small` |
| boundary store, cells before placement | 165,837 cells, 20,287 µm², 32 macros | 31,769 cells, 5,748 µm², 8 macros | none | `make synth BUILD=large`, `BUILD=small` |
| decoder, cells before placement | 1,613,925 cells, 209,876 µm², 176 macros, +1,392.2 ps inside it | 484,598 cells, 74,045 µm², 76 macros, +1,415.6 ps | none | `make synth BUILD=large`, `BUILD=small` |
| QPP address unit layout, after detailed routing, at the lane count of one decoder segment (every segment has its own read, parity and write units with packing) | 4 lanes: 15,303 cells, 1,726 µm², 45.8 % utilization, setup +349.2 ps and TNS 0 (WC), hold +24.2 ps (BC), 0 DRC, 7.76 mW (WC), 83 hold buffers, no unconstrained port or endpoint. The 16-lane layout before packing gave +404.3 ps and +45.6 ps | 2 lanes: 11,756 cells, 1,323 µm², 46.5 %, setup +402.4 ps, hold +28.3 ps, 0 DRC, 4.87 mW, 114 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_qpp_agu`, `BUILD=small` |
| iteration control layouts by unit, after detailed routing | `mct_iter_seq` (the same module in both builds), second attempt with a 20 ps hold margin: 460 cells, +120.2 ps, +12.8 ps; the first missed hold by 3.0 ps on its `issue` outputs. `mct_iter_block` (context 0) 5,273 cells, +145.4 ps, +16.7 ps. `mct_iter_hd_plane` (one of the hard-decision store's eight planes, buffer 0, full size) 10,828 cells, 1,387 µm², +1,396.2 ps, +30.0 ps. Setup at WC with TNS 0, hold at BC, 0 DRC, no unconstrained port or endpoint. The sequencer and block control netlists pass 66 decoder bench cases (every packed case, K = 6,144, the stop rules, fences and output write errors) and their reset checks; the plane's passes the store bench (42 cases) with its buffer 1 twin checked through an inverted buffer select. `mct_iter_post` 14,967 cells, 2,019 µm², +1,313.7 ps, +39.1 ps, 251 hold buffers, its netlist passes the 66 decoder bench cases and the reset check | `mct_iter_block` 5,043 cells, +142.8 ps, +15.2 ps, 42 decoder bench cases and the reset check pass. `mct_iter_seq` is the same module (its netlist passes the small bench too). `mct_iter_post` 13,201 cells, 1,811 µm², +1,304.3 ps, +38.5 ps, 244 hold buffers, 42 decoder bench cases and the reset check pass on its netlist. `mct_iter_hd_plane` 10,568 cells, 1,359 µm², +1,121.4 ps, +29.6 ps, 0 hold buffers, its netlist passes the small store bench (18 cases; the plane has no reset, so no reset check) | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=<unit>`, `BUILD=small`, `make gls BLOCK=<unit>` |
| boundary store layouts, after detailed routing | the store at 2 engines and 2 segments (the same configuration for both builds), second attempt: 17,323 cells, 8 macros, 4,163 µm², 48.0 % utilization, setup +559.2 ps and TNS 0 (WC), hold +31.6 ps (BC), 0 DRC, 18.1 mW (WC), 1,306 hold buffers. The first attempt missed setup by 147.6 ps (TNS −29,060.9 ps) on the paths from `seg_ctx` to the initial metric outputs, whose budget left 20 % of the period for the store; the second gives those outputs a flop capture budget, because the SISO engine takes them straight into its init flops. The first attempt's netlist passes all 95 decoder bench cases that the RTL passes at 2 engines, and its reset check, and so does the second's. The lane networks at 40 bits a value have configurations and no layout | lane networks at full size: `mct_bnd_store_gather` 3,118 cells, +80.9 ps, +61.6 ps; `mct_bnd_store_scatter` 2,996 cells, +356.4 ps, +65.2 ps; 0 DRC, TNS 0, each netlist 5,000 random vectors against the lane map with none wrong | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_bnd_store`, `make pnr BUILD=small BLOCK=mct_bnd_store_gather`, `make gls BLOCK=<block>` |
| encoder setup stage layout, after detailed routing | 4,492 cells, 511 µm², 49.9 % utilization, setup +1,600.5 ps and TNS 0 (WC), hold +17.8 ps (BC), 0 DRC, 1.64 mW (WC), 1 hold buffer | same module | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_enc_setup` |
| QPP address unit, routed netlist through the QPP unit bench | 4-lane netlist of the packed RTL: 13 of 13 case groups pass and the reset check from X passes, run by the steps of `make gls` by hand with the bench at 4 lanes, because the target builds the bench at 16 (before packing, 12 passed with the 16-lane netlist) | 2-lane netlist: 13 of 13 and the reset check pass, by the same hand run | bit-exact | `make gls BLOCK=mct_qpp_agu` (steps run by hand, see the known issues) |
| SISO engine layout, after detailed routing | with the duo-binary datapath and 5 macros: 59,146 cells, 7,627 µm², 47.1 % utilization, setup +560.2 ps and TNS 0 (WC), hold +22.4 ps (BC), 0 DRC, 47.2 mW (WC), 3,543 hold buffers; setup +1,351.4 ps (BC) and hold +61.3 ps (WC) (50,453 cells, +693.5 ps and +8.0 ps before the mode) | same module | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_siso` |
| DMA master layout (22 macros), after detailed routing, second attempt | 46,813 cells, 9,809 µm², 38.7 % utilization, setup +1,079.9 ps and TNS 0 (WC), hold −15.4 ps (BC, missed), 0 DRC, 51.1 mW (WC), 5,024 hold buffers. The third attempt (BC budget 180 ps) stopped in CTS at the hold buffer limit, 8,359 buffers with −94.6 ps left | third attempt, 12 macros, BC budget 180 ps and a 20 ps hold margin: 33,169 cells, 6,398 µm², 39.0 %, setup +1,214.3 ps, hold +30.8 ps, 0 DRC, 29.8 mW, 4,055 hold buffers. The first attempt (6 macros) missed hold by 24.0 ps, the second (without the margin) by 3.6 ps | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_axi_dma`, `BUILD=small` |
| DMA write engine layout (`mct_dma_write`), after detailed routing | 10,392 cells, 1,250 µm², 51.5 % utilization, setup +1,252.8 ps and TNS 0 (WC), hold +19.9 ps (BC), 0 DRC, 3.35 mW (WC), 6 hold buffers; its netlist passes the DMA bench (6 of 6) and the reset check | not run | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_dma_write`, `make gls BLOCK=mct_dma_write` |
| DMA read engine layout (`mct_dma_read`, 22 macros), after detailed routing, first attempt | 33,478 cells, 8,318 µm², 37.5 % utilization, setup +1,153.3 ps and TNS 0 (WC), hold −18.0 ps (BC, missed on 43 AXI address outputs), 0 DRC, 47.1 mW (WC), 2,086 hold buffers, 65 minutes, 12.7 GB; its netlist passes the DMA bench (6 of 6) and the reset check. Its port budgets were the whole DMA master's clock insertion figures (355 and 260 ps), but its own routed tree is 242 to 328 ps at WC and 153 to 199 ps at BC. The second attempt's configuration (240 and 150 ps, 20 ps hold margin) is committed and was not run. Retimed by hand in OpenSTA on the first attempt's routed database with that SDC, it gives +1,038.3 ps and +12.7 ps, which is not a layout figure | not run (the whole DMA master meets every target) | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_dma_read`, `make gls BLOCK=mct_dma_read` |
| context unit layouts by unit, after detailed routing | `mct_desc_ctx_check` 6,850 cells, +1,362.7 ps, +22.0 ps. `mct_desc_ctx_setup` 7,132 cells, +1,616.4 ps, +19.5 ps. `mct_desc_ctx_enc` 6,203 cells, +293.3 ps, +18.3 ps. `mct_desc_ctx_fetch` 5,634 cells, +339.6 ps, +18.5 ps. `mct_desc_ctx_retire` 11,639 cells, +178.4 ps, +38.3 ps. `mct_desc_ctx_jobs` at 2 of its 8 job slots: 19,100 cells, 2,587 µm², +158.5 ps, +40.2 ps, 1,903 hold buffers. Setup at WC with TNS 0, hold at BC, 0 DRC each, and each netlist passes the context bench (28 of 28) with the other units in RTL, except the job table's, which passes 27 of 28 because `abort_waiting` needs more than 2 slots (the RTL at 2 slots fails it the same way), and its reset check passes | `mct_desc_ctx_check` is the same module. `mct_desc_ctx_setup` 6,171 cells, +1,564.3 ps, +21.9 ps. `mct_desc_ctx_enc` 6,174 cells, +309.9 ps, +18.6 ps. `mct_desc_ctx_fetch` 4,046 cells, +372.7 ps, +14.1 ps. `mct_desc_ctx_retire` 6,296 cells, +250.9 ps, +23.8 ps. `mct_desc_ctx_jobs` at 2 slots: 19,048 cells, +182.6 ps, +41.2 ps. Every netlist passes the context bench (28 of 28; the job table 27 of 28 as in the large build) | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=<unit>`, `BUILD=small`, `make gls BLOCK=<unit>`, `BUILD=small` |
| code block buffer layout (register file macros), after detailed routing, second attempt | not run | 48 macros: 30,751 cells (7,725 of them hold buffers), 15,710 µm², 37.8 % utilization, setup +612.8 ps and TNS 0 (WC), hold −12.7 ps (BC, missed), 0 DRC, 91.0 mW (WC). The first attempt stopped in CTS at the hold buffer limit with −368.5 ps. Its netlist passes `decode_harq` and `encode` at the RTL cycle counts | slack ≥ 0, no DRC | `make pnr BUILD=small BLOCK=mct_cb_buffer`, `make gls-top` with the buffer's netlist |
| rate recovery layouts by unit (`mct_rr_*`), after detailed routing | `mct_rr_hout_write` 3,812 cells, +334.7 ps, +11.9 ps. `mct_rr_llr_align` 8,624 cells, +705.4 ps, +34.4 ps. `mct_rr_db_fill` 4,225 cells, +1,105.9 ps, +11.9 ps. `mct_rr_walk_array` (buffer array 0 of the walk's three) 17,586 cells, +805.7 ps, +33.1 ps. `mct_rr_deint_stream` at 4 engines (stream 0 of three; 27,159 cells at 16 engines) 18,674 cells, +1,370.4 ps, +16.7 ps. `mct_rr_job_seq` 14,604 cells, 1,873 µm², +222.5 ps, +36.4 ps, 737 hold buffers. Setup at WC with TNS 0, hold at BC, 0 DRC, no unconstrained port or endpoint. Each netlist passes the rate recovery bench (63 of 63) and its reset check. `mct_rr_db_rows`, `mct_rr_fetch` and the buffer's 192 macros (`mct_rr_buffer`) have configurations and no layout | `mct_rr_hout_write` 3,254 cells, +340.8 ps, +12.1 ps. `mct_rr_llr_align` 3,807 cells, +1,050.5 ps, +45.8 ps. `mct_rr_db_fill` 3,719 cells, +1,358.6 ps, +3.6 ps. `mct_rr_job_seq` 14,406 cells, +224.9 ps, +38.5 ps, 704 hold buffers. `mct_rr_deint_stream` is the same module. Each netlist passes the bench (63 of 63) and its reset check. `mct_rr_walk_array` has no layout | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=<unit>`, `BUILD=small`, `make gls BLOCK=<unit>` |
| register file APB and glue logic layout (`mct_regs_apb`: decode, read multiplexer, response, status, error, interrupt and eligibility flops), after detailed routing | 1,829 cells, 174 µm², 67.4 % utilization, setup +294.1 ps and TNS 0 (WC), hold +14.0 ps (BC), 0 DRC, 0.07 mW (WC), 100 hold buffers; its netlist passes the register bench (27 of 27) and the reset check | 1,667 cells, 156 µm², 67.4 %, setup +251.2 ps, hold +17.9 ps, 0 DRC, 0.06 mW, 87 hold buffers, register bench 27 of 27 and reset check | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_apb`, `BUILD=small`, `make gls BLOCK=mct_regs_apb` |
| register file table unit layout (`mct_regs_tables`), after detailed routing | 5,034 cells, 551 µm², 50.4 % utilization, setup +631.9 ps and TNS 0 (WC), hold +23.3 ps (BC), 0 DRC, 0.40 mW (WC), 43 hold buffers | 4,834 cells, 531 µm², 49.6 %, setup +591.8 ps, hold +21.9 ps, 0 DRC, 0.42 mW, 18 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_tables`, `BUILD=small` |
| register file performance counters layout (`mct_regs_perf`), after detailed routing, with the packing counters | 2,402 cells, 278 µm², 52.5 % utilization, setup +1,293.5 ps and TNS 0 (WC), hold +12.5 ps (BC), 0 DRC, 0.14 mW (WC), 1 hold buffer | 2,449 cells, 284 µm², 52.2 %, setup +1,284.8 ps, hold +10.6 ps, 0 DRC, 0.13 mW, 0 hold buffers. Its netlist passes the register bench (27 of 27) and the statistics bench (4 of 4) in each build, run by hand, because `make gls` has no path for the register units other than `mct_regs_apb` | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_perf`, `BUILD=small` |
| queue arbiter layout (`mct_regs_wrr`), after detailed routing, second attempt | 363 cells, 33 µm², 53.1 % utilization, setup +1,248.7 ps and TNS 0 (WC), hold +13.0 ps (BC), 0 DRC, 0.06 mW (WC), 2 hold buffers. The first attempt, without a hold margin, missed hold by 1.0 ps | 219 cells, 20 µm², 56.8 %, setup +1,410.2 ps, hold +12.6 ps, 0 DRC, 0.03 mW, 3 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_wrr`, `BUILD=small` |
| queue flush unit layout (`mct_regs_flush`), after detailed routing, second attempt | 975 cells, 95 µm², 69.0 % utilization, setup +455.3 ps and TNS 0 (WC), hold +14.2 ps (BC), 0 DRC, 0.04 mW (WC), 18 hold buffers. The first attempt, without a hold margin, missed hold by 6.1 ps | 511 cells, 48 µm², 71.1 %, setup +453.9 ps, hold +12.8 ps, 0 DRC, 0.02 mW, 31 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_flush`, `BUILD=small` |
| queue ring unit layout (`mct_regs_ring`), after detailed routing, second attempt | 24,777 cells, 2,825 µm², 49.4 % utilization, setup +13.7 ps and TNS 0 (WC), hold +37.5 ps (BC), 0 DRC, 2.91 mW (WC), 9 hold buffers. The first attempt, without a setup margin, missed setup by 1.8 ps | 12,647 cells, 1,434 µm², 49.1 %, setup +91.5 ps, hold +23.5 ps, 0 DRC, 1.35 mW, 3 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_ring`, `BUILD=small` |
| interrupt coalescing unit layout (`mct_regs_irq`), after detailed routing | 2,670 cells, 302 µm², 49.8 % utilization, setup +1,778.2 ps and TNS 0 (WC), hold +6.3 ps (BC), 0 DRC, 0.31 mW (WC), 0 hold buffers | 1,361 cells, 149 µm², 51.1 %, setup +1,774.1 ps, hold +0.1 ps, 0 DRC, 0.15 mW, 0 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_irq`, `BUILD=small` |
| completion writer layout (`mct_regs_cpl`), after detailed routing | 4,399 cells, 544 µm², 52.4 % utilization, setup +1,528.0 ps and TNS 0 (WC), hold +14.5 ps (BC), 0 DRC, 1.05 mW (WC), 1 hold buffer, with the completion code sideband | 3,292 cells, 407 µm², 51.4 %, setup +1,419.4 ps, hold +18.8 ps, 0 DRC, 0.84 mW, 4 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_cpl`, `BUILD=small` |
| per-queue statistics unit layout (`mct_regs_stats`), after detailed routing | 37,699 cells, 4,796 µm², 49.0 % utilization, setup +320.9 ps and TNS 0 (WC), hold +32.9 ps (BC), 0 DRC, 3.49 mW (WC), 196 hold buffers, with the completion code sideband | 19,786 cells, 2,497 µm², 49.0 %, setup +485.3 ps, hold +39.1 ps, 0 DRC, 1.76 mW, 40 hold buffers | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_regs_stats`, `BUILD=small` |
| encoder trellis stage layout with the duo-binary logic, after detailed routing | 7,714 cells, 930 µm², 47.9 % utilization, setup +97.9 ps and TNS 0 (WC, on the ARP mode's start of the address unit; +1,322.7 ps before the mode), hold +12.3 ps (BC), 0 DRC, 7.62 mW (WC), 1 hold buffer; its netlist passes the encoder bench (32 of 32) and the reset check | same module | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_enc_trellis`, `make gls BLOCK=mct_enc_trellis` |
| encoder staging stage layout (4 macros), after detailed routing, with the RAM wrapper of the code block buffer change | 3,647 cells, 1,558 µm², 47.1 % utilization, setup +1,656.9 ps and TNS 0 (WC), hold +12.2 ps (BC), 0 DRC, 7.87 mW (WC), 251 hold buffers; bench 32 of 32 and the reset check on its netlist | same module | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_enc_staging`, `make gls BLOCK=mct_enc_staging` |
| encoder output stage layout, after detailed routing, with the RAM wrapper of the code block buffer change | 7 macros: 7,229 cells, 1,575 µm², 50.2 % utilization, setup +1,137.9 ps and TNS 0 (WC), hold +4.0 ps (BC), 0 DRC, 14.0 mW (WC), 957 hold buffers; bench 32 of 32 and the reset check on its netlist | 4 macros: 4,099 cells, 884 µm², 49.7 %, setup +1,247.6 ps, hold +8.6 ps, 0 DRC, 7.99 mW, 416 hold buffers; bench 32 of 32 and the reset check | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_enc_output`, `BUILD=small`, `make gls BLOCK=mct_enc_output` |
| encoder selection stage layout with the duo-binary logic, after detailed routing, at half its window (8 low ports and 32 rows, where the stage has 16 and 64; 46,105 cells whole before the mode) | 24,362 cells, 2,551 µm², 39.6 % utilization, setup +407.1 ps and TNS 0 (WC), hold +39.8 ps (BC), 0 DRC, 4.65 mW (WC), 267 hold buffers; its netlist passes 28 encoder bench cases (the rate and throughput checks are left out, because half the window halves the rate) | 23,491 cells, 2,441 µm², 39.4 %, setup +565.1 ps, hold +43.5 ps, 0 DRC, 5.02 mW, 335 hold buffers; the same 28 cases pass | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_enc_select`, `BUILD=small`, `make gls BLOCK=mct_enc_select` |
| encoder input stage layout, after detailed routing, at a quarter of its bit store (KMax = 1,536; 90,447 cells at full size) | 22,621 cells, 2,890 µm², 46.4 % utilization, setup +1,046.1 ps and TNS 0 (WC, from `job_abort` to the input request, which does not depend on the store size), hold +46.8 ps (BC), 0 DRC, 4.88 mW (WC), 358 hold buffers; its netlist passes the 9 encoder bench cases that fit the store (K up to 1,008, N up to 212) | 22,398 cells, 2,899 µm², 46.2 %, setup +1,011.0 ps, hold +37.9 ps, 0 DRC, 3.81 mW, 287 hold buffers; the same 9 cases pass | slack ≥ 0, no DRC | `make pnr BUILD=large BLOCK=mct_enc_input`, `BUILD=small`, `make gls BLOCK=mct_enc_input` |
| synthesized netlist, top-level `decode_harq` and `encode` with each unit in turn as netlist, and the reset check from X on the whole netlist | not run | each of the eight units (reset synchronizer, code block buffer, DMA master, register file, context unit, rate recovery, encoder and decoder) passed both tests with the RTL cycle counts of the time (15,364 and 5,814), bit-exact against the model, before packing. The reset check passed (520 checks). With packing only the decoder's netlist was run again: both tests pass at the packed RTL's cycle counts (15,449 and 5,814). | bit-exact, control outputs known after reset | `make gls-top` |
| SISO engine, routed netlist through the SISO unit bench | the layout in Block layouts at both corners, with the duo-binary datapath: 168 passed (96 of them duo-binary), 0 failed, reset check from X passes | same module | bit-exact | `make gls BLOCK=mct_siso` |
| line and branch coverage over the CI list, duo-binary and packing tests included | 95.5 % lines, 97.4 % branches, 209 of 209 checks passed | 95.7 %, 97.6 %, 209 of 209 | 90 %, every cover point of the plan | `make coverage BUILD=large`, `BUILD=small` |

The idle time with the next block not yet loaded comes from short blocks in
the mixed sequence, which decode faster than rate recovery can load the next
one behind a 100-cycle memory. The specification reports it separately from
the reconfiguration figure. Before packing it was 184.6 and 344.7 cycles a
boundary. With packing the counter counts every cycle with a free segment,
not only cycles with the whole array idle, so the first K = 40 block's 644
cycles on one group, while the K = 6,144 block behind it loads, now count.
That is 58.5 cycles a boundary in both builds. Counted the old way (array
empty) the packed RTL gives 168.9 and 351.9 cycles on the same seed, and a
run with a zero-latency memory is 76 cycles quicker than before packing in
both builds. One seed's mean moves by about 15 cycles a boundary (25 in the
small build) with the memory seed, and about 220 of its cycles are the wait
for the first block, which is not a boundary. The accuracy figures come from one run of
`make accuracy` with at least 100 frame errors at every point that brackets
a crossing, and the verification plan gives every point. The synthesis
figures are before placement. Both builds were synthesized on this RTL
(`make synth` at commit d13965e, whose RTL this tree keeps, 31 and 23 minutes
with `SYNTH_JOBS=2` beside five layouts). The layout figures are after detailed routing,
timed with extracted parasitics at each corner.

## Block layouts at both corners

The blocks below were laid out again by `make pnr BUILD=<build> BLOCK=<block>`
at commit d13965e (the SISO engine at d7a1d26, and the large build's encoder
trellis and output stages, DMA write engine, context fetch, retire and job
table, iteration post unit and hard-decision plane, rate recovery job
sequencer and LLR aligner, and statistics unit at 9b2196c), whose RTL and
layout configurations this tree keeps, and timed after detailed routing with
extracted parasitics at both corners. The gate of `make pnr` fails a block on
negative setup or hold slack at WC or at BC, a router DRC violation, or a port
or endpoint without a delay. Every row passes it. Each row's WC setup and BC
hold equal those of the block's earlier layout in the table above, except the
SISO engine's: its RAM wrappers now fold words into macro words, and the table
above gives this layout's figures.

| block | build | laid out as | cells | WC setup (ps) | BC setup (ps) | BC hold (ps) | WC hold (ps) | DRC | hold buffers |
|---|---|---|---|---|---|---|---|---|---|
| `mct_siso` | large | whole | 59,146 | +560.2 | +1,351.4 | +22.4 | +61.3 | 0 | 3,543 |
| `mct_desc_ctx_check` | large | whole | 6,850 | +1,362.7 | +1,562.0 | +22.0 | +22.9 | 0 | 2 |
| `mct_desc_ctx_enc` | large | whole | 6,203 | +293.3 | +468.2 | +18.3 | +21.5 | 0 | 1 |
| `mct_desc_ctx_setup` | large | whole | 7,132 | +1,616.4 | +1,830.6 | +19.5 | +32.1 | 0 | 2 |
| `mct_enc_select` | large | half its window | 24,362 | +407.1 | +994.4 | +39.8 | +31.2 | 0 | 267 |
| `mct_enc_setup` | large | whole | 4,492 | +1,600.5 | +1,836.5 | +17.8 | +11.4 | 0 | 1 |
| `mct_enc_staging` | large | whole | 3,647 | +1,656.9 | +1,839.5 | +12.2 | +21.3 | 0 | 251 |
| `mct_iter_seq` | large | whole | 460 | +120.2 | +394.4 | +12.8 | +20.0 | 0 | 19 |
| `mct_qpp_agu` | large | one segment (4 lanes, 2 in the small build) | 15,303 | +349.2 | +1,091.4 | +24.2 | +23.7 | 0 | 83 |
| `mct_regs_apb` | large | whole | 1,829 | +294.1 | +393.8 | +14.0 | +28.0 | 0 | 100 |
| `mct_regs_cpl` | large | whole | 4,399 | +1,528.0 | +1,637.1 | +14.5 | +15.3 | 0 | 1 |
| `mct_regs_flush` | large | whole | 975 | +455.3 | +545.6 | +14.2 | +36.3 | 0 | 18 |
| `mct_regs_irq` | large | whole | 2,670 | +1,778.2 | +1,913.9 | +6.3 | +12.1 | 0 | 0 |
| `mct_regs_perf` | large | whole | 2,402 | +1,293.5 | +1,532.1 | +12.5 | +24.6 | 0 | 1 |
| `mct_regs_ring` | large | whole | 24,777 | +13.7 | +451.9 | +37.5 | +37.2 | 0 | 9 |
| `mct_regs_tables` | large | whole | 5,034 | +631.9 | +942.4 | +23.3 | +8.5 | 0 | 43 |
| `mct_regs_wrr` | large | whole | 363 | +1,248.7 | +1,501.9 | +13.0 | +64.2 | 0 | 2 |
| `mct_rr_db_fill` | large | whole | 4,225 | +1,105.9 | +1,417.2 | +11.9 | +41.3 | 0 | 0 |
| `mct_rr_hout_write` | large | whole | 3,812 | +334.7 | +489.8 | +11.9 | +6.8 | 0 | 1 |
| `mct_enc_output` | large | whole | 7,229 | +1,137.9 | +1,561.1 | +4.0 | +17.3 | 0 | 957 |
| `mct_enc_trellis` | large | whole | 7,714 | +97.9 | +1,574.8 | +12.3 | +30.4 | 0 | 1 |
| `mct_iter_post` | large | whole | 14,967 | +1,313.7 | +1,552.6 | +39.1 | +51.0 | 0 | 251 |
| `mct_iter_hd_plane` | large | one of its eight planes (buffer 0) | 10,828 | +1,396.2 | +1,590.2 | +30.0 | +49.0 | 0 | 0 |
| `mct_dma_write` | large | whole | 10,392 | +1,252.8 | +1,654.4 | +19.9 | +23.5 | 0 | 6 |
| `mct_desc_ctx_fetch` | large | whole | 5,634 | +339.6 | +492.6 | +18.5 | +17.2 | 0 | 3 |
| `mct_desc_ctx_retire` | large | whole | 11,639 | +178.4 | +471.5 | +38.3 | +17.0 | 0 | 136 |
| `mct_desc_ctx_jobs` | large | 2 of its 8 job slots | 19,100 | +158.5 | +404.8 | +40.2 | +29.8 | 0 | 1,903 |
| `mct_rr_job_seq` | large | whole | 14,604 | +222.5 | +421.5 | +36.4 | +27.7 | 0 | 737 |
| `mct_rr_llr_align` | large | whole | 8,624 | +705.4 | +1,254.1 | +34.4 | +36.0 | 0 | 2 |
| `mct_regs_stats` | large | whole | 37,699 | +320.9 | +763.0 | +32.9 | +49.3 | 0 | 196 |
| `mct_desc_ctx_enc` | small | whole | 6,174 | +309.9 | +469.0 | +18.6 | +36.9 | 0 | 2 |
| `mct_desc_ctx_setup` | small | whole | 6,171 | +1,564.3 | +1,805.4 | +21.9 | +15.4 | 0 | 61 |
| `mct_regs_apb` | small | whole | 1,667 | +251.2 | +396.1 | +17.9 | +40.6 | 0 | 87 |
| `mct_regs_cpl` | small | whole | 3,292 | +1,419.4 | +1,594.0 | +18.8 | +17.2 | 0 | 4 |
| `mct_regs_flush` | small | whole | 511 | +453.9 | +547.0 | +12.8 | +30.3 | 0 | 31 |
| `mct_regs_irq` | small | whole | 1,361 | +1,774.1 | +1,916.7 | +0.1 | +16.3 | 0 | 0 |
| `mct_regs_perf` | small | whole | 2,449 | +1,284.8 | +1,540.7 | +10.6 | +8.8 | 0 | 0 |
| `mct_regs_tables` | small | whole | 4,834 | +591.8 | +940.6 | +21.9 | +5.4 | 0 | 18 |
| `mct_regs_wrr` | small | whole | 219 | +1,410.2 | +1,575.5 | +12.6 | +65.1 | 0 | 3 |
| `mct_rr_db_fill` | small | whole | 3,719 | +1,358.6 | +1,569.2 | +3.6 | +33.3 | 0 | 0 |
| `mct_rr_hout_write` | small | whole | 3,254 | +340.8 | +498.0 | +12.1 | +5.8 | 0 | 1 |

The other blocks that have a layout were not laid out again, so they have
figures for setup at WC and hold at BC only (see the known issues).

## Known issues

Each line is a feature not yet built, a failing test that stays in the
suites, a missed target, a check not run or a weakness found so far. No CI
test fails. Every row of the design review record is closed with its
covering test or run.

- Only the 41 blocks in Block layouts at both corners have setup and hold
  figures at both corners. The other laid-out blocks keep the figures of
  their last layout, setup at WC and hold at BC, and were not laid out again
  in the time: in the large build the DMA read engine, the encoder's input
  stage, iteration control's block control, rate recovery's walk array and
  deinterleave stream and the boundary store at 2 engines, and in the small
  build the QPP unit, the DMA master, the context
  unit's fetch, retire and job table, the encoder's input, selection and
  output stages, iteration control's units, rate recovery's job sequencer and
  LLR aligner, the code block buffer, the boundary store's lane networks,
  and the ring and statistics units.

- Coverage (`make coverage`) runs the CI list of the top-level testbench,
  and the decoder bench's duo-binary and packed cases are unit tests outside
  it.
- Mutant M97 (the extrinsic banks also read when only the a-priori flag
  asks, reads whose data no engine takes) survives with neither a killing
  test nor a proof. A proof needs the read side of the whole decoder core.
  M95, M102 and M104 are proved equivalent but not waived, because both
  waivers are used, and M95's and M104's miters rest on stated readings of
  how the design uses those units that no proof covers.
- The iteration control proofs are safety properties over a harness that
  cuts the sequencers, the decision reader and the CRC unit to free outputs
  and assumes the context unit's offer rule. Progress rests on the bound
  assertions of the iteration control checker, which are checked in
  simulation only, with a memory latency bound (400 cycles) taken from the
  testbench's memory model. The fence masks of running blocks and the fence
  acknowledges are not in any proof.
- The large DMA master is laid out as its two engines. The write engine
  meets every target. The read engine's one complete layout misses hold at
  BC by 18.0 ps on 43 AXI address outputs, under the whole DMA master's
  clock insertion figures. Two earlier detailed routes were killed when the
  machine ran out of memory. Its second configuration, with the engine's own
  routed latencies (240 and 150 ps) and a 20 ps hold margin, is committed
  and was not run, because the other layouts held the memory its route needs
  (12.7 GB). OpenSTA on the first attempt's routed database with that SDC
  gives +12.7 ps of hold, which is not a layout figure.
- The context unit is laid out as its six units in both builds, and each
  meets every target. The job table is laid out at 2 of its 8 slots, and its
  netlist, like the RTL at that size, fails the context bench's
  `abort_waiting`, which needs more slots. Its record select (`cpl_read_slot`
  to `cpl_read`) passes through the unit with 625 ps between its two port
  budgets. Synthesis puts the select about 180 ps slower at 8 slots than at
  2, and routing added about 185 ps at 2 slots, so a full-size layout under
  these budgets would land near zero slack or miss. Inside the whole context
  unit the path is register to register with +1,475.5 ps (`make synth`). The
  job table read-back between the retire unit and the job and encode tables
  has logic on both sides of the unit boundary, and the unit budgets do not
  close that path as a whole.
- The register file's own logic is the unit `mct_regs_apb` and meets every
  target in both builds. Its SDC splits the APB access cycle (decode out by
  0.4 of the period, the units' read data in at 0.6, the accepted write and
  the eligible set out by 0.8), but the ring, tables, statistics and flush
  units' SDCs assume the access at 0.2, the accepted write at 0.4 and their
  error outputs as late as 0.6, so no layout shows that the access chain
  closes as a whole. The performance counters' netlist ran the register
  bench by hand, because `make gls` has no path for the register units
  other than `mct_regs_apb`.
- The small build's code block buffer, now in 48 register file macros,
  misses hold at BC by 12.7 ps after two attempts, on a path from a read
  slot flop through the read multiplexer to `cb_dec_rd_data`, whose flop the
  routed tree clocks at about 178 ps against a 270 ps budget (the pattern of
  the DMA master). Its hold repair needed 7,725 buffers, a quarter of its
  cells. The large build's buffer (96 macros) has a configuration with port
  budgets from its own CTS trial (493 to 822 ps of clock latency at WC) and
  no layout. Its route is expected at 15 to 20 GB, since the extrinsic
  memory's 64 macros already passed 11.5 GB, and the machine could not give
  that to one layout beside the others. Macro blocks break the rule of about
  0.3 GB of route memory per 1,000 cells, and whether the macros or the die
  area cost the memory was not measured.
- Of the decoder core and rate recovery with packing, these meet every
  target: the QPP unit at segment size, the sequencer, block control
  (context 0) and post unit of iteration control in both builds, one hard-decision plane
  (buffer 0) in both builds, the boundary store's lane networks in the
  small build, and rate recovery's HARQ-out writer, LLR aligner and
  duo-binary fill in both builds, its walk array 0 in the large build, its
  deinterleave stream 0 at 4 engines (the same module in both) and its job
  sequencer in both builds. The boundary store at 2 engines meets every target on its
  second attempt, after its first missed setup at WC by 147.6 ps, because its
  SDC left 20 % of the period for the path from `seg_ctx` to the initial
  metric outputs. It is laid out at 2 engines for both builds, a size outside
  either build, and only the decoder bench cases that this size supports in
  RTL check its netlist.
- These have configurations and no layout, because the shared memory of the
  machine did not admit them in time: the QPP unit again (so
  `make gls BLOCK=mct_qpp_agu` has not run on a routed netlist at 4 or 2
  lanes; on the flow's synthesized netlists it passes 14 of 14 in each
  build), the extrinsic memory (the large layout was stopped at 11.5 GB in
  its first route pass, after CTS added 12,371 hold buffers), the large
  build's lane networks at 40 bits a value, and rate recovery's descriptor rows, its fetch unit (to be laid out at 128-bit
  beats), its buffer's 192 macros and the small build's walk array. Only
  one instance is laid out where instances differ in a parameter: context 0
  of four in block control, buffer 0 of the hard-decision planes, array 0 of
  the walk's three and stream 0 of the deinterleaver's three. The own logic
  of the iteration control top, the rate recovery top, the walk, the walk
  banks and the deinterleaver has no layout.
- The hard-decision store, the walk banks and the deinterleaver were cut in
  RTL into eight planes, three arrays and three streams, so that each unit
  can be laid out. The cuts were checked by the unit benches (store 60,
  rate recovery 126 of 126, decoder bench), the iteration control proofs
  and the top-level decode, packing, HARQ and rate recovery tests in both
  builds, and by no equivalence proof. The register file's cut into
  `mct_regs_apb` was checked besides its tests by a Yosys equivalence run
  of the whole design in both builds, made by hand with a script that is not
  in the repository. The deinterleaver's total cell count
  rose with the cut, because each stream decodes its own bank select.
- The encoder's input stage is laid out at a quarter of its bit store and
  its selection stage at half its window, through copies of the packages
  that the layout configuration writes, because no module parameter sizes
  them. The store's read multiplexers and the selection's popcount,
  compaction, window OR and port placement shifters are shorter at those
  sizes, and neither stage has a routed figure at full size. The
  interleaver matrices (`mct_enc_matrix`) have a configuration at 32 rows
  and half the window and no layout. The trellis stage keeps +97.9 ps of
  setup slack on the duo-binary ARP start. The reduced selection layout's
  row table comes from the model's `low_reach` program, and no test compares
  it with that program's output. The input and selection stages have no
  reset check, and `make gls-top` was not run with any encoder stage.
- Rate recovery stores the mode's LLR stream only after the previous job's
  deinterleave, so behind the 100-cycle memory with stalls a job of
  N = 2,400 at rate 1/3 takes 938 cycles in the large build and 2,226 in the
  small one (`make test`, `rr`). The array waits for it when such blocks
  stop after one or two iterations.
- Layout (`make pnr`) of the large build has finished for the SISO engine, the
  QPP address unit and the encoder's setup, trellis, staging, selection and
  output stages, and each meets setup at WC, hold at BC and has no DRC
  violation. The DMA master misses hold at BC by 15.4 ps after two attempts,
  and a third stopped in CTS (see below). The register file and queue manager
  (61,667 cells after the flow's synthesis, just over the limit of about
  60,000) reached detailed routing as one block, but the route grew past 20 GB
  and still had 22,845 violations after its first pass, so it was stopped
  after 59 minutes. It is now laid out as its eight units (`mct_regs_tables`,
  `mct_regs_perf`, `mct_regs_ring`, `mct_regs_flush`, `mct_regs_wrr`,
  `mct_regs_stats`, `mct_regs_cpl` and `mct_regs_irq`), each with the block's
  flow settings and port budgets. A unit port that meets a sibling gets the
  budget of the logic behind it (a sibling's flop, a few gates, or the APB
  decode). The top module's own logic (the APB decode, read multiplexer,
  response, interrupt and eligibility flops) is now the unit
  `mct_regs_apb`, laid out in both builds. The tables and the performance
  counters meet every target, although the tables' detailed route took 1 hour
  39 minutes for 5,034 cells on a heavily loaded machine. The arbiter and the
  flush unit missed hold on their first attempts, by 1.0 ps on `accept_valid`
  and by 6.1 ps on `pause[1]`, both outputs driven straight from a flop. Their
  second attempts repair hold with a 20 ps margin (`HOLD_SLACK_MARGIN` in
  their `config.mk`), as the SISO engine does, and then meet every target,
  the arbiter with +13.0 ps and the flush unit with +14.2 ps. The interrupt
  unit meets every target on its first attempt. The ring unit's first
  attempt missed setup at WC by 1.8 ps, on the access error path from
  `pstrb[0]` through the page decode to the `error` output, which has the
  input budget of a few gates and the output budget of a share of the
  period. Its second attempt repairs setup with a 20 ps margin
  (`SETUP_SLACK_MARGIN` in its `config.mk`) and meets every target, with
  +13.7 ps at WC.
  The completion writer and the statistics unit meet every target on the
  RTL that carries the job's code beside the record, so all eight units of
  the register file are laid out and meet every target. The
  context unit (71,973 cells), the encoder's input stage (90,447) and its
  matrices stage (83,018 Yosys generic cells) are over the limit, and rate
  recovery, the code block buffer, boundary store, extrinsic memory and
  iteration control far over it. `syn/pnr/not_laid_out.txt` lists them all
  with their counts. Of the small build, the QPP address unit, the
  encoder's output stage and the register file's eight units (4 queues)
  have been laid out and meet every target. Its DMA
  master routed with no DRC violation but missed hold at BC by 24.0 ps on its
  first attempt, on `dma_clients_wr_rsp_valid[0]`, an output driven from a
  flop that the routed tree clocks at 181.6 ps, earlier than the 260 ps budget
  taken from the large build's tree after CTS. Its second attempt, on the RAM
  wrapper rule that puts its read buffers in 12 macros, budgets against 180 ps
  at BC. Its outputs then met hold, but it missed hold at BC by 3.6 ps inside
  the block, from the read pointer of client 2's read buffer into the read
  address of its `fakeregfile_128x64`, whose clock pin the routed tree
  reaches 76 ps after the flop's and whose model asks for 50 ps of hold. A
  third attempt, with a 20 ps hold margin (`HOLD_SLACK_MARGIN` in its
  `config.mk`, small build only), meets every target with +30.8 ps of hold
  at BC. The small build's other blocks have a configuration but have not
  been laid out.
- The block port budgets close a path that crosses two blocks only where one
  side of the boundary is a flop. Where both sides have logic (for example
  the encoder's output requests into the DMA), the two SDCs together allow
  more than one period, so such paths rest on the whole-design timing, which
  both builds meet, but only before placement.
- The block SDCs budget every port against one neighbour clock insertion delay
  per corner (160 ps at WC, 105 ps at BC, the QPP unit's smallest latencies
  after CTS). The flow reads one SDC for both corners, so the hold check at WC
  sees the BC figure on every input, and a block whose own tree is deeper than
  the figures pads its inputs for the difference. The SISO engine still takes
  3,543 hold buffers (6.0 % of its cells). The DMA master's tree is 360 to 539
  ps at WC, and its first layout ran out of hold buffers in CTS with the
  shared figures (8,358 inserted, −191.8 ps left). Its second attempt budgets
  against its own tree (355 ps at WC and 260 ps at BC, from CTS with placement
  parasitics). It routed with no DRC violation and +1,079.9 ps of setup slack,
  but the routed tree reaches some flops at BC as early as 188 ps, so an
  output driven straight from a flop (`dma_clients_rd_req_ready[1]`) misses
  its hold budget by 15.4 ps. After CTS, with placement parasitics, no flop
  sat earlier than 260 ps, so the repair had nothing to fix on that path. A
  hold margin would have to cover the whole 70 ps by which the tree moved, and
  it pads every input as well. A BC figure at the routed tree (180 ps) closes
  such outputs whatever the repair estimates, and the third attempt used it,
  but the figure also moves every input's minimum delay 80 ps earlier. The
  hold repair in CTS then found 1,796 endpoints, mostly the AXI read data, the
  splitters' address registers and the reset removal checks, and stopped at
  the buffer limit (8,359 buffers, −94.6 ps left), so the large build keeps
  260 ps. The small build has far more room under the limit (2,102 buffers at
  260 ps), so it takes 180 ps. Budgets per corner need one SDC per corner,
  which this flow does not take.
- The encoder runs duo-binary jobs in its unit bench and in the top-level
  tests `db_encode` and `db_encode_every_n`. The layouts of the encoder's trellis,
  matrices and selection stages predate the mode. Synthesis of the trellis
  and selection stages alone gives +428.9 ps (on the address unit's ARP
  start) and +744.0 ps, and the new row port of the matrices has not been
  timed.
- Two trellis passes of N/4 cycles make a duo-binary encode job of N = 2,400
  take 1,207 cycles in a stream. At the half-iteration target of 190 cycles
  for that block in the large build (P = 15), the encoder keeps up with the
  array only when blocks take four iterations or more.
- The SISO engine's layout with the duo-binary datapath meets every target,
  but its CTS step needs 3,543 hold buffers, against 2,264 before. Which
  pins they serve was not counted. Its gate-level reset check in `dv/gls`
  still had the old ports (no `cfg_code`, 8-bit extrinsic halves) and now
  has the new ones.
- The QPP address unit was laid out with its ARP mode under an SDC that gave
  `cfg_code` and `cfg_arp` no input delay, so synthesis, placement and
  timing repair never saw paths from them. Timed after routing with the flop
  budget of the iteration control flops that drive them, the routed unit
  keeps +404.3 ps of setup at WC, and its hold slack at BC falls from
  +45.6 ps to +35.3 ps (`cfg_arp[6]` into `arp_increment_q[6]`). The SDCs of
  the QPP unit and the SISO engine now give these ports that budget, as do
  those of the completion writer and the statistics unit for their new
  completion code ports, so a new `make pnr` of the QPP unit times them from
  the start. That run has not been made. The timing step of `make pnr` now
  lists any input without an input delay and any unconstrained endpoint and
  fails the block for it; on the QPP unit's routed layout it lists the 129
  `cfg_code` and `cfg_arp` inputs. Rechecked the same way, the earlier
  layouts of the SISO engine and the ring, interrupt, flush and completion
  units have none, and every layout since has passed the check. The other
  earlier layouts were not rechecked.
- `make gls-top` builds its Verilator runs on cell models that Yosys writes
  from the platform's Liberty files, because Verilator 5.052 turns the flop
  UDPs of the platform's Verilog models into blocking assignments, and a
  process that reads such a flop later in the same edge sees its new value.
  That is why the DMA master's netlist failed both tests before (the
  descriptor fetch took the next beat of the read buffer). Icarus runs the
  platform's own models.
- Verilator cannot build the whole synthesized netlist within this
  machine's memory (871,267 distinct cells at about 20 kB each), so
  `make gls-top` replaces one unit of `mct_top` by its netlist at a time and
  relies on the testbench's port-level checks. Only the reset check runs on
  the whole netlist, in Icarus, and it needs about 11 GB. Verilator's front
  end did not finish the encoder's 332,210 cell instances in 50 minutes, so
  the target has Yosys flatten the encoder's netlist with the same cell
  models first (about 7 minutes and 9.2 GB), after which Verilator builds it
  in 8 to 13 minutes.
- The routed netlists of the SISO engine and the QPP unit have run their
  unit benches. The 4-lane QPP bench, the tail beta and the RAM wrapper
  benches have no netlist run, and no gate-level simulation has delays.
- The whole-design synthesis (`make synth`) maps each distinct module once
  (114 modules in the large build) in parallel processes and times each unit
  alone, with its neighbours as timing models, which is approximate at the
  unit boundaries. Placement, routing and a clock tree have not been run on
  the whole design. Its worst path between units in the large build runs
  from the segment owners of iteration control (`seg_ctx`) into the boundary
  store (+744.0 ps), and in the small build from the same flops into the
  engines' systematic inputs (+1,024.0 ps). The worst path inside a unit is
  the encoder's ARP start in both builds (+1,059.7 ps and +1,082.8 ps). The
  fakeregfile macros are timed from their Liberty models, which give read
  data about 218 ps after the clock at the slow corner.
- Iteration control (115,776 cells) and the boundary store (165,837 cells,
  mostly its four lane networks) grew with packing and are still far over
  what one layout takes.
- The RAM wrappers keep an array in flops unless macros take at most half
  its area. The two-port wrapper may fold up to eight consecutive words into
  one register file word under its write mask, and the code block buffer
  does so, so its 6-bit banks are one 64 × 64 register file each in the
  large build (96 macros, 20,683 cells against 1.4 million in flops) and two
  128 × 64 in the small one (48 macros against 312). Other arrays do not
  fold yet. Packing the four parity values of a row into one word would
  save 32 more macros in the large build and is not built (see Code block
  buffer in the microarchitecture document). Rate recovery's
  buffer tiles by a small margin (561.8 µm² against a limit of 586.7). The
  small build's first DMA master layout above was run while every array of
  4,096 bits or fewer stayed in flops. Since then rate recovery's buffer, the
  extrinsic and boundary store banks, the SISO input buffers and the small
  DMA master's 16-word read buffers are macros (see RAM wrappers in the
  microarchitecture document), and the SISO engine's new layout has its
  input buffer in one. The wrapper takes the macros to return
  the old word when one address is read and written in the same cycle, which
  no check proves.
- `.ci/run` has not been timed on two cores since packing. Before packing,
  held to two cores with `taskset`, it passed in 33.7 minutes with 1,075
  tests and 58 mutant rows. It now runs 1,237 tests and 77 mutant rows, and
  took 12 minutes on eight cores beside five layouts (29.0 minutes beside
  coverage runs and layouts once before). Its two-core time, against the requirements' aim of half
  an hour and the 90-minute budget, has not been measured.
- `make formal`, `make coverage`, `make mutants-long`, `make accuracy`,
  `make synth`, `make pnr`, `make gls` and `make gls-top` are not part of CI
  because of their run time. On a heavily loaded machine a proof of `make formal` can hit its
  15-minute limit and fail (`regs_wrr_3` did once), so run it on a quiet one.
  A run of the whole `make formal` (`JOBS=3`, 13.8 minutes beside other
  builds) passed 55 of 56, the ARP proofs (`arp_agu` at N = 24 with P = 1
  and N = 64 with P = 4, unbounded with abc pdr) among them. The read engine
  proof `dma_read_credits` did not elaborate, because its harness did not
  read the models of the RAM macros that the wrapper picks under Yosys. With
  them the next run passed all 56 in 7.6 minutes. With packing, six proofs
  of iteration control were added: group exclusivity, region release in
  commit order and a single report for every committed block, each at the
  small build's size (4 engines, two blocks at once) and the large one's
  (16 engines, four), unbounded (abc pdr, or k-induction at depth 8 with
  helper assertions). They cut the sequencers, the decision reader and the
  CRC unit to free outputs and assume the context unit's rules (a head slot
  is offered only once its job table slot has reported). They are safety
  properties, so whether a block leaves its context at all rests on the
  bound assertions of the iteration control checker in simulation. The whole
  `make formal` on this tree passed all 70 in 10.2 minutes with `JOBS=3`.
- CI runs the first mutant draws (M01 to M37), the duo-binary rows of the
  unit benches (M72 to M92) and the packing rows (M93 to M111), without the
  miters and eqy proofs of the listed survivors. The packing rows were drawn
  with seed 11 over the seventeen units that packing changed (9 in control
  logic), each naming a unit bench. Of them 14 are killed, M100 is rejected
  (does not build), M95 and M104 are proved equivalent by miters and M102 by
  eqy, and M97 (extrinsic banks read when only the a-priori flag asks for it,
  reads whose data no engine takes) survives with neither a test nor a proof.
  All four are listed in `dv/known_failures.txt`. The split of iteration
  control moved the lines of M20 and M59 to M61 unchanged into the block
  controller, and their rows follow the lines. M61 (the decoded-block pulse
  stopped) survived until the decoder bench case `pack_block_count` was
  added. M23, M24, M70, M72 and M73 lost their lines to packing. `make
  mutants` ran the CI part (77 rows) in 13.1 minutes with `MUTANT_JOBS=3`
  and a warm ccache beside other builds. Before packing,
  `make mutants-long` ran all 92 rows then in the table: 77
  killed, 2 waived, 6 listed survivors, 5 rejected by slang and 2 with their
  line gone (M15 and M19). Rows M68 to M92 were drawn over the units that
  the duo-binary mode changed. M77 and M90 are proved
  equivalent by eqy. M78 (the ARP registers of the address unit loading in
  LTE mode) is proved by a miter of the unit that compares the ARP outputs
  only once a walk has started with an init or a load, which is how the
  decoder and the encoder use the unit, though no proof covers that rule.
  `make mutants` ran the CI part on this tree in 18.3 minutes with
  `MUTANT_JOBS=3`, beside other builds and without ccache.
  M05 and M49 are waived with eqy proofs, which uses the two waivers the
  requirements allow. Three more survivors stay listed in
  `dv/known_failures.txt`, each proved equivalent by its sequential miter but
  not waived: M20 (the reset value of the stop flag in iteration control),
  M36 (low column port 1 of bit selection built two rows past its bound) and
  M51 (parity rows that no low column port reaches read as one). The proof
  `enc_low_bound` of `make formal` is why M36 and M51 are equivalent: no walk
  takes a row of a low port past its bound. On this tree, where bit
  selection gained the duo-binary row reads, the M20, M51 and M78 miters
  and the M77 and M90 eqy proofs passed again in `make mutants-long`, and
  the M36 miter's induction step hit the runner's 30-minute limit beside
  other builds in two runs, so M36's proof on this tree is open. Rows M04 and M31 are the
  same fault on the same line (both rejected by slang).
- The mutant runner counts any nonzero exit of a row's test without a
  recognised build-error line as a kill (the simulation stopped). A broken
  environment, such as a ccache setting on a machine without ccache, can
  therefore look like a kill. One such run was seen and discarded.
- The proof that bit selection's low column ports never take a row past
  their bound (`enc_low_bound`, with `enc_setup_walk` for the walk start)
  assumes the K and Ncb rules of descriptor validation, which the validation
  tests cover but no proof does. The copy of the setup result through the
  encoder's job table to bit selection is not proved either.
- The queues checker's assertion that a normal acceptance needs SQ_HEAD and
  SQ_TAIL to differ has held in every test. Only M67, a chosen row
  that lets a doorbell move SQ_TAIL back onto a held head, shows that it can
  fire (in `reg_doorbell`), and M67 runs in `make mutants-long`, not in CI.
- The testbench gives each job's buffers a lifetime, but while two jobs of the
  same client are open, a read of one job's buffer made for the other is not
  caught, because the AXI ID names only the client.
- Weighted round-robin follows the interface specification literally: the
  turn passes as soon as the queue holding it has no validated head. A queue
  refetches its head after every acceptance, so the weights show only while
  heads wait for room in the job table, which is when they matter. The
  top-level `queues` test checks the exact grant order in that situation.
- The queue manager's acceptance sequence takes six cycles, so it accepts at
  most one descriptor every six cycles.
- Only 4, 8 or 16 engines are supported, and the decoder stops elaboration
  with an error for any other count. With two engines the extrinsic banks and
  the code block pool would outgrow the address widths of the package.
- The testbench allows a job accepted before an abort to complete normally
  only within a bound for its retiring context (K/8 cycles for the final CRC
  plus the output and record writes behind the memory latency). The
  specification gives the final CRC's read rate but no bound on the wait for
  the shared CRC and output unit, so that bound is the testbench's own.
- An abort in the middle of an encode job's output can only be checked for
  ending normally or ABORTED, because the testbench does not track which
  output bursts were issued.
- The odd-step row and sub-block registers of the QPP address unit have no
  reset and stay unknown until the first configuration after reset.
- The mixed encode and decode test at three iterations (`encode_mixed_fast`)
  runs in the long list, because its 2 % throughput limit lies within the
  spread over memory seeds.
- Behind the 100-cycle memory with 25 % stalls on every channel, back-to-back
  K=6,144 encode jobs take 902 cycles each in the large build and 991 in the
  small one, against 768 cycles at 8 information bits a cycle. Without
  stalls they take 773.
- The encoder holds about 35,400 flops (a Yosys generic synthesis of the
  unit, run outside the make targets), above the 32,000 or so that were
  planned for the job table, encoder bit store and interleaver together.
- The per-queue statistics share one set of adders, but still cost about
  15,700 cells (a Yosys generic synthesis of the unit, run outside the make
  targets, down from 20,000), most of them the 5,376 flops of the live
  counters and snapshots and their read multiplexers.

# Microcline-TDEC

Microcline-TDEC is a turbo encoder and decoder subsystem for LTE shared
channels, written in SystemVerilog. Software posts 64-byte descriptors in
per-queue rings, rings a doorbell over APB4, and finds a completion record in
the queue's completion ring. Decode jobs pass through rate recovery into a
banked code block buffer and run on up to 16 radix-4 SISO engines with QPP
interleaving. Encode jobs run on their own encoder and rate matcher beside
them.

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
- `doc/design_review.rst`: review findings, their fixes and covering tests.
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
suites listed in `dv/suites/` side by side and ends with one
`N passed, N failed` line. `make elab` elaborates both builds with Yosys and
fails on a latch, a combinational loop, an undriven or a multiply driven net.
`make mutants` applies the first draws of the deliberate test bugs in
`dv/mutants/mutants.tsv` (rows M01 to M37) to copies of the tree and fails if
one survives. Verilator 5.052, slang, Yosys with `read_slang`, Verible and g++
are needed, and `.ci/run` installs what Debian provides.

These run outside CI, each on its own:

| command | what it does | time on this machine |
|---|---|---|
| `make -C dv/tb long BUILD=large` | longer top-level tests | not timed as a whole |
| `make mutants-long` | every row of the mutant table, with the eqy proofs of the two waivers | about 260 CPU-minutes |
| `make formal JOBS=4` | SymbiYosys proofs of `formal/` and the same properties in Verilator | 7.6 minutes (24 proofs and 24 simulations, all passed) |
| `make coverage BUILD=large` (or `small`) | line, branch and named cover point coverage over the CI list | 6 to 10 minutes a build |
| `make accuracy` | frame error rates of the C++ models and the FER 1e-2 crossings | 62 minutes on six shared cores |
| `make synth BUILD=large` (or `small`) | whole-design synthesis and timing before placement | over 3 hours (large) |
| `make pnr BUILD=large BLOCK=mct_siso` | layout of one block with the stock OpenROAD flow; without `BLOCK` every block of the build | hours a block |
| `make gls BLOCK=mct_siso` (or `mct_qpp_agu`) | the block's unit bench on its routed netlist, and a reset check from X in Icarus | 6 to 11 minutes |
| `make synth-smu`, `make synth-qpp` | synthesis and timing of the state metric engine and the QPP address unit | minutes |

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

## Test status

A run of `.ci/run` on a fresh clone with an empty HOME, on eight cores shared
with a layout, a synthesis and the accuracy run, passed `make lint`,
`make test` with 544 passed, 0 failed and no known failing test, `make elab`
on both builds, and `make mutants` over rows M01 to M37 of the table, in 39
minutes. Of those 37 rows, 30 were killed, 3 are rejected by slang (not
built), 1 is waived with an eqy proof of equivalence (M05), 2 are known
survivors (M20, M36) and 1 has its line gone (M15).

## Measured results

| figure | large | small | target | measured by |
|---|---|---|---|---|
| throughput, back-to-back K=6,144, HARQ combine, 6 iterations, 100-cycle memory with 25 % stalls | 2.325 bits/clock | 0.646 bits/clock | 2.2 / 0.6 | `make test` (top `throughput`) |
| array idle per block boundary with the next block ready, mixed sequence | 1 cycle (largest, PERF_IDLE_MAX), 1.1 (mean) | 1 cycle (largest), 1.1 (mean) | at most 64 | `make test` (top `reconfig`) |
| array idle per block boundary with the next block not yet loaded, same sequence | 184.6 cycles (mean) | 344.7 cycles (mean) | reported separately | `make test` (top `reconfig`) |
| array idle from an abort of the active block to the next block's first read | 7 to 10 cycles | 7 to 10 cycles | at most 64 | `make test` (`decoder_large`, `decoder_small`) |
| decode throughput beside a queue of K=6,144 encode jobs, 6 iterations | 2.335 bits/clock (2.315 alone) | 0.645 (0.640 alone) | unaffected | `make test` (top `encode_mixed`) |
| encoder, K=6,144, E=18,444, 100-cycle memory with 25 % stalls | 902 cycles a job back to back, 1,620 for one job | 991 and 1,846 | 8 information bits a cycle (768 cycles a job) | `make test` (top `encode_cycles`) |
| encoder, same job, 100-cycle memory without stalls | 773 cycles a job back to back | 773 | 768 | `make test` (`encoder`) |
| encoder bit selection, slowest block size (K=40, E=3·(K+4)) | 32.4 values a cycle | 32.6 | 24 | `make test` (`encoder`) |
| half-iteration, K=6,144, 6 iterations | 221.7 cycles (P=16) | 797.7 cycles (P=4) | 222 / 798 | `make test` (`decoder_smoke_large`, `decoder_smoke_small`) |
| rate recovery, back-to-back K=6,144 combine jobs, 100-cycle memory with 25 % stalls | 1,728 cycles a job | 3,734 cycles a job | inside the block's decode time | `make test` (`rr`) |
| fixed-point Log-MAP gap to double-precision Log-MAP at FER 1e-2 | 0.121 dB (95 % interval 0.107 to 0.125) | same model | 0.25 dB | `make accuracy` |
| Max-Log-MAP, scale 0.75, gap at FER 1e-2 | 0.248 dB (95 % interval 0.227 to 0.250) | same model | 0.4 dB | `make accuracy` |
| state metric loop slack, ASAP7 slow corner, 3,125 ps, after synthesis | +441 ps | same unit | 0 | `make synth-smu` |
| QPP address unit worst slack, same conditions | +967 ps (every path) | not run | 0 | `make synth-qpp` |
| whole design, worst register-to-register slack, same conditions, before placement | +528 ps, TNS 0 | +1,325 ps, TNS 0 | 0 | `make synth BUILD=large`, `BUILD=small` |
| whole design, cells and area before placement | 4,648,329 cells, 621,148 µm², 86 macros | 1,565,884 cells, 313,464 µm², 390 macros | none | `make synth BUILD=large`, `BUILD=small` |
| SISO engine layout, after the clock tree (routing not finished) | 52,187 cells, 6,889 µm², 47.8 % utilization, setup +690.9 ps (WC), hold +1.2 ps (BC) | not run | 0 | `make pnr BUILD=large BLOCK=mct_siso` |
| SISO engine netlist after global routing through the SISO unit bench | 72 passed, 0 failed, reset check from X passes | not run | bit-exact | `make gls BLOCK=mct_siso NETLIST=...` |
| line and branch coverage over the CI list | 97.2 % lines, 98.2 % branches, 146 cover point checks passed | 97.2 %, 98.2 %, 146 passed | 90 % | `make coverage BUILD=large`, `BUILD=small` |

The idle time with the next block not yet loaded comes from short blocks in
the mixed sequence, which decode faster than rate recovery can load the next
one behind a 100-cycle memory. The specification reports it separately from
the reconfiguration figure. The accuracy figures come from one run of
`make accuracy` with at least 100 frame errors at every point that brackets
a crossing, and the verification plan gives every point. The synthesis
figures are before placement, and the whole-design ones were taken on the
design before the encoder, abort, flush and per-queue statistics were added
(see the known issues).

## Known issues

Each line is a feature not yet built, a failing test that stays in the
suites, a missed target, a check not run or a weakness found so far.

- Layout (`make pnr`) has not finished for any block. The SISO engine of the
  large build was in detailed routing when these figures were taken, after
  synthesis to 47,803 cells and, after the clock tree, 52,187 cells at 47.8 %
  utilization with +690.9 ps setup slack at the slow corner and +1.2 ps hold
  slack at the fast one. The QPP address unit, DMA master, register file and
  context unit wait behind it, the encoder (161,023 cells in a Yosys generic
  synthesis) still has to be split into stage blocks, and the small build has
  not been laid out. Rate recovery, the code block buffer, boundary store,
  extrinsic memory and iteration control are too large to lay out whole and
  are timed after synthesis only.
- The block SDCs give inputs driven by a neighbour's flop a minimum delay of
  20 ps, which leaves out the neighbour's clock insertion delay (240 to 380 ps
  at the slow corner). The SISO engine's clock tree step therefore inserted
  3,999 hold buffers, about 8 % of its cells.
- The gate-level test (`make gls`) has run on netlists of the SISO engine
  written after placement, clock tree and global routing, and on the
  synthesized QPP address unit, all passing their unit benches bit for bit
  and the reset check from X. It has not run on a routed `6_final.v`. The
  4-lane QPP bench, the tail beta and the RAM wrapper benches have no
  netlist run.
- The whole-design synthesis (`make synth`) figures in the table above are of
  the design before the encoder, abort, flush and per-queue statistics were
  added. A run of the large build on the current design was started and had
  not finished its technology mapping after three hours. No
  register-to-register path had negative slack in the older runs, so no path
  was pipelined. The worst large-build path then ran from the fence mask into
  the odd-step registers of the parity QPP unit (+528 ps), whose outputs the
  decoder does not use.
- RAMs of 4,096 bits or fewer stay in flops in the RAM wrappers. Rate
  recovery's buffer (96 banks of 193 × 8 bits) and, in the large build, the
  code block buffer, boundary store and extrinsic memory banks therefore
  become flop arrays, 62 % of the small build's cells and 70 % of the large
  build's.
- `make formal`, `make coverage`, `make mutants-long` and `make accuracy` are
  not part of CI because of their run time.
- CI runs the first mutant draws only (M01 to M37). The later draws (M38 to
  M66) were each run once with `scripts/run_mutants.py` but never together in
  one `make mutants-long`. Three survivors are known and listed in
  `dv/known_failures.txt`: M20 (the reset value of the stop flag in iteration
  control, hidden by the idle sequencer until the first commit, and not
  equivalent at the module boundary), and M36 and M51 (rows of bit selection
  that a low column port can never reach, equivalent only through an
  invariant of the walk that a partition proof cannot use). M05 and M49 are
  waived with eqy proofs.
- `.ci/run` has not been timed on two cores. It took 39 minutes on eight
  shared cores, so on two it will very likely pass the 90-minute budget,
  mostly in the mutant copies and the Verilator builds of the top level.
- Weighted round-robin follows the interface specification literally: the
  turn passes as soon as the queue holding it has no validated head. A queue
  refetches its head after every acceptance, so the weights show only while
  heads wait for room in the job table, which is when they matter. The
  top-level `queues` test checks the exact grant order in that situation.
- The queue manager accepts at most one descriptor every six cycles.
- Only power-of-two engine counts (2, 4, 8, 16) elaborate.
- The testbench allows a job accepted before an abort to complete normally
  only within a bound for its retiring context (K/8 cycles for the final CRC
  plus the output and record writes behind the memory latency). The
  specification gives no CRC speed, so that bound is the testbench's own.
- An abort in the middle of an encode job's output can only be checked for
  ending normally or ABORTED, because the testbench does not track which
  output bursts were issued.
- The testbench memory keeps every buffer region it handed out, so a job that
  reads another job's buffer of the same client, or a descriptor ring from
  before a ring move, is not caught.
- The testbench cannot check a QSTAT clear while records arrive, because it
  zeroes its own counts only after reading the registers, so no CI test does
  it. The statistics unit bench covers that case.
- The queues checker checks that a flush acceptance needs SQ_HEAD and SQ_TAIL
  to differ, but not a normal acceptance.
- The odd-step row and sub-block registers of the QPP address unit have no
  reset and stay unknown until the first configuration after reset.
- The mixed encode and decode test at three iterations (`encode_mixed_fast`)
  runs in the long list, because its 2 % throughput limit lies within the
  spread over memory seeds.
- Behind the 100-cycle memory with 25 % stalls on every channel, back-to-back
  K=6,144 encode jobs take 902 cycles each in the large build and 991 in the
  small one, against 768 cycles at 8 information bits a cycle. Without
  stalls they take 773.
- The encoder holds about 35,400 flops (Yosys generic synthesis of the
  unit), above the architecture's estimate of about 32,000 for the job table,
  encoder bit store and interleaver together.
- The per-queue statistics share one set of adders, but still cost about
  15,700 cells (Yosys generic synthesis of the unit, down from 20,000), most
  of them the 5,376 flops of the live counters and snapshots and their read
  multiplexers.
- CI takes about 39 minutes on eight cores, far over the aim of ten minutes.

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
`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv`
to copies of the tree and fails if one survives. Verilator 5.052, slang,
Yosys with `read_slang`, Verible and g++ are needed, and `.ci/run` installs
what Debian provides.

`make formal` runs the SymbiYosys proofs of `formal/` and the same
properties in Verilator, and `make coverage` measures line and branch
coverage of the large build over the top-level CI list and fails below 90 %.
These run outside CI: `make -C dv/tb long BUILD=large` (longer top-level
tests), `make accuracy` (about 23 minutes), `make formal` (about 13
minutes), `make coverage` (about 45 minutes, most of it the Verilator
build), `make synth BUILD=large` and `BUILD=small` (whole-design synthesis
and timing), `make synth-smu` and `make synth-qpp`.

## Features in this release

- APB4 register file with the full register map of the interface
  specification, 8 (4) descriptor and completion rings with wrap-bit indices
  and doorbell checks, weighted round-robin, pause and resume, interrupt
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

A run of `.ci/run` on a fresh clone with an empty HOME (eight cores) passed
`make lint`, `make test` with 510 passed, 0 failed and no known failing test,
`make elab` on both builds, and `make mutants` over the 37 rows of the table,
in 19 minutes. Of the 37 rows, 30 were killed, 3 are rejected by slang (not
built), 2 are waived as equivalent, 1 is a known survivor (M36) and 1 has its
line gone (M15, whose line the context unit's rewrite removed).

## Measured results

| figure | large | small | target | measured by |
|---|---|---|---|---|
| throughput, back-to-back K=6,144, HARQ combine, 6 iterations, 100-cycle memory with 25 % stalls | 2.325 bits/clock | 0.647 bits/clock | 2.2 / 0.6 | `make test` (top `throughput`) |
| array idle per block boundary with the next block ready, mixed sequence | 1 cycle (largest, PERF_IDLE_MAX), 1.1 (mean) | 1 cycle (largest), 1.1 (mean) | at most 64 | `make test` (top `reconfig`) |
| array idle per block boundary with the next block not yet loaded, same sequence | 184.6 cycles (mean) | 344.7 cycles (mean) | reported separately | `make test` (top `reconfig`) |
| array idle from an abort of the active block to the next block's first read | 7 to 10 cycles | 7 to 10 cycles | at most 64 | `make test` (`decoder_large`, `decoder_small`) |
| decode throughput beside a queue of K=6,144 encode jobs, 6 iterations | 2.335 bits/clock (2.315 alone) | 0.645 (0.640 alone) | unaffected | `make test` (top `encode_mixed`) |
| encoder, K=6,144, E=18,444, 100-cycle memory with 25 % stalls | 902 cycles a job back to back, 1,620 for one job | 991 and 1,846 | 8 information bits a cycle (768 cycles a job) | `make test` (top `encode_cycles`) |
| encoder, same job, 100-cycle memory without stalls | 773 cycles a job back to back | 773 | 768 | `make test` (`encoder`) |
| encoder bit selection, slowest block size (K=40, E=3·(K+4)) | 32.4 values a cycle | 32.6 | 24 | `make test` (`encoder`) |
| half-iteration, K=6,144, 6 iterations | 221.7 cycles (P=16) | 797.7 cycles (P=4) | 222 / 798 | `make test` (`decoder_smoke_large`, `decoder_smoke_small`) |
| rate recovery, back-to-back K=6,144 combine jobs, 100-cycle memory with 25 % stalls | 1,728 cycles a job | 3,734 cycles a job | inside the block's decode time | `make test` (`rr`) |
| fixed-point Log-MAP gap to double-precision Log-MAP at FER 1e-2 | 0.152 dB | same model | 0.25 dB | `make accuracy` |
| Max-Log-MAP, scale 0.75, gap at FER 1e-2 | 0.232 dB | same model | 0.4 dB | `make accuracy` |
| state metric loop slack, ASAP7 slow corner, 3,125 ps, after synthesis | +441 ps | same unit | 0 | `make synth-smu` |
| QPP address unit worst slack, same conditions | +967 ps (every path) | not run | 0 | `make synth-qpp` |
| whole design, worst register-to-register slack, same conditions, before placement | +528 ps, TNS 0 | +1,325 ps, TNS 0 | 0 | `make synth BUILD=large`, `BUILD=small` |
| whole design, cells and area before placement | 4,648,329 cells, 621,148 µm², 86 macros | 1,565,884 cells, 313,464 µm², 390 macros | none | `make synth BUILD=large`, `BUILD=small` |

The idle time with the next block not yet loaded comes from short blocks in
the mixed sequence, which decode faster than rate recovery can load the next
one behind a 100-cycle memory. The specification reports it separately from
the reconfiguration figure. The accuracy figures come from one run of
`make accuracy` (600 frames a point); the synthesis figures are before
placement. The whole-design figures were taken on the design before the
encoder, abort, flush and per-queue statistics were added (see the known
issues).

## Known issues

Each line is a feature not yet built, a failing test that stays in the
suites, a missed target or a weakness found so far.

- Layout (`make pnr`) and the gate-level test of the synthesized netlist have
  not been run.
- The whole-design synthesis (`make synth`) was run once, on the design before
  the encoder, abort, flush and per-queue statistics were added, because the
  large build takes over two hours on one core and OpenSTA then needs about
  18 GB. No register-to-register path had negative slack in either build, so
  no path was pipelined. The worst large-build path runs from the fence mask
  in iteration control into the parity QPP unit (+528 ps) and fans out
  widely, so it may lose its margin after placement.
- RAMs of 4,096 bits or fewer stay in flops in the RAM wrappers. Rate
  recovery's buffer (96 banks of 193 × 8 bits) and, in the large build, the
  code block buffer, boundary store and extrinsic memory banks therefore
  become flop arrays, 62 % of the small build's cells and 70 % of the large
  build's.
- `make formal` and `make coverage` are not part of CI, because they take
  about 13 and 45 minutes on this machine and CI would pass its time budget.
  The proofs cover the FIFO, the DMA arbiter, splitter, register slice, read
  buffer and read credits, the queue arbitration and the QPP address unit at
  small sizes, the read credits only to a depth of 16 cycles. Coverage
  (96.7 % of lines, 97.5 % of branches, `make coverage`) was measured on the
  large build only, over the CI list as it stood before the last encode
  tests were added, and the test plan names no cover points yet.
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
  ending normally or ABORTED, because the testbench cannot see which bursts
  were issued.
- The CI stress seeds reach few ABORTED outcomes (`stress_1` one in the large
  build and none in the small one); the long seeds reach 3 to 45 each.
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
- The per-queue statistics cost about 20,000 cells in the register file,
  because every queue has its own counters and adders.
- Two surviving mutants (M05, M20) are waived as equivalent with reasons in
  `dv/mutants/waivers.tsv`; neither was proved with eqy. Mutant M36 (encoder,
  the row reach of the first extra column port of bit selection, 63 rows
  made 65) survives the encoder bench. We expect it to be equivalent,
  because selection never addresses a row past the window, so the two extra
  rows are never read; this is reasoned, not proved, and both waivers are
  taken, so it is listed in `dv/known_failures.txt`.
- CI takes about 19 minutes on eight cores, far over the aim of ten minutes on
  two, mostly in Verilator builds of the top level, the decoder and encoder
  benches and the mutant copies.
- The accuracy run (`make accuracy`) is not part of CI.

Verification plan and status
============================

We check the design against one C++ transaction-level model, written from the
architecture and interface documents without reading the RTL. Expected values
always come from that model, or in a few unit benches from a small independent
implementation of the same formulas. Every bench prints ``PASS name`` or
``FAIL name: reason`` per test and ends with ``N passed, N failed``. ``make
test`` runs the suites in ``dv/suites/`` and sums them. A failure listed in
``dv/known_failures.txt`` is still printed and counted, but does not fail the
run, and each such entry is a known issue in the README.

Reference model
---------------

``dv/model`` contains the CRC, the turbo encoder, the sub-block interleaver with
the parity-2 offset, bit selection, the AWGN channel and LLR quantizer, rate
recovery with HARQ combining, the bit-exact fixed-point decoder with its lane,
window and boundary schedule and stop rules, and a double-precision Log-MAP
decoder. ``make -C dv/model test`` runs its self-checks: encoder against
decoder on noiseless input for every P, CRC attach and check, rate matching
followed by rate recovery, and examples worked by hand from the LTE
definitions: positions of the parity-2 offset (for K = 6,144, v2 position 193
carries y2(17) and v2 position 3,093 carries d2(134) where v0 carries d0(133)),
the twelve tail bits and the first parity bits of a K = 40 block stepped
through the trellis, k0 of every rv for three (K, Ncb) pairs, and null counts
with filler.

Accuracy is measured on the models alone by ``make accuracy``. It is not part
of ``make test`` because one run takes about 23 minutes on two threads.

Unit benches
------------

=================  ==========================================  ===============================================
suite              unit under test                             what is checked
=================  ==========================================  ===============================================
siso               ``mct_siso``, ``mct_tail_beta``             every extrinsic, hard decision, window-start
                                                               beta and lane-end alpha against an independent
                                                               model of the arithmetic, cycle by cycle, random
                                                               and saturated inputs, both algorithms, scales
                                                               0, 12 and 16
qpp                ``mct_qpp_agu``, ``mct_perm_net``           rows and sub-block indices forward and backward
                                                               against π computed directly, every P in both
                                                               builds, layout conflict-freedom
cb_buffer          ``mct_cb_buffer``                           allocation, wrap, bank data and tails
rr                 ``mct_rate_recovery``                       code block writes, tails and HARQ-out bytes
                                                               against an independent model, rv 0 to 3,
                                                               repetition, filler, short Ncb, saturation,
                                                               HARQ chains, DMA errors, throughput figure
dma                ``mct_axi_dma``                             data integrity, order per client, burst rules,
                                                               error mapping under random latency
regs               ``mct_regs_queues``                         directed register, doorbell and arbitration
                                                               tests
ctx                ``mct_desc_ctx``                            every validation reason, QPP pairs, derived
                                                               values for every K, error paths, table capture,
                                                               per-queue completion order, abort in every
                                                               stage, flush, encode hand-over, early_stop
decoder_large,     ``mct_decoder`` with ``mct_cb_buffer``      every half-iteration's extrinsics, output
decoder_small                                                  bytes, iteration counts and CRC flags against
                                                               the model, P from 1 to S, fences, stops
=================  ==========================================  ===============================================

Top-level tests
---------------

``dv/tb`` drives ``mct_top`` over APB and serves its AXI master from a memory
model with random latency, 25 % stalls on every channel, out-of-order
completion across IDs and error injection. Each test is a command file in
``dv/tests/cases`` and starts from power-on with random initial state and
assertions on. The CI list runs on both builds:

====================  ===============================================================
test                  purpose
====================  ===============================================================
registers             identification and reset values, access errors
reg_tables            staging and APPLY of the global tables
reg_doorbell          doorbell checks with wrap-bit indices and a full ring
reg_ring_move         ring base writes refused unless the queue is drained
reg_fence             fencing every engine is refused
decode_k40            the smallest block, one lane and one window
decode_sizes          block sizes across the lane counts of both builds
decode_rv             every redundancy version
decode_filler         filler bits
decode_algo           algorithms and extrinsic scales
decode_stop           early stop by CRC with each polynomial
decode_harq           HARQ store, then combine into the stored buffer
validation            one descriptor per validation rule, in rule order
validation_qpp        random valid QPP pairs decode, non-permutations fail rule 6
queues                exact grant order of four queues with weights 1 to 4, order per
                      queue
flush, flush_paused   flush with a small completion ring, and of a paused queue
flush_one_slot        flush of nine descriptors into a one-slot completion ring held
                      full, while another queue completes twelve jobs
flush_writes          doorbell, second flush, abort, resume, pause, disable, ring and
                      CQ_HEAD writes during a flush
abort_stages          abort of a job waiting in the job table, in rate recovery, in a
                      shadow slot, active with the next block in shadow, and retiring
abort_harq_partial    abort during HARQ-out write-back with harq_in equal to harq_out,
                      in its own pass and while combining
queue_retire          INVALID and FETCH_ERROR records of queue 3 while a K = 6,144
                      decode of queue 0 runs
ring_move_busy        ring writes refused while disabled with work, a job in flight or
                      a held head, then accepted once drained
ring_move_flush       a held head and a descriptor read in flight are dropped by a
                      flush and never run from the moved ring
qstat                 per-queue statistics for every status, early stop, snapshot and
                      clear
decode_harq_m128      HARQ input bytes of -128
stress_1 to stress_3  seeded random traffic and queue commands (see below)
dma_errors            SLVERR and DECERR on every data channel
fetch_error           descriptor read error
cpl_write_error       completion write error pauses the queue
reset_traffic         reset in mid-traffic with the memory side, APB access in the
                      first cycle after reset, then a clean job
fence_decode          one block unfenced, fenced mid half-iteration and on one engine
axi_interleave        read data of different IDs interleaved beat by beat
irq                   interrupt count threshold
throughput            back-to-back K = 6,144 blocks, HARQ combine, 6 iterations
reconfig              mixed sequence with K, f1, f2, algorithm and P changing, and no
                      idle gap with the next block ready above 64 cycles
encode                encode jobs across K, every rv, E from K to repetition past Kw,
                      Ncb below Kw, filler up to K-1, INVALID encode records, and
                      the decode fields an encode job ignores
encode_dma            SLVERR and DECERR on the encoder's input read and output write
encode_loopback       encode output sent through an AWGN channel into decode jobs of
                      the same block, which must pass their CRC with the same bits
encode_mixed          decode bits per clock and PERF_IDLE_MAX at six iterations, with
                      and without a queue of encode jobs beside (design review R4)
encode_mixed_fast     the same at three iterations
encode_abort          abort and flush of a queue of encode jobs at several stages,
                      with other queues running
encode_cycles         encoder cycles per job for K = 6,144 and E = 18,444 behind the
                      100-cycle memory, printed
encode_tables         encode jobs under identity and reversed column permutations, one
                      job accepted before APPLY keeping the old one, with loop-back
====================  ===============================================================

Every test also compares the per-queue statistics with the records it saw
at its end, and every abort or flush is checked against the rules for each
stage of the job (the testbench README gives the rules and the allowance for
a retiring job). The stress tests draw decode descriptors for every queue,
valid and invalid, with mixed K, algorithm, redundancy version, HARQ mode and
stop rule, between pause, resume, weight changes, abort, flush, fences, table
changes with APPLY and ring moves, from a fixed seed. Each needs one record per
descriptor in ring order, bit-exact results, FLUSHED and ABORTED only where the
specification puts them, and no hang.

The two mixed-traffic tests fail when decode bits per clock fall by more than
2 % beside the encode queue. Both runs start from the same memory seed, but
the encode traffic changes the latencies the decode jobs see. In the large build
the change ranged from -2.4 % to +2.0 % over six memory seeds at three
iterations, and from -0.4 % to +1.5 % over three seeds at six. At three
iterations the limit lies within that spread, so ``encode_mixed_fast`` runs in
the long list rather than in CI.

The longer variants (``make -C dv/tb long``), including four longer stress
seeds with K up to 6,144, run outside CI. Among them, ``encode_sizes_long``
sends every LTE block size through the encoder twice, with rv, E, Ncb and
filler varied, and ``encode_large_e`` runs two jobs with the largest E.

Mutants
-------

One-line faults were drawn across the units with their own benches
(``dv/mutants/mutants.tsv``): six in the SISO engine, four each in the register
file, the DMA master, the context unit and rate recovery, six in the decoder
core and two in the code block buffer, half of each share on control lines.
Three rows turned out to be rejected by slang (M04 and M31 hit the same line,
M26 indexes past a bank array), so three replacements were drawn, giving 33
rows. ``make mutants`` applies each one to a copy of the tree and runs the
named suite. A slang failure counts as not built, and an assertion, a failing
test or a stopped simulation counts as a kill. The last full run killed 27,
waived 2 as equivalent with their reasons, and left one (M27) as a known issue
that still needs a test that reaches its path.

Not run yet
-----------

Coverage, formal proofs and the gate-level test join once every unit runs at
the top level, and none of them has been run. Only the state metric engine
and the QPP address unit have been synthesized and timed, each on its own.

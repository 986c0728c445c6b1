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
followed by rate recovery, and hand-derived LTE positions of the parity-2
offset (for K = 6,144, v2 position 193 carries y2(17)).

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
queues                four queues with weights 1 to 4, order per queue
flush, flush_paused   flush with a small completion ring, and of a paused queue
dma_errors            SLVERR and DECERR on every data channel
fetch_error           descriptor read error
cpl_write_error       completion write error pauses the queue
reset_traffic         reset in mid-traffic with the memory side, APB access in the
                      first cycle after reset, then a clean job
fence_decode          one block unfenced, fenced mid half-iteration and on one engine
axi_interleave        read data of different IDs interleaved beat by beat
irq                   interrupt count threshold
throughput            back-to-back K = 6,144 blocks, HARQ combine, 6 iterations
reconfig              mixed sequence with K, f1, f2, algorithm and P changing
encode                encode jobs (the encoder is not built yet)
====================  ===============================================================

The longer variants (``make -C dv/tb long``) run outside CI.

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

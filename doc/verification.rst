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
with filler. The same target rebuilds the row table of bit selection's low
ports with ``low_reach`` and fails when it differs from the committed
``mct_enc_low_pkg``.

Accuracy
--------

``make accuracy`` compares the frame error rate of the fixed-point decoder
model with the double-precision Log-MAP model, on the models alone: K =
6,144, rate 1/3, BPSK over AWGN, 8 iterations, the large build's 16 lanes,
and then the duo-binary block described below.
The fixed-point Log-MAP crossing of FER 1e-2 must lie within 0.25 dB of the
double-precision one, and Max-Log-MAP with scale 0.75 within 0.4 dB. Each
point that brackets a crossing should hold at least 100 frame errors, with
the two points at most 0.1 dB apart. The reference model README (section
Accuracy) gives the pilot pass, the 0.025 dB walk and the interval rule.
The run is not part of ``make test``, because at 100 errors a point the
double-precision curve alone needs more than an hour of one core.

The last run was ``make accuracy ACCURACY_ARGS="--threads 6"`` without a
budget, on six cores of a machine shared with synthesis, layout and CI jobs.
It took 3,715 s and reached at least 100 frame errors at every point that
brackets a crossing. These are all its points, with Eb/N0 in dB (those with
200 frames or fewer come from the pilot pass):

====================  =======  =======  ======  ==========  =====================
curve                 Eb/N0    frames   errors  FER         95 % interval
====================  =======  =======  ======  ==========  =====================
double Log-MAP        0.200    128      40      3.13e-01    2.39e-01 to 3.97e-01
double Log-MAP        0.300    200      13      6.50e-02    3.84e-02 to 1.08e-01
double Log-MAP        0.375    6,656    100     1.50e-02    1.24e-02 to 1.82e-02
double Log-MAP        0.400    9,736    101     1.04e-02    8.55e-03 to 1.26e-02
double Log-MAP        0.425    21,760   100     4.60e-03    3.78e-03 to 5.59e-03
fixed Log-MAP         0.200    64       49      7.66e-01    6.49e-01 to 8.53e-01
fixed Log-MAP         0.300    64       24      3.75e-01    2.67e-01 to 4.98e-01
fixed Log-MAP         0.400    200      14      7.00e-02    4.22e-02 to 1.14e-01
fixed Log-MAP         0.500    5,960    101     1.69e-02    1.40e-02 to 2.06e-02
fixed Log-MAP         0.525    10,688   100     9.36e-03    7.70e-03 to 1.14e-02
fixed Log-MAP         0.550    20,864   100     4.79e-03    3.94e-03 to 5.83e-03
fixed Log-MAP         0.600    200      0       0           0 to 1.89e-02
fixed Max-Log, 0.75   0.200    64       61      9.53e-01    8.71e-01 to 9.84e-01
fixed Max-Log, 0.75   0.300    64       57      8.91e-01    7.91e-01 to 9.46e-01
fixed Max-Log, 0.75   0.400    64       32      5.00e-01    3.81e-01 to 6.19e-01
fixed Max-Log, 0.75   0.500    128      24      1.88e-01    1.29e-01 to 2.64e-01
fixed Max-Log, 0.75   0.600    200      4       2.00e-02    7.80e-03 to 5.03e-02
fixed Max-Log, 0.75   0.625    7,360    100     1.36e-02    1.12e-02 to 1.65e-02
fixed Max-Log, 0.75   0.650    10,240   101     9.86e-03    8.13e-03 to 1.20e-02
fixed Max-Log, 0.75   0.700    200      0       0           0 to 1.89e-02
====================  =======  =======  ======  ==========  =====================

The program reported these crossings, each interpolated linearly in
log10(FER) between the last grid point at or above 1e-2 and the next one,
with the 95 % interval from both points' Wilson bounds put through the same
rule and held to the bracketing points:

=====================  ===========  =================  ============================  ==========================  =====  ======
curve                  FER 1e-2 at  95 % interval      bracketing points             gap (95 % interval)         limit  result
=====================  ===========  =================  ============================  ==========================  =====  ======
double Log-MAP         0.401 dB     0.400 to 0.407 dB  0.400 dB (101 errors),        reference
                                                       0.425 dB (100 errors)
fixed Log-MAP          0.522 dB     0.514 to 0.525 dB  0.500 dB (101 errors),        0.121 dB (0.107 to 0.125)   0.25   pass
                                                       0.525 dB (100 errors)
fixed Max-Log, 0.75    0.649 dB     0.634 to 0.650 dB  0.625 dB (100 errors),        0.248 dB (0.227 to 0.250)   0.40   pass
                                                       0.650 dB (101 errors)
=====================  ===========  =================  ============================  ==========================  =====  ======

Because the intervals are held to the bracketing points, they are no wider
than the 0.025 dB grid step, and a crossing close to a grid point gets a
one-sided interval. The interval of the gap combines the two crossings'
intervals at their unfavourable ends.

The same run now continues with the duo-binary code, which has the same two
limits: N = 752 with the standard's parameters of the 188-byte packet
(P0 = 19, P1 = 376, P2 = 224, P3 = 600), rate 1/3 (E = 4,512), BPSK over
AWGN, 8 iterations and P = 4 lanes. ``ACCURACY_ARGS="--code db"`` runs it
alone. Its last run was ``make accuracy ACCURACY_ARGS="--code db --threads 3"``
under ``nice`` beside other jobs, and took 1,727 s. These are its main-pass
points, each with at least 100 frame errors:

====================  =======  =======  ======  ==========  =====================
curve                 Eb/N0    frames   errors  FER         95 % interval
====================  =======  =======  ======  ==========  =====================
double Log-MAP        0.675    6,528    102     1.56e-02    1.29e-02 to 1.89e-02
double Log-MAP        0.700    5,576    100     1.79e-02    1.48e-02 to 2.18e-02
double Log-MAP        0.725    9,088    102     1.12e-02    9.26e-03 to 1.36e-02
double Log-MAP        0.750    9,728    100     1.03e-02    8.46e-03 to 1.25e-02
double Log-MAP        0.775    15,104   100     6.62e-03    5.45e-03 to 8.05e-03
fixed Log-MAP         0.850    8,832    100     1.13e-02    9.32e-03 to 1.38e-02
fixed Log-MAP         0.875    13,312   100     7.51e-03    6.18e-03 to 9.13e-03
fixed Log-MAP         0.900    17,224   100     5.81e-03    4.78e-03 to 7.06e-03
fixed Max-Log, 0.75   0.925    7,680    100     1.30e-02    1.07e-02 to 1.58e-02
fixed Max-Log, 0.75   0.950    10,496   100     9.53e-03    7.84e-03 to 1.16e-02
====================  =======  =======  ======  ==========  =====================

=====================  ===========  =================  ============================  ==========================  =====  ======
curve                  FER 1e-2 at  95 % interval      bracketing points             gap (95 % interval)         limit  result
=====================  ===========  =================  ============================  ==========================  =====  ======
double Log-MAP         0.752 dB     0.750 to 0.763 dB  0.750 dB (100 errors),        reference
                                                       0.775 dB (100 errors)
fixed Log-MAP          0.858 dB     0.850 to 0.869 dB  0.850 dB (100 errors),        0.106 dB (0.087 to 0.119)   0.25   pass
                                                       0.875 dB (100 errors)
fixed Max-Log, 0.75    0.946 dB     0.931 to 0.950 dB  0.925 dB (100 errors),        0.195 dB (0.168 to 0.200)   0.40   pass
                                                       0.950 dB (100 errors)
=====================  ===========  =================  ============================  ==========================  =====  ======

The double-precision points at 0.675 and 0.700 dB are out of order, which is
within their intervals. Each point draws its own frames, so neighbouring
points of one curve do not share noise.

Unit benches
------------

=====================  ==========================================  ===============================================
suite                  unit under test                             what is checked
=====================  ==========================================  ===============================================
siso                   ``mct_siso``, ``mct_tail_beta``             every extrinsic, hard decision, window-start
                                                                   beta and lane-end alpha against an independent
                                                                   model of the arithmetic, cycle by cycle, random
                                                                   and saturated inputs, both algorithms, scales
                                                                   0, 12 and 16. Duo-binary windows of 16 to 31
                                                                   couples against the reference model's window
                                                                   function, also with saturated channel LLRs and
                                                                   no a-priori values, and with sparse inputs that
                                                                   tie symbol metrics, scales 0, 5, 12 and 16
qpp                    ``mct_qpp_agu``, ``mct_perm_net``           rows and sub-block indices forward and backward
                                                                   against π computed directly, every P in both
                                                                   builds, layout conflict-freedom, and the same
                                                                   for the ARP mode on every N of the duo-binary
                                                                   code with every P it allows, window reloads,
                                                                   couple parities, full passes visiting every
                                                                   couple once, the encoder mode, and units that
                                                                   serve a slice of a larger block at lane bases
                                                                   2, 4, 8 and 12
cb_buffer              ``mct_cb_buffer``                           allocation, wrap, bank data and tails
hd_store               ``mct_iter_hd_store``, ``mct_iter_reader``  decisions written in the columns of every
                                                                   group size and lead of both builds, with
                                                                   random bits in every other column, read back
                                                                   against words built from the layout rule,
                                                                   with and without the CRC pad and under
                                                                   backpressure, and the stability compare with
                                                                   an equal and a changed other buffer
rr                     ``mct_rate_recovery``                       code block writes, tails and HARQ-out bytes
                                                                   against an independent model, rv 0 to 3,
                                                                   repetition, filler, short Ncb, saturation,
                                                                   HARQ chains, DMA errors, throughput figure,
                                                                   and duo-binary jobs against the model's
                                                                   depuncturing and layout: N from 24 to 2,400,
                                                                   every standard rate, edge and random
                                                                   patterns, jobs mixed with LTE ones, LLR
                                                                   errors, aborts, and a throughput check
                                                                   against three iterations of the array.
                                                                   Packed blocks of both codes in every group
                                                                   size they fit, against the group layout,
                                                                   and a stream of K = 128 jobs (K = 64 in
                                                                   the small build) with a limit on the
                                                                   cycles a job
dma                    ``mct_axi_dma``                             data integrity, order per client, burst rules,
                                                                   error mapping under random latency
regs                   ``mct_regs_queues``                         directed register, doorbell and arbitration
                                                                   tests, W1C clears of IRQ_STATUS and ERROR
                                                                   swept across a new error's cycle, and QSTAT
                                                                   of duo-binary records beside LTE ones
regs (stats)           ``mct_regs_stats``                          every snapshot word, every cycle, against a
                                                                   cycle model under random records of both
                                                                   codes, snapshots and clears, with runs of
                                                                   back-to-back records of one queue
ctx                    ``mct_desc_ctx``                            every validation reason, QPP pairs, derived
                                                                   values for every K, error paths, table capture,
                                                                   per-queue completion order, abort in every
                                                                   stage, flush, encode hand-over, early_stop,
                                                                   duo-binary verdicts of every rule and every
                                                                   neighbouring pair, the review's sizes and
                                                                   every standard rate against the model, and
                                                                   P, M, windows, region size and ARP seeds of
                                                                   the decode and encode jobs against the model's
                                                                   geometry and interleaver, and the group size
                                                                   code and region of every legal K and N in the
                                                                   region request, rate recovery job and decoder
                                                                   configuration against the model's group rule,
                                                                   and decoder results of up to five blocks
                                                                   reported by slot in any order
decoder_large          ``mct_decoder`` with ``mct_cb_buffer``      every half-iteration's extrinsics, output
                                                                   bytes, iteration counts and CRC flags against
                                                                   the model, P from 1 to S, fences, stops
decoder_small          the same                                    the same in the small build
decoder_db_large       ``mct_decoder`` with ``mct_cb_buffer``      the same for duo-binary blocks, with the
                                                                   three extrinsics of a couple over both
                                                                   halves, ARP seeds walked against the
                                                                   model's interleaver, and LTE and duo-binary
                                                                   blocks back to back in both orders
decoder_db_small       the same                                    the same in the small build
decoder_smoke_large    ``mct_decoder`` with ``mct_cb_buffer``      blocks back to back, with output bytes,
                                                                   iteration counts and CRC flags against the
                                                                   model, a block committed while the one ahead
                                                                   retires, skipped blocks and fenced engines,
                                                                   and a K = 6,144 half-iteration of at most
                                                                   K/(2P) + 30 cycles (222 at P = 16, 798 at
                                                                   P = 4)
decoder_smoke_small    the same                                    the same in the small build
encoder                ``mct_encoder``                             output bytes and results against the model
                                                                   with both bus widths, K from 40 to 6,144,
                                                                   every rv, repetition, short Ncb, filler,
                                                                   other column permutations, random jobs,
                                                                   aborts and DMA errors, with limits on the
                                                                   cycles a job and the values selected a cycle,
                                                                   and duo-binary jobs against the model's
                                                                   duo-binary encoder (see below)
=====================  ==========================================  ===============================================

The ``model`` suite runs the self-checks of the reference model described
above.

The duo-binary cases of the ``encoder`` bench take their expected bytes from
``db_encode`` and ``db_puncture`` of the model, and run with the same memory
stalls as the LTE cases. The bench prepares each job's ARP seed, N mod 7 and
kept Y count from the descriptor values, as the context unit does.

==================  ==========================================================
case                jobs
==================  ==========================================================
db_n24 to db_n2400  one job each at N = 24, 212, 752, 864, 2,368, 2,384 and
                    2,400 with random valid P0 to P3, the rates taken in turn
db_n48_d3           N = 48 with P0 = 13, P1 = 24, P2 = 0 and P3 = 24, where a
                    swap keyed on j instead of π(j) changes the output
db_n48_hand         the same parameters at rate 1/3 with only A_1 set, and
                    ten output bits worked by hand from the trellis table
db_rates            N = 752 at the seven rates of the standard
db_random           16 jobs of random N, P0 to P3 and patterns of any period
db_mixed            LTE and duo-binary jobs alternating in one stream
db_abort_errors     an abort in the input read, an output SLVERR and an input
                    DECERR of duo-binary jobs, beside clean jobs of both codes
db_throughput       four jobs each at N = 2,400 and 752, rate 1/3, 100 cycles
                    of latency without stalls, failing above N/2 + 32 cycles a
                    job in a stream
==================  ==========================================================

For every duo-binary job the encoder checker asserts that each constituent
ends its second pass in the circulation state it started from
(``a_db_ends_in_circulation``), and the bench fails a job whose model
encoding does not end in its circulation state. Changing one entry of the
circulation table fires the assertion, and keying the swap on j fails all
eight ``db_n`` cases, ``db_n48_d3`` among them.

In ``db_n48_hand`` constituent 2 reads couple π(0) = 1 exchanged, as AB =
01, at step 0, so its first pass goes from state 0 to 7 and then 47 steps of
zero input to G^5(7) = 4. Row 6 of the circulation table (48 mod 7) gives
Sc = 3, and from state 3 the symbol 01 gives Y2_0 = 0 and W2_0 = 1.
Constituent 1 reads AB = 10 at step 1, ends its first pass in G^4(4) = 5 and
starts its second from Sc = 4. The case checks output positions 2, 3, 96 to
99 and 192 to 195 against 1, 0, 1, 0, 1, 1, 1, 1, 0, 0 besides the whole
output against the model.

The decoder bench lists its cases with their blocks in its own document.
These cases check a counter or a reset rather than decoded data:

====================  ====================================================  ==================================================
case                  large build                                           small build
====================  ====================================================  ==================================================
reset_mid_block       a K = 512 block reset at every delay from 0 to 63     the same
                      cycles after its commit, each reset followed by a
                      K = 40 block checked against the model
pack_block_count      K = 488, 6,144 (skipped), 128, 2,048 (aborted         K = 112, 6,144 (skipped), 64, 2,048 (aborted
                      before its offer) and 96, with ``perf_block``         before its offer) and 40, with the same three
                      pulsing exactly once for each of the three blocks     pulses
                      decoded to the end
====================  ====================================================  ==================================================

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
regs_header           the software register header against the block: every address it
                      names answers, reset values and fields through its masks and
                      shifts, descriptor and record layouts against the model, and five
                      records of different kinds read back through the header
reg_tables            staging and APPLY of the global tables
reg_doorbell          doorbell checks with wrap-bit indices, a full ring and backward writes,
                      one of them onto a head held by a paused queue
reg_ring_move         ring base writes refused unless the queue is drained
reg_fence             fencing every engine is refused
reg_cq_head_behind    a CQ_HEAD write more than a ring behind the reserved slots is
                      refused
decode_k40            the smallest block, one lane and one window
decode_sizes          block sizes across the lane counts of both builds
decode_rv             every redundancy version
decode_filler         filler bits
decode_algo           algorithms and extrinsic scales
decode_stop           early stop by CRC with each polynomial
decode_harq           HARQ store, then combine into the stored buffer
decode_modes          every algorithm, stop rule and HARQ mode, each rv with E below Ncb
                      and with E repeating past it
decode_lanes          one block for every lane count P from 1 to 16 (1 to 4 in the small
                      build)
validation            one descriptor per validation rule, in rule order
validation_qpp        random valid QPP pairs decode, non-permutations fail rule 6
queues                exact grant order of four queues with weights 1 to 4, order per
                      queue
flush, flush_paused   flush with a small completion ring, and of a paused queue
flush_one_slot        flush of nine descriptors into a one-slot completion ring held
                      full, while another queue completes twelve jobs
flush_writes          doorbell, second flush, abort, resume, pause, disable, ring and
                      CQ_HEAD writes during a flush
flush_all_resume      every queue paused with one or two descriptors, flushed and
                      resumed, then idle with every ring drained for 2,000 cycles,
                      and new packed, whole-array and duo-binary blocks on every
                      queue completing bit-exact
abort_stages          abort of a job waiting in the job table, in rate recovery, in a
                      shadow slot, active with the next block in shadow, and retiring
abort_retiring        abort of a block in its final CRC pass, which completes normally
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
qstat_clear_race      ten snapshot-and-clear writes, each two to six cycles after the B
                      response of a record of the queue, while its records retire
memory_lifetime       a job whose buffers the test frees after the doorbell must fail
                      the descriptor read, LLR read and write checks
decode_harq_m128      HARQ input bytes of -128
stress_1 to stress_3  seeded random traffic and queue commands (see below)
dma_errors            SLVERR and DECERR on every data channel
dma_error_record      DMA_ERROR records of failed output writes, whose decode results
                      (iterations, CRC flags, early stop) must match the model
fetch_error           descriptor read error
cpl_write_error       completion write error pauses the queue
cpl_write_decerr      the same with DECERR
reset_traffic         reset in mid-traffic with the memory side, APB access in the
                      first cycle after reset, then a clean job
fence_decode          one block unfenced, fenced mid half-iteration and on one engine
fence_running         fences of one engine, four engines and all but one, each set
                      while a block runs
axi_interleave        read data of different IDs interleaved beat by beat
irq                   interrupt count threshold and timer, and a disabled source
throughput            back-to-back K = 6,144 blocks, HARQ combine, 6 iterations, and
                      at least 2.2 bits a clock (0.6 in the small build)
reconfig              mixed sequence with K, f1, f2, algorithm and P changing, and no
                      idle gap with the next block ready above 64 cycles, then
                      6,144, 40, 40, 6,144 with at most 64 idle cycles in all spent
                      waiting for a block to load
encode                encode jobs across K, every rv, E from K to repetition past Kw,
                      Ncb below Kw, filler up to K-1, INVALID encode records, and
                      the decode fields an encode job ignores
encode_dma            SLVERR and DECERR on the encoder's input read and output write
encode_loopback       encode output sent through an AWGN channel into decode jobs of
                      the same block, which must pass their CRC with the same bits
encode_mixed          decode bits per clock and PERF_IDLE_MAX at six iterations, with
                      and without a queue of encode jobs beside (design review R4)
encode_abort          abort and flush of a queue of encode jobs at several stages,
                      with other queues running
encode_abort_stages   abort of one encode job in bit selection and of the next waiting
                      to copy into the matrices
encode_abort_output   aborts of one K = 6,144 encode job swept from its doorbell to past
                      its end, behind long write responses and behind a slow write
                      channel, each followed by a job rung after the abort (see below)
encode_cycles         encoder cycles per job for K = 6,144 and E = 18,444 behind the
                      100-cycle memory, printed
encode_tables         encode jobs under identity and reversed column permutations, one
                      job accepted before APPLY keeping the old one, with loop-back
reg_strobes           byte strobes on the W1C and write-only registers (IRQ_STATUS,
                      APPLY, PERF_CTRL, FENCE_SET, FENCE_CLEAR, Q_CMD, QSTAT_CTRL) and
                      on the doorbells, where a write without byte 0 changes nothing
reg_unmapped          PSLVERR in every hole of the map, past the queues and statistics
                      of each build and on the remaining read-only counters, ring sizes
                      above 12, and interrupt bits of queues the build lacks
reg_pprot             register accesses and jobs with PPROT at 7 and 2
reset_registers       every register back at its reset value after a reset that
                      follows table changes, a fence, coalescing, weights, traffic
                      and a completion write error
ring_sizes            rings of 1 to 128 entries filled, refused one past full, drained
                      and wrapped, and unequal submission and completion rings
ring_clear_split      a submission ring write clears only SQ_HEAD and SQ_TAIL, a
                      completion ring write only CQ_HEAD and CQ_TAIL
address_high          rings and buffers above 4 GB up to the top of the 40-bit space,
                      and rings and buffers on opposite sides of 4 GB
address_top           LLR, HARQ-in, output, encoder input and output buffers, a
                      submission ring and a completion ring that end exactly at 2^40
filler_edges          F = K - 1 and F = K - 8 at K = 6,144, in decode with HARQ store
                      and combine and in encode
validation_order      every pair of neighbouring rules broken together, reserved bits
                      of unused addresses, encode ops under rules 8 and 13, K in the
                      13-bit field beyond 6,144, and passing edge values such as
                      f2 = 0 and E = K
rate_k0_wrap          encode and decode with rv 3 and Ncb just above a multiple of 8R,
                      where k0 lies past Ncb, and with k0 equal to Ncb
irq_coalesce          the count restarting at the interrupt rather than at the clear,
                      records of every status counting, count 0, timer 0, the timer's
                      lower and upper bound and its start, also after an interrupt by
                      count, enable and disable while a bit is set, and separate counts
                      per queue
irq_coalesce_wide     a count of 200 and a timer of 0x1001 units, and every field bit
irq_after_b           irq rising only after a record's B response, behind a memory
                      latency of 300 cycles
cpl_error_queues      ERROR keeping the first of two failing queues and taking the
                      next one after a clear, W1C writes that miss bit 0 or bit 16,
                      every failing queue paused, and a failed write left out of the
                      coalescing count
qstat_snapshot        QSTAT reads holding the last snapshot of their own queue, and
                      clear without a snapshot
queue_status          STATUS.quiescent low while a job moves data, jobs in flight in
                      Q_STATUS, and CQ_HEAD moved part of the way to CQ_TAIL
queue_weights         exact grant order with weights 15 and 0, which counts as 1
queue_retire_kinds    encode, FLUSHED and ABORTED records of other queues while a
                      K = 6,144 decode runs
pause_frozen          no acceptance after a pause or disable write, at several points
                      in streams of decode, encode and INVALID descriptors
perf_counters         PERF_CYCLES restarting at a clear, PERF_BUSY and PERF_BLOCKS at 0
                      beside encode jobs and INVALID records, fence bits above the
                      engines, and FENCE_ACK dropping with the fence
flush_cmd             Q_CMD with both bits set as a flush, the queue staying paused
                      after a flush, and a flush or abort of an empty queue
harq_chain_queues     HARQ-in reads of one queue waiting for HARQ-out writes of an
                      earlier job of another queue
abort_harq_wait       abort of a combine job accepted behind another queue's HARQ store
queue_order_kinds     records of every kind in acceptance order behind a K = 6,144
                      decode of their own queue, while INVALID records of another
                      queue go ahead
abort_paused          abort of a paused queue's running decode or encode job, with the
                      held head and the descriptors behind it run after resume
reg_map_sweep         every word address of the APB space read, and every unmapped or
                      read-only one written, against the map of the build
decode_large_e_start  LLR reads beginning for E = 2^20 - 32 and 2^20 - 1 within 4,000
                      cycles, each job then aborted
====================  ===============================================================

Every test also compares the per-queue statistics with the records it saw
at its end, and every abort or flush is checked against the rules for each
stage of the job (the testbench README gives the rules and the allowance for
a retiring job). A snapshot that clears must hold the records before one
split point and the next snapshot those after it, so a record that races
the clear is counted exactly once. In ``qstat_clear_race`` a record whose B
response came two to five cycles before the clear's PREADY was counted after
the clear, and one six cycles before it was in the clearing snapshot, in
both builds.

``decode_large_e_start`` found a bug when it was written. A decode job whose
LLR beats add up to 2^20 bytes (E from 1,048,545 in the large build and from
1,048,561 in the small one) was accepted, but rate recovery issued no LLR
read, because the rounded byte count wrapped to 0 in E's 20 bits, and the job
never completed. The sum now takes one bit more, and both tests pass in both
builds (``decode_large_e`` decodes its two jobs in about 670,000 cycles).

The encoder writes a job's output while bit selection runs, so an abort that
arrives after selection has finished the job and before its last write
response has only a short window. ``encode_abort_output`` aims at it with a
sweep. It runs one K = 6,144, E = 40,000 job without an abort to find its
length, then rings the same job again for each abort offset and aborts the
queue that many cycles after the doorbell. The offsets step by 400 cycles
over the run and by 40 cycles (50 in the second sweep) over its last 900
cycles and 225 cycles past its end. After each abort a K = 1,024 job is rung
into the same queue, and ``check_idle`` reads the queue's registers back once
both have completed. The first sweep runs behind a memory of 300 cycles of
mean latency, so that the write responses hold the job well after its last
burst. The second runs behind 100 cycles with 85 % stalls, where the write
channel is slower than selection and output beats are still queued when
selection ends.

Every write carries ID 0 and the memory returns B responses in order, so the
testbench knows which output bursts the memory had taken whole when the abort
was written. On top of the scoreboard's abort rules, each case fails as
follows:

=========================================  ===================================================
job                                        fails when
=========================================  ===================================================
swept job, ABORTED                         every byte of its output was written
swept job, OK, accepted before the abort   three or more of its output bursts were sent after
                                           the abort
job rung after the abort                   it is not OK with the model's output
=========================================  ===================================================

The burst in flight and one more issued while the abort reaches the encoder
may still go, so two later bursts are allowed. That limit is the sweep's own
and tighter than the interface specification, which lets every request
already passed to the DMA master (up to 64 beats of the stream) reach the bus
after the abort. Each sweep also fails with
fewer than four ABORTED jobs. The first fails with fewer than three jobs that
completed OK with every output burst sent before the abort and a response
still owed, the case aimed at the ``abort_encode_output`` cover point, and
the second with fewer than four ABORTED jobs that had written part of
their output. A design that ignores the abort fails. With the sweep's Q_CMD
write changed to 0 in a copy of the testbench, the small build's first
failure came at 800 cycles (OK with all 20 output bursts sent after the
abort), and the second sweep had no ABORTED job.

``make -C dv/tb run TESTS=encode_abort_output`` gave these counts. The test
took 218,610 cycles (32 s of CPU time) in the large build and 313,220 cycles
(13 s) in the small one.

=====  ======  ======  ============  ============  ========================  ========
build  sweep   aborts  ABORTED, no   ABORTED with  OK, last burst sent and   other OK
                       output        output        a response owed
=====  ======  ======  ============  ============  ========================  ========
large  first   35      3             10            12                        10
large  second  27      3             15            2                         7
small  first   37      4             6             6                         21
small  second  31      3             17            2                         9
=====  ======  ======  ============  ============  ========================  ========

The other OK jobs were accepted after the abort, had completed or had every
write response before it, or sent their last burst while it arrived.

The memory model gives every buffer the lifetime of its job. The block may
read a descriptor slot once it is rung, and the job's data buffers once that
slot has been read, and both close when the testbench consumes the job's
completion record. Any access to a closed buffer or outside every buffer
fails the test.

The stress tests draw decode descriptors for every queue, valid and invalid,
with mixed K, algorithm, redundancy version, HARQ mode and stop rule, between
pause, resume, weight changes, abort, flush, fences, table changes with APPLY
and ring moves, from a fixed seed. Each needs one record per descriptor in
ring order, bit-exact results, FLUSHED and ABORTED only where the
specification puts them, and no hang.

An abort or a flush of an idle queue returns no record, so the mix aims them
at work. Plain aborts and flushes go to a running queue with descriptors
outstanding, an abort burst rings blocks of K = 512 or more into a running
queue and aborts it within 800 cycles, and a paused flush rings descriptors
into a paused queue and flushes them. A stress test fails when it gets fewer
than three ABORTED or three FLUSHED records. Runs of ``make -C dv/tb ci`` in
both builds and of the four ``stress_long`` tests of the long list in the large
build gave these totals. Before each step the command settles every flush that
has ended, because a queue whose flush the testbench had not yet settled was
left out of later submissions, stops and ring moves. The "before" column gives
aborted, flushed and cycles for the same seeds as the previous run recorded
them, without that settle. The testbench prints cycles only for a passing
test.

=============  =====  =======  =======  ===========  ===============  ======
test           build  aborted  flushed  cycles       before           result
=============  =====  =======  =======  ===========  ===============  ======
stress_1       large  31       23       78,824       5, 19, 65,492    pass
stress_2       large  25       27       83,686       15, 13, 77,922   pass
stress_3       large  30       15       65,878       24, 10, 58,961   pass
stress_1       small  39       12       106,688      13, 15, 65,157   pass
stress_2       small  23       23       81,756       5, 21, 71,121    pass
stress_3       small  47       31       73,014       35, 11, 57,575   pass
stress_long_4  large  135      95       255,573      32, 37, 237,085  pass
stress_long_5  large  116      150      297,305      33, 38, 276,487  pass
stress_long_6  large  110      145      276,306      22, 56, 257,218  pass
stress_long_7  large  123      116      280,144      32, 39, 263,439  pass
=============  =====  =======  =======  ===========  ===============  ======

Earlier runs failed ``stress_2`` and ``stress_3`` of the large build and the
long seeds 4 and 7 on one case. An aborted job whose HARQ-out write requests
were already accepted can complete those bursts with every strobe off, and its
record then has harq_partial set although no byte of the buffer changed. The
interface specification allows this, and the testbench judges the flag by the
HARQ-out bursts it saw on the bus. These seeds pass, and none of them is
listed in ``dv/known_failures.txt``.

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
``ring_sizes_long`` fills, drains and wraps the rings of 256 to 4,096 entries
as ``ring_sizes`` does the smaller ones, about 16,000 INVALID descriptors in
all. ``decode_large_e`` decodes a K = 40 and a K = 6,144 block from the largest
E.

Duo-binary top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The mode's top-level tests are part of the CI list of both builds, and
``make -C dv/tb db BUILD=large`` (or ``small``) runs them alone. The
testbench expects the mode as the block builds it, so the model validates
code = 1 descriptors by the rules of the mode and computes their results.
Together they take about 90 s of simulation in the large build and 35 s in the
small one, and the longest is ``db_encode_every_n`` (44 s and 12 s), so none
of them went to the long list.

The ARP parameters are those of the standard where it has the size (N = 48,
212, 752 and 864), of IEEE 802.16 for N = 24 and 2,400, and chosen to pass
rule 16 for N = 2,368 and 2,384 (P0 = 53 and 19). Lanes and windows follow
from N and the build:

=====  ===========================  ===========================
N      large build (P, M, L)        small build (P, M, L)
=====  ===========================  ===========================
24     1, 24, 24                    1, 24, 24
48     3, 16, 16                    3, 16, 16
212    1, 212, 20                   1, 212, 20
752    4, 188, 28                   4, 188, 28
864    12, 72, 24                   4, 216, 24
2,368  16, 148, 20                  4, 592, 16
2,384  4, 596, 20                   4, 596, 20
2,400  15, 160, 16                  4, 600, 24
=====  ===========================  ===========================

=====================  ===============================================================
test                   purpose
=====================  ===============================================================
db_decode_sizes        N = 24, 48 (P0 = 13, P1 = 24, P2 = 0, P3 = 24), 212, 752,
                       864, 2,368, 2,384 and 2,400, each in Log-MAP and in Max-Log-MAP
                       with scale 0.75, the seven standard rates taken in turn
db_decode_rates        every standard rate in both algorithms at N = 752 and at
                       N = 212 on one lane, and patterns of period 16, 3, 5 and 7
db_decode_stop         CRC stops with each polynomial over the 2N decisions, the
                       stability and either rules, it_min, and a CRC that never passes
db_validation          every rule of the mode with its reason (N = 28, 56, 2,380 and
                       2,404 among them), the reserved bits the mode leaves, and
                       accepted edge cases such as N = 36 with P0 = 2 and
                       (P1, P2, P3) = (1, 2, 3), while (1, 2, 2) and (0, 0, 0) with
                       the same P0 are rejected by rule 16
db_validation_order    neighbouring rules of the mode's order broken together, N and
                       P0 across the 13-bit field, and the decode fields that an
                       encode job ignores
db_reconfig            LTE and duo-binary blocks alternating, changing code, size,
                       interleaver, algorithm and P at every boundary, with no idle
                       gap above 64 cycles with the next block ready, then two
                       N = 2,400 blocks around two short ones with at most 64 idle
                       cycles spent waiting for a load
db_abort               abort of a duo-binary job active in mid half-iteration, in a
                       shadow slot, active with a duo-binary block of another queue
                       in shadow, in rate recovery and while retiring, and of
                       duo-binary encode jobs right after acceptance, with their
                       output complete and in mid output
db_flush               flush of nine duo-binary descriptors into a two-slot completion
                       ring while another queue runs both codes, and flush of the
                       queue that owns the array in mid half-iteration
db_fence               one N = 2,400 block unfenced, fenced in mid half-iteration and
                       on one engine, and a fence lifted in mid half-iteration, with
                       blocks of another queue beside
db_encode              encode jobs of every size and rate, edge patterns, N of every
                       residue mod 7 from 1 to 6, LTE encode jobs between them, and
                       INVALID encode records
db_encode_every_n      one encode job for every N from 24 to 2,400 that rule 14
                       accepts, with ARP parameters drawn until rule 16 holds and the
                       rates in turn, so a wrong circulation state for any N mod 7
                       shows in the coded bits
db_encode_loopback     encode output through an AWGN channel into decode jobs of the
                       same block, which must pass their CRC with the same bits
db_qstat               QSTAT_BITS read against 2N summed by hand for OK decode
                       records (a CRC failure among them), with encode, INVALID and
                       ABORTED records of the mode adding nothing, and after a clear
db_dma_errors          SLVERR and DECERR on the LLR read, output write, encoder
                       input read and encoder output write of duo-binary jobs, with
                       the decode results of a failed output write from the model
db_throughput_864      back-to-back N = 864 blocks at six iterations, bits per clock
                       printed, and the half-iteration against M + L + 14
db_throughput_2400     the same for N = 2,400
=====================  ===============================================================

Every completion, output buffer and QSTAT count is compared with the model as
in the rest of the CI list, and aborts and flushes follow the same rules, with
the retiring allowance taken over 2N decisions. The throughput tests measure
the half-iteration at the top from PERF_BUSY alone. They run three blocks at
three iterations and three at six, each block alone and waited for, and take
the difference in busy cycles per block over the six extra half-iterations, so
the block's fill and drain drop out. An earlier version took both figures from
back-to-back streams with the clear after the first record. Its result for
N = 864 moved by up to 20 cycles with the iteration counts chosen, because the
clear cut a block and a block's busy cycles in a stream also depend on its
neighbours (the retiring block ahead and the next block's load). Bits per
clock still come from a back-to-back stream at six iterations, counted from
its first record.

The first run on the wired mode decoded and encoded every block bit-exact in
both builds. Its only failures were the end-of-test QSTAT checks, because the
block added N instead of 2N to QSTAT_BITS for a duo-binary decode
(``db_qstat`` read 3,176 where the rule gives 6,352). With that fixed, both
builds pass all 16 tests, and the whole CI list passes (100 tests in each
build). The figures below come from that run.

=======================================================  ==========  ==========  ============
figure                                                   large       small       target
=======================================================  ==========  ==========  ============
half-iteration, N = 864 (cycles)                         109.0       253.0       110 and 254
half-iteration, N = 2,400 (cycles)                       189.0       637.0       190 and 638
bits a clock, N = 864, six iterations, back to back      1.285       0.564       reported
bits a clock, N = 2,400, six iterations, back to back    2.109       0.628       reported
``db_reconfig``, idle-ready cycles per block boundary    1.1         1.1         64
``db_reconfig``, PERF_IDLE_MAX (cycles)                  1           1           64
``db_reconfig`` pair, idle cycles waiting for a load     0           0           64
=======================================================  ==========  ==========  ============

The targets of the half-iteration are M + L + 14 for each build, so 72 + 24
+ 14 and 216 + 24 + 14 for N = 864, and 160 + 16 + 14 and 600 + 24 + 14 for
N = 2,400. A trial run of the small build gave the same half-iterations from
blocks at one and two iterations as from three and six.

Packing top-level tests
~~~~~~~~~~~~~~~~~~~~~~~

These tests decode several small blocks at once on engine groups and are in
the CI list of both builds. A size that packs in one build may take the whole
array in the other, so most lines give a value per build (``k=large:128,small:64``).
K = 128 (P = 4) takes a group of four engines in the large build, and K = 64
(P = 2) a group of two in the small one. K = 536 (P = 4, M = 134) and K = 104
(P = 2, M = 52) are the long packed LTE blocks, and N = 212 (P = 1) is a long
packed duo-binary block in both builds. Every record, output and iteration
count is checked against the model as in the rest of the list, so a test
that only checks results passes on a design that runs one block at a time.
Where a finding needs blocks at once, the test also fails without packing.
It reads PERF_RUNNING_MAX, compares PERF_BUSY with that of the same blocks run
one at a time, or checks that a long packed block is still outstanding when
the blocks behind it have completed.

=================  =======  ========================================================
test               finding  purpose
=================  =======  ========================================================
pack_decisions     K1       four small blocks of different data and stop rules (none,
                            CRC, stability, either) once one at a time and once
                            together, PERF_BUSY of the second run at most 0.85 of
                            the first and PERF_RUNNING_MAX 4 (2 in the small build),
                            then K = 1,544, which the region cap puts on
                            the whole array, between small blocks of other queues
pack_fence_rank    K2       a fence of one engine of a running packed block in mid
                            half-iteration, then a block on every queue, the last of
                            them committing into the group with the fenced engine
pack_fence_commit  L4       engines 0, 1, 4 and 5 unfenced (0 and 2), a K = 128 block
                            (K = 64) and a K = 40 block posted together, so the second
                            commits beside an open window of the first; then the
                            fence written while the first block runs, and a fence
                            clear that starts a waiting block at once
pack_fence_sweep   L4       fifteen fence masks (every usable one in the small build,
                            masks that fence one to three engines of each group at
                            different positions and whole groups in the large one),
                            each set while idle, with bursts of small blocks over
                            several queues, late commits beside a running block and
                            fence writes while blocks run and wait; written by
                            ``dv/tests/pack_fence_sweep.py``
pack_throughput    K3       back-to-back K = 128 blocks (K = 64 in the small build)
                            from every queue at rate 1/3 and six iterations behind
                            the 100-cycle memory, at least 0.7 bits a clock (0.18),
                            PERF_IDLE_MAX at most 64 and PERF_RUNNING_MAX 4 (2)
pack_skip          K4       a K = 6,144 job failed by SLVERR, and one aborted after
                            rate recovery, behind a long N = 212 block. The small
                            blocks behind them complete while the N = 212 block is
                            still outstanding
pack_reconfig      K5       K = 1,544, K = 6,144 and then small blocks, with packed
                            and whole-array blocks of both codes alternating behind
                            the 100-cycle memory, PERF_IDLE_MAX at most 64, at
                            most 64 idle-ready cycles a block boundary, and drain
                            waits counted in PERF_DRAIN_WAIT
pack_fence_keep    K7       FENCE_SET 5 acknowledged, then FENCE_SET 4, 6 and 7 while
                            the block in engines 4 to 7 runs (3, then 2 in the small
                            build). The acknowledge of 4, 6 and 7 must wait for the
                            block's end, and a later block decodes elsewhere
pack_mixed         all      ``mix seed=1 blocks=60``: whole-array and packed blocks of
                            both codes in turn, each kind walking its sizes from the
                            smallest to the largest, over every queue, with random
                            fences, aborts and flushes, at least three ABORTED and
                            three FLUSHED records
pack_mixed_2 to    all      the same on seeds 2 to 6, with 80 blocks on seed 4
pack_mixed_6
=================  =======  ========================================================

The small build's ``pack_mixed`` once ran without end. The cause was in the
testbench: a flush ended in its model only at a later submission or stop of
the queue, so once every queue had been flushed with nothing pending, the mix
found no queue that took a descriptor while the design sat idle with every
ring drained. The mix now settles finished flushes first, and every wait of
the testbench ends in the cycle watchdog. ``flush_all_resume`` holds that
state on purpose. The six mix cases of the CI list gave these figures, the
cycles from ``make -C dv/tb ci`` and the CPU time of each case alone from
``make -C dv/tb run TESTS=NAME``:

============  =====  =======  =======  =======  ========
test          build  aborted  flushed  cycles   CPU time
============  =====  =======  =======  =======  ========
pack_mixed    large  7        17       53,613   7.5 s
pack_mixed_2  large  10       16       80,951   10.7 s
pack_mixed_3  large  6        14       63,189   10.5 s
pack_mixed_4  large  9        14       99,280   13.5 s
pack_mixed_5  large  7        21       45,269   6.7 s
pack_mixed_6  large  6        7        68,750   10.1 s
pack_mixed    small  14       19       85,775   3.4 s
pack_mixed_2  small  16       18       87,494   3.3 s
pack_mixed_3  small  9        27       74,454   2.9 s
pack_mixed_4  small  23       40       74,833   3.0 s
pack_mixed_5  small  12       3        121,430  4.5 s
pack_mixed_6  small  6        16       82,985   3.0 s
============  =====  =======  =======  =======  ========

Together with ``flush_all_resume`` (1.2 s and 0.2 s) they add 60 s of one
core to the large build's CI list and 20 s to the small one's. With them the
CI list took 5 min 10 s of CPU time in the large build and 2 min 14 s in the
small one (``make -C dv/tb ci``, on a shared machine where the wall times were
6 min 55 s and 3 min 48 s). Every mix case passes in both builds.

At 60 blocks seed 4 reached only two ABORTED records in the small build, so
``pack_mixed_4`` runs 80 blocks. The long list adds ``pack_mixed_long``, seed 7
over 400 blocks with at least 20 ABORTED and 20 FLUSHED records. It passed in
356,950 cycles (52 s of CPU time) in the large build and 421,437 cycles (16 s)
in the small one (``make -C dv/tb run TESTS=pack_mixed_long``).

K6's group rule is checked in the context unit bench over every legal K and
N of both builds, and K8 in the decoder bench. The existing ``throughput``,
``reconfig``, ``db_reconfig`` and ``db_throughput_*`` tests keep their targets
unchanged.

Mutants
-------

One-line faults are drawn into ``dv/mutants/mutants.tsv`` for every unit with
a bench of its own, half of each share on control lines. The first draws put
six rows in the SISO engine, four each in the register file, the DMA master,
the context unit and rate recovery, six in the decoder core, two in the code
block buffer and four in the encoder, with three replacements for rows that
slang rejects. A later draw added three rows for the flush controller, three
for the retire unit, two for each of the six encoder stages, and three each
on the abort paths of rate recovery and iteration control, restricted to
lines that mention abort. The rewritten statistics and PERF counters got
three and two rows after they reached main. M67 was chosen rather than drawn, on the
SQ_TAIL check of the ring unit, because no drawn row had made the queues
checker's ``a_accept_nonempty`` fire. M36 was drawn on a line that went away
when bit selection moved to the generated row table of its low ports, and it
was rewritten by hand to make the same fault on the table (port 1 two rows
deeper). M51 only moved to its line's new number. Rows M68 to M92 were drawn
with seed 7 over the units that the duo-binary mode changed: 6 in the
decoder, boundary store and iteration control (4 of them on the mode's lines),
4 in the SISO's duo-binary datapath, 3 on the ARP lines of the address unit,
3 in rate recovery's duo-binary files, 4 in the context unit's duo-binary
checks and 5 in the encoder. The decoder bench did not decode duo-binary
blocks when they were drawn, so the 4 decoder rows on the mode's lines name
the small build's duo-binary top-level tests.

``make mutants`` applies each row of the first draws (M01 to M37, which hold
the 30 faults spread over every unit) and of the duo-binary rows that name a
unit bench (M72 to M92) to a copy of the tree and runs the named suite, which
stops at its first failure. The other later draws run in ``make
mutants-long`` outside CI, because the whole table with its miters would push
CI past its time budget on two cores. A row that names the duo-binary
top-level tests alone (``make -C dv/tb db``) is judged against the product's
own run of them and is killed only by a failure line that the product does
not print, because nothing else keeps that run passing. A slang failure counts as not
built, and an assertion, a failing test or a stopped simulation counts as a
kill, which includes the cycle watchdog of a bench. A survivor needs a new
test that kills it or a proof that it is equivalent to the design. At
most two survivors are waived, and the runner counts a waiver only when the
row's script in ``formal/equiv`` proves equivalence. A survivor with neither
is listed in ``dv/known_failures.txt``.

The table below counts rows M01 to M67 from one ``make mutants-long`` run on
the RTL of release 1.0 (``MUTANT_JOBS=3``, 17 minutes on a shared
eight-core machine), and rows M68 to M92 from their runs on this tree.
``make mutants`` then ran the CI part (M01 to M37 and M72 to M92) on this
tree with ``MUTANT_JOBS=3``, beside other builds and without ccache, in 18.3
minutes: 46 killed, M05 waived, 5 listed survivors (M20, M36, M77, M78, M90),
4 not built and 2 with their line gone. M19 had lost its line since the
release, when the boundary store moved to a denser bank layout. M67 is killed by ``a_accept_nonempty`` in
``reg_doorbell`` of the small build's top-level suite, and the mutant table's
own document gives the case. M56 keeps the back stage of rate recovery busy after an error or an abort, so
the rate recovery bench now ends a run after 100,000 cycles without a
finished job to turn such a hang into a failure.

==========  =====  ======  =========  ======  ========  ====
rows        total  killed  not built  waived  survived  gone
==========  =====  ======  =========  ======  ========  ====
M01 to M37  37     30      3          1       2         1
M38 to M61  24     21      1          1       1         0
M62 to M66  5      5       0          0       0         0
M67         1      1       0          0       0         0
M68 to M92  25     21      1          0       3         0
==========  =====  ======  =========  ======  ========  ====

The M68 to M92 row counts come from their own run and the rerun of their
survivors after a merge, and the mutant table's own document gives every row.
Three of them stay listed in ``dv/known_failures.txt``. M77 and M90 run a loop
one index past the end of an array, which changes nothing, and eqy proves
both equivalent. M78 lets the ARP registers of the address unit load in LTE
mode. A miter of the unit proves it equivalent with the ARP outputs compared
only once a walk has started with an init or a load, which is how the
decoder and the encoder use them.
M72 (``valid_s1`` of the decoder's read pipeline reset to one) survived the
decoder bench, and the bench's new ``reset_mid_block`` case kills it. That
case resets the decoder 0 to 63 cycles after a block's commit and decodes a
second block against the model after each reset.

The two waivers carry eqy proofs with the ``sby`` strategy. M05 (the
extrinsic saturation compare made ``>=``) was proved on ``mct_llr_ext`` in 209
partitions, and M49 (the held-row loop of encoder staging run over stream 2,
whose held row nothing reads) on ``mct_enc_staging`` in 177 partitions.
Together they take about 7 minutes of process time. The ``sat`` strategy is
not used, because it passed a flop whose reset value differs between gold
and gate.

The three other survivors are reasoned equivalent to the design. The waiver
cap is reached, so they stay listed in ``dv/known_failures.txt``, each with a
sequential miter in ``formal/equiv`` that ``make mutants-long`` runs after
the row's test (CI's ``make mutants`` leaves the miters out). A miter runs
product and mutant side by side from reset on the same inputs, compares their
outputs and is proved by k-induction. All three miters passed on the RTL
of release 1.0. On this tree the M51 miter passed again and the M36 miter
hit the runner's 30-minute limit in its induction step, beside other builds.
The M36 and M51 miters only finished after bit selection moved to the
generated row table of the low ports. Before that the M36 induction step timed out after
30 minutes and the M51 miter did not finish. The times are listed in the
Miters section of the mutant table's own document.

- M20 sets the reset value of ``stop_q`` in iteration control to 1. The flag
  reaches only the sequencer's abort input, which changes nothing but the
  ``final_window`` bit of the issue bus while the sequencer is idle, and the
  first committed block clears it. The decoder samples the issue bus only
  with ``issue_valid``, so the miter compares it only then. The post unit and
  the hard-decision store are cut out. Both sides read the same free outputs
  of each, and the miter asserts that their inputs match, which stands for
  one shared copy. The helper invariants say that every register matches
  except ``stop_q``, which may differ only while control and sequencer are
  idle. It is proved for 4 lanes with a 128-bit bus and for 16 lanes with a
  256-bit bus.
- M36 builds low column port 1 of bit selection two rows past its bound in
  the row table, so selection can read row 63 of v0 and row 31 of v1 and v2
  through it. M51 drives the parity rows that no low port reaches to one
  instead of zero. The proof ``enc_low_bound`` of ``make formal`` shows that
  no walk takes a row of port p at or past its bound, so M36 changes nothing,
  and selection masks the rows past the bound with a constant, so M51 changes
  nothing either. The miter holds the matrices and bit selection with a
  128-bit beat, since the beat width only sizes the packer. Its helper
  invariant is that of the walk: the row stays below R and port p starts p·R
  minus the row into the window, saturated like the product. It assumes that
  a walk starts at a row below R, and a second task proves that
  ``mct_enc_setup`` gives such a row for every K and Ncb that validation
  admits. The sides share their registers through ``share_state.py``, which
  asserts that both compute the same next values, because the solver did not
  finish the plain miter in 20 minutes.

No legal stimulus reaches any of the three.

Formal proofs
-------------

``make formal`` proves properties of the small units, and of the block
bookkeeping of iteration control, that the top-level tests reach only by
chance: order, nothing lost or duplicated, exclusive grants and progress
within a bound. Each harness in ``formal/`` instantiates
one unit at a small size and turns free inputs into legal stimulus by masking
(no pop when empty, no write beyond the client's share, commands only inside
the lane), so the only assumption is reset in the first cycle (the two
encoder harnesses below are the exception). Data carried
through a buffer is a sequence number, which is enough because the buffers
never look at their data. Yosys takes an assertion of one expression, so every
property is written twice in its harness: once in that form for SymbiYosys,
and once as concurrent SVA that a Verilator build drives with random stimulus
for 200,000 cycles. ``formal/proofs.txt`` lists the proofs, and the target
prints one line per proof and per simulation and ends with ``N passed, N
failed``. A failed, undecided or timed-out proof (15 minutes) fails the
target, and so do a proof whose model holds no assertion and a proof name on
the command line that is not in the list. A proof or simulation listed in
``dv/known_failures.txt`` as ``formal/NAME`` or ``formal/sim_NAME`` is printed
as known failing and does not fail the target when it fails with a
counterexample or an assertion. An undecided proof or a broken build always
fails it.

The table gives the results and run times of each proof, measured on its
own with the machine shared with other builds. A run of the whole target
with the 24 proofs before the two encoder proofs and their 24 Verilator runs,
four at a time (``JOBS=4``), passed all 48 in 7.6 minutes. A run with all 26
proofs and 26 Verilator runs two at a time (``JOBS=2``) on two cores of a
loaded machine passed all 52 in 16.3 minutes, and ``enc_low_bound`` took
421 s of it. The last run, on a fresh clone with ``JOBS=3`` on four cores,
passed all 52 in 9.5 minutes. After it the two encoder harnesses moved
their job arithmetic (k0, its wrap, region and index, the K rule and the
blocks relation) into a small package, ``mct_fv_walk_pkg``, and both proofs
and their simulations passed again on their own (the table gives those
times).

The whole target then ran once more with the two ARP proofs of the address
unit in it, 28 proofs and 28 Verilator runs with ``JOBS=3``, on an eight-core
machine whose one-minute load stayed between 17.8 and 22.1 from other builds.
It took 13.8 minutes (829 s) and passed 55 of the 56. Both ARP proofs passed
unbounded with abc pdr (``arp_agu_n24`` in 43 s and ``arp_agu_n64`` in 25 s),
and so did their simulations. ``dma_read_credits`` ended in ERROR before any
solving, because Yosys defines ``SYNTHESIS``, so the RAM wrapper puts two
client buffers of the read engine into register file macros, and the harness
did not read their models. With ``dv/gls/mct_macro_models.sv`` added to its files,
the proof passed alone by k-induction at depth 2 in 95 s and its simulation
passed too. The whole target then ran again with ``JOBS=3`` (one-minute load
11.6 to 18.3) and passed all 56 in 7.6 minutes (457 s), with
``dma_read_credits`` in 85 s, ``enc_low_bound`` in 213 s and the ARP proofs
in 32 s and 23 s. Its Verilator runs reused the builds of the run before.
On the current tree, a fresh clone held to two cores with ``JOBS=2`` (so its
Verilator runs built from nothing) passed all 56 in 10.0 minutes (602 s).
With the six iteration control proofs the target holds 37 proofs and 33
Verilator runs, and ``make formal JOBS=3`` passed all 70 in 10.2 minutes
(612 s) on the eight-core machine, whose one-minute load from other builds
was 12 at its start and 14 at its end. The two Verilator runs of the
iteration control harness (``sim_iter_ctrl_groups`` and
``sim_iter_ctrl_groups_16``, each checking the assertions of all three
proofs of its size) were built again after the harness changed, and the
other Verilator runs reused the builds of an earlier run. The iteration control rows of the table come
from this run.

========================  ==============================================  ==============  ====================  ======  =====
module                    properties                                      size            proof                 result  time
========================  ==============================================  ==============  ====================  ======  =====
``mct_fifo``              every pop returns the oldest entry, occupancy   depth 3         abc pdr, unbounded    pass    2 s
                          equals pushes minus pops, never full and
                          empty together, count at most the depth
``mct_fifo``              the same                                        depth 4         abc pdr, unbounded    pass    6 s
``mct_dma_rr_arb``        grant only to a requester, one grant at most,   3 requesters    abc pdr, unbounded    pass    1 s
                          a grant whenever there is a request, the last
                          winner has the lowest priority, a waiting
                          requester is passed over at most
                          (requesters - 1) times
``mct_dma_rr_arb``        the same                                        4 requesters    abc pdr, unbounded    pass    1 s
``mct_dma_splitter``      burst length 1 to 16, no burst crosses a 4 KB   32-byte beat    k-induction, depth 8  pass    3 s
                          page, bursts continue the request in address
                          order and end on its last beat with the last
                          flag, idle exactly when nothing is owed,
                          output held while not ready, at most one
                          bubble cycle
``mct_dma_splitter``      the same                                        16-byte beat    k-induction, depth 8  pass    3 s
``mct_dma_rd_buffer``     beats leave in write order, nothing lost or     3 words         abc pdr, unbounded    pass    11 s
                          duplicated, valid only with data held, empty
                          exactly when nothing is held, a held beat is
                          offered within two cycles
``mct_dma_rd_buffer``     the same                                        4 words         abc pdr, unbounded    pass    10 s
``mct_regs_wrr``          accepts only a queue that was eligible, at      3 queues        abc pdr, unbounded    pass    33 s
                          most weight acceptances in a row while
                          another queue is eligible, at most five
                          cycles without an acceptance while a queue is
                          eligible, a queue that stays eligible is
                          passed over at most 15 (queues - 1) times
``mct_regs_wrr``          the same                                        4 queues        abc pdr, unbounded    pass    107 s
``mct_qpp_agu``           row and sub-block index of both steps of        K 120, P 3      abc pdr, unbounded    pass    87 s
                          every lane equal pi, for any order of init,
                          forward, backward and load inside the lane,
                          distinct sub-blocks across the lanes, a
                          forward followed by a backward restores the
                          state
``mct_qpp_agu``           the same                                        K 104, P 2      abc pdr, unbounded    pass    228 s
``mct_qpp_agu`` (ARP)     row, sub-block index and couple parity of       N 24, P 1       abc pdr, unbounded    pass    81 s
                          every lane equal the ARP formula, for any
                          order of init, forward, backward and load
                          inside the lane, distinct sub-blocks across
                          the lanes, a forward followed by a backward
                          restores the state, a pass of forward
                          commands from init visits every couple
                          exactly once
``mct_qpp_agu`` (ARP)     the same                                        N 64, P 4       abc pdr, unbounded    pass    61 s
``mct_dma_slice``         beats leave in order, nothing lost or           4-bit data      abc pdr, unbounded    pass    1 s
                          duplicated, valid exactly when data is held,
                          at most two entries, output held while not
                          ready, input ready except after a stalled
                          cycle
``mct_dma_read``          every client's credit at most its share,        32-bit bus      k-induction, depth 2  pass    255 s
                          credit plus beats granted and not yet taken
                          equals the share
``mct_regs_ring``         SQ_TAIL, CQ_HEAD, the sizes and the completion  2 queues,       abc pdr, unbounded    pass    471 s
                          indices equal a wrap-bit reference, doorbells   rings of 1 to
                          and ring moves refused exactly by the           4 entries
                          interface rules, a refused write changes no
                          field, a free slot exactly when fewer than
                          size slots are reserved past CQ_HEAD (so an
                          empty and a full ring differ), slots written
                          and jobs in flight match, no ring holds more
                          than its size
``mct_regs_ring``         the same                                        1 queue, rings  abc pdr, unbounded    pass    227 s
                                                                          of 1 to 8
``mct_regs_ring``         the same, with acceptances only in the cycle    1 queue, rings  abc pdr, unbounded    pass    74 s
                          of a doorbell of their queue                    of 1 to 4
``mct_regs_ring``         the same, with half of the doorbells moving     1 queue, rings  abc pdr, unbounded    pass    75 s
                          their index back by one or two, or writing      of 1 to 4
                          CQ_HEAD as CQ_TAIL + size
``mct_regs_flush``        flush busy rises only on a flush command and    2 queues, SQ    abc pdr, unbounded    pass    3 s
                          pauses the queue, a flush ends only with        ring of 2, 2
                          SQ_HEAD equal to SQ_TAIL, every slot written    CQ slots
                          and no doorbell moving SQ_TAIL in that cycle,
                          and it ends in the next cycle once these hold
                          without a SQ_TAIL access, flush acceptances
                          only with a descriptor and a free slot, pause
                          and resume pending equal a reference, abort
                          pulses only outside a flush
``mct_regs_flush``        the same                                        1 queue, SQ     abc pdr, unbounded    pass    2 s
                                                                          ring of 4, 3
                                                                          CQ slots
``mct_perm_net``          with the decoder's bank layout, in gather and   S 4, P 1 to 4   k-induction, depth 3  pass    2 s
                          scatter mode: every active engine reaches
                          bank (r + b) mod S of its sub-block b and
                          takes or leaves exactly its own value, no two
                          engines share a bank, a port without a
                          lane stays invalid, data held while invalid
``mct_perm_net``          the same                                        S 8, P 1 to 8   k-induction, depth 3  pass    10 s
``mct_lane_net``          gather and scatter over random engine groups,   N 4, 2          k-induction, depth 3  pass    2 s
                          fence masks and shifts: every unfenced engine   segments
                          reaches slot B + (rank + shift) mod G of its
                          group and takes or leaves exactly that slot's
                          value, a fenced engine or empty slot stays
                          invalid
``mct_lane_net``          the same                                        N 8, 4          k-induction, depth 3  pass    5 s
                                                                          segments
``mct_lane_net``          the same                                        N 16, 4         k-induction, depth 3  pass    170 s
                                                                          segments
``mct_desc_ctx_retire``   records of one queue leave in acceptance        2 queues        k-induction, depth 5  pass    30 s
                          order, FLUSHED records follow the queue's
                          accepted jobs with consecutive ring slots and
                          carry only their slot, a job table or
                          encoder slot is read only while its
                          completion is owed, empty exactly when
                          nothing is owed, record held while not ready,
                          a record without a job carries CODE_LTE
``mct_desc_ctx_retire``   the same                                        3 queues        k-induction, depth 5  pass    42 s
``mct_enc_setup``         the walk start is k0 = R·(2·ceil(Ncb/8R)·rv +   every legal     k-induction, depth 3  pass    26 s
                          2) wrapped once below Ncb, split into region,   job
                          column slot, row below R and half, with R, Kπ
                          and Ncb of the job
``mct_enc_select``        low port p takes no row at or past its bound    128-bit beat,   k-induction, depth 2  pass    307 s
                          in the row table, in windows of v0 and of v1    every legal
                          and v2                                          job
``mct_iter_ctrl``         no segment owned by two running blocks, every   S 4, two        abc pdr, unbounded    pass    20 s
                          running block in an aligned group of its size   segments
                          inside the array, segment owners as reported,
                          a commit onto exactly one context (none for a
                          skipped block) that leads a free group of the
                          head slot's size with an unfenced engine and
                          the most unfenced engines, the committed block
                          holding its slot and size
``mct_iter_ctrl``         regions released in commit order, exactly when  S 4, two        k-induction, depth 8  pass    43 s
                          the oldest unreleased block has ended, with     segments
                          the size recorded at its commit, at most eight
                          unreleased
``mct_iter_ctrl``         every block owed a report in exactly one        S 4, two        k-induction, depth 8  pass    31 s
                          place (a context, the post unit's job queue     segments
                          or job register, or the queue of written
                          blocks), every result for a committed slot
                          that has not reported
``mct_iter_ctrl``         the group properties                            S 16, four      abc pdr, unbounded    pass    50 s
                                                                          segments
``mct_iter_ctrl``         the release properties                          S 16, four      k-induction, depth 8  pass    166 s
                                                                          segments
``mct_iter_ctrl``         the report properties                           S 16, four      k-induction, depth 8  pass    89 s
                                                                          segments
========================  ==============================================  ==============  ====================  ======  =====

The splitter proof reads four internal registers in helper assertions, so
that induction closes. The read engine proof does the same on a larger scale.
Its helpers say that every beat a client is owed sits in exactly one place (an
AR slice entry, a burst the memory model still answers, the R capture
register or the client's buffer), that the buffer's output stage never holds
more than three beats, that a splitter offers only bursts of 1 to 16 beats,
and that the memory model's beat count stays inside its head burst. With these
the credit properties close by induction over one step, so they hold in every
reachable state. The memory model answers bursts in address order and does
not interleave IDs. Only ``bitwuzla`` finished this proof (4 to 8 minutes on
the shared machine), while ``yices`` was still solving after 20 minutes. The QPP
unit is proved for two interleaved configurations and not for natural order,
and so is its ARP mode. The ARP harness lets a pass started with one stimulus
bit run straight to the lane end, so that the random simulation also
completes whole passes and checks that every couple is visited once.
The read engine, network and retire rows come from one run of those five
proofs with ``scripts/run_formal.py`` and their names, two at a time, in which
their five simulations passed too.

The network harness instantiates one gather and one scatter network, as the
decoder's read and write paths use them. Each cycle it draws P, a row r and a
sub-block for every engine, takes the engine's select as (r + b) mod S, and
fences engines at random. The sub-blocks come from swapping every entry of the
identity with any other, which reaches every assignment of sub-blocks to
engines. A bank holds the value of the sub-block that the layout places there,
so a gather that reads the wrong bank, or a scatter that writes one, returns
the wrong value. S must be a power of two, and the proofs cover S = 4 and 8.

The lane network harness checks the boundary store's networks the same way.
Each cycle it draws a fence mask, slot valids and a partition of the segments
into aligned groups, taking at every group start the largest aligned size up
to the one requested there. Every segment of a group gets the shift drawn at
its start, with random bits above log2(G) that the network must ignore. The
reference counts the unfenced engines of the group below each engine and puts
the engine in slot B + (rank + shift) mod G. The values are the position
indices mixed with a common random word, so a value that comes from the wrong
position is seen. The three sizes are the small build (4 engines, 2
segments), a smaller segment (8 engines, 4 segments) and the large build (16
engines, 4 segments). Removing the per-group reset of the fenced count, or one
wrap select of the gather, makes the proof fail with a counterexample and the
simulation fail within a few cycles.

The retire harness plays the queue manager and the job table. Every accepted
record carries a per-queue sequence number in its tag and the next slot of a
small submission ring in its sq_index, and a completion must match the oldest
owed record of its queue. The stimulus follows the acceptance rules: a job
table or encoder slot is reused only after its completion was taken, a refused
head needs ``error_room``, no job is accepted while FLUSHED records of its
queue are owed, and a queue owes at most four completions. A ring is resized
(1 to 8 entries) only while its queue owes nothing, and then restarts at slot
0. So FLUSHED runs wrap the ring at every size. The helper assertions tie
every order FIFO entry, refused head and FLUSHED count to the record it stands
for. Without them ``abc pdr`` proved three of the five properties and was
still working on order and emptiness after 17 minutes. With them
``bitwuzla`` closes the induction in under a minute and ``yices`` had not
finished after ten.

The iteration control harness drives ``mct_iter_ctrl`` the way the context
unit does, at the sizes of both builds (4 engines in two segments and 16
engines in four segments, so at most two or four blocks at once). Every
cycle it draws a new head shadow slot with any code, job table slot, group
size, P, M, K, iteration limits, stop rule and CRC type, and offers it only
if that job table slot has reported. The job table
gives a slot to a new job only after the decoder's result for it, and the
iteration control checker asserts the same rule in every top-level test. A
fresh head slot every cycle covers the held one of the context unit, and the
two group sizes beyond the array, which must never commit, are drawn as
well. Abort bits, the pipeline idle flags and the output handshakes are free,
the fence register can change in any cycle, and a write response comes only
while a request waits for one, which the iteration control checker also
asserts in every top-level test.

In the proofs, Yosys ``cutpoint`` replaces the outputs of both sequencers
(busy and done), of the decision reader (valid, last, changed and busy) and
of the CRC unit (ready and zero) with free values. Half-iterations, reads,
check verdicts and output words can then end at any time, which includes
every timing the real units produce, and the decision store, the CRC table
and the output data drop out of the model. None of the properties reads
data. The Verilator run keeps every unit and draws short, consistent blocks
(K = P·M, at most three iterations) so that the decision reader and the
output beats agree. With seed 1 in 200,000 cycles, the small size commits
664 blocks and 2,564 skipped blocks and runs two blocks at once in a third of
the cycles, and the large size commits 1,489 blocks and 1,869 skipped blocks
and runs two or more at once in two thirds of the cycles. A run fails if it
commits, skips, reports or packs no block.

The harness keeps its own record of every commit.

* Groups. It counts the running blocks (committed and not yet idle again)
  on every segment, and works out which aligned groups of the head slot's
  size are free and how many engines of each the fence register leaves.
  Between free groups with as many unfenced engines, the lowest lead wins,
  as in the RTL.
* Release order. It numbers the commits and stores with each the region
  size (floor((rows - 1)/G) + 1)·P. An entry has ended when its block posts
  its final job or report to the post unit, or at its commit for a skipped
  block. A release must come exactly when the oldest unreleased entry has
  ended, so every region is released once, in commit order and without
  delay. The proof takes the division as a shift, because G is a power of
  two, and the Verilator run divides.
* Reports. It keeps one owed bit per job table slot, set by the commit and
  cleared by the result, and looks for every owed block in the contexts, the
  post unit's job queue and job register, and the queue of written blocks.

These are safety properties. They show that no block is lost or reported
twice, that no result appears for a slot that owes none, and that a region
is released as soon as its turn comes. They do not show that a block ever
leaves its context, because that depends on the sequencer and the memory
system making progress, and the top-level tests cover that. The effective
fence masks of running blocks and the fence acknowledges stay outside these
proofs.

The group proof closes with ``abc pdr`` as it stands. Without helper
assertions, ``abc pdr`` had not finished the release proof after 15 minutes
nor the report proof after 29 (small size), so the harness adds helpers for
those two. The pointers of the post unit's job queue and queue of written
blocks agree with their counts.
The post unit holds no report past its first state and only a final job from
the output request on, and it has room for the block it writes out. A
retiring block's job carries the block's slot and is no check job. The order
table's head, tail, region sizes and done flags equal the reference entry by
entry, and every running block's order index is the latest entry of its
slot, still unreleased and not ended, and differs from that of every other
running block. Both proofs also assert the segment owner property, and the
release proof the report property, as helpers. With these, k-induction over
eight steps closes each of them in a few minutes with ``yices``. Eight
steps also let the base case reach a released region and a retired block. At
depth 4 it did not, and the two planted faults below then left the
induction undecided instead of giving a trace.

To check that these proofs can fail, we changed one line at a time in a
scratch copy of the RTL and ran the proof of both sizes and the Verilator run
of the small size on that copy. Every change made all three fail, and both
sizes failed the same assertions at the same step:

=================================================  =======================  =============
planted bug                                        proof fails in           simulation
                                                                            fails in
=================================================  =======================  =============
a group counts as free while a running block       ``iter_ctrl_groups``,    a_commit
owns one of its segments (``mct_iter_ctrl``)       a_commit, step 4
a region is released when any entry is done, not   ``iter_ctrl_release``,   a_release
only the oldest (``mct_iter_ctrl``)                a_release, step 4
a retiring block goes idle without waiting for     ``iter_ctrl_report``,    a_places
its post grant (``mct_iter_block``)                a_places, step 7
the post unit stays in its first state after a     ``iter_ctrl_report``,    a_places
report and reports it again (``mct_iter_post``)    a_places and
                                                   a_result, step 5
=================================================  =======================  =============

The proofs found no fault in the design.

The two encoder proofs are chained. ``enc_low_bound`` drives the real
``mct_enc_select`` with jobs whose walk start follows the k0 formula, and
``enc_setup_walk`` proves that ``mct_enc_setup`` gives exactly that start, so
together they cover every walk that setup can hand to selection. Unlike the
other harnesses, these two constrain their free inputs with assumptions. The
job must pass the K and Ncb rules of validation, and a few free values
(ceil(Ncb/8R), and the column slot and row of the start) must satisfy the
relations that define them, which avoids a divider in the model. Each of these
relations has exactly one solution, so it narrows nothing. The Verilator runs
compute the same values with a division. Three things stay outside the
proofs. The validation rules are assumed here and covered by the validation
tests. The copy of the setup result through the encoder's job table to
selection is a register copy and is not proved. The matrices are left out,
because the property is about which rows selection takes and not about their
data.

Selection alone does not close the induction, so the harness states the walk
invariant as helper assertions. The row stays below R, the offsets are p·R
minus the row, and n0 follows the column slot and row. Every window but the
last of a pass is 64 rows of v0 or 32 rows of v1 and v2, so the index of the
window start minus that of the pass start is a multiple of 64 or 32. For R of
2 or 3 a window of v0 ends at the column after port 16 instead, so every
window after the first of its pass starts at row 0. The pass starts at k0,
or at index 0 after a wrap or at the end of v0. With these the bound follows
in the same cycle, and
two steps of induction close in under five minutes. To check that the bound
can fail, the entry of port 16 in v0 was lowered from 3 to 2 in a scratch copy,
and a bounded run found the violation in step 3.

To check that the checks can fail, one property of every harness was broken
on purpose (and once the page limit was removed from a copy of the
splitter), and both the proof and the simulation failed each time. In those
runs Verilator 5.052 never reported a sequence over several cycles whose terms
were written inline (``(a && !b) [*2] |=> c``), while the same sequence over
named signals fired, so the harnesses name every term of such a sequence.
A failing ``abc pdr`` proof may end in ``ERROR`` rather than ``FAIL`` when
Yosys cannot turn its counterexample into a trace, and a trace can then be had
by running the same task with ``smtbmc``. The failing ring proofs below ended
in ``FAIL`` with a trace. The runner counts both as failures, but only
``FAIL`` can be excused by a known-failure entry.

For the networks and the retire unit the broken properties were a scatter
model shifted by one bank and a FLUSHED record expected one ring slot late.
Both proofs ended in ``FAIL`` with a trace. Yosys samples a clocked assertion
one cycle late, so the base case of a depth-N proof sees N - 1 cycles, and the
depths of 3 and 5 are chosen so that it reaches the first checked output (the
first completion leaves in cycle 3). The read engine proof keeps depth 2, the
least that closes, because it already takes minutes, so its base case sees
only the reset cycle. Two
broken copies were tried there, an owed count that misses the last beat of
every request and a balance one beat short for client 0. Both proofs ended in
``UNKNOWN`` and both simulations failed. A bounded run of the second copy
found the trace at step 2, while one of the first copy was still solving step
10 after ten minutes.

The ring harness drives ``mct_regs_ring`` the way the APB port does, with one
access every other cycle, any byte strobes and index values that are mostly
small. Its reference holds every index and size from the interface rules and
plays the context unit, which advances SQ_HEAD on acceptance and clears it on
a ring move. Like the queue manager, it accepts on a sample of the queue
state taken two cycles earlier, with no acceptance of that queue in between.
The sample must show an enabled or flushing queue, a descriptor and a free
completion slot. A record is written back only after it was taken. Sizes are
written as 0 to 2 (0 to 3 for one queue) or as the refused 13 to 15. The
reference takes a doorbell only when it moves its index forward within the
limits of the interface specification, with SQ_HEAD as an acceptance in the
same cycle leaves it. The four ring rows of the table come from one run of
those proofs and the two flush rows from another, both with
``scripts/run_formal.py`` and their names, two at a time, and all six
Verilator runs of those harnesses passed as well. The machine was busy with
other builds during the ring run. The two-queue ring proof took 92 s before
the harness accepted on a delayed sample and 471 s after. The runs of the
whole target given above came after that change.

The flush harness plays SQ_HEAD, SQ_TAIL and its doorbells under the SQ_TAIL
rule, a count of reserved completion slots, and the arbiter. The arbiter
decides a cycle ahead and leaves five quiet cycles after each acceptance, as
``mct_regs_wrr`` does. A resume written during a flush
must leave the queue paused until the flush ends and then clear the pause. A
pause write or a failed completion write cancels it. The interface document
does not say what a failed completion write does to a pending resume, and we
expect it to cancel it because the write must leave the queue paused.

The ring proofs found two faults, both now fixed in ``mct_regs_ring``.

* A doorbell in the cycle of an acceptance of its queue was checked against
  the indices before the acceptance. For example, with a ring of two entries,
  SQ_HEAD 0 and SQ_TAIL 1, an acceptance and a write of SQ_TAIL = 0 in the
  same cycle left SQ_HEAD at 1 and SQ_TAIL at 0 with no PSLVERR, and the ring
  then read as three descriptors. A CQ_HEAD write that moved the head back in
  the cycle of an acceptance could overfill the completion ring the same way.
* With every completion slot reserved and none written, a CQ_HEAD write of
  CQ_TAIL + size was taken. For example, with a ring of one entry, CQ_TAIL 0
  and one slot reserved, a write of CQ_HEAD = 1 got no PSLVERR. The ring then
  looked empty while a completion was still owed. The check compared the
  distance from the new head to CQ_TAIL with the ring size, and that distance
  cannot tell this head from one a full ring behind CQ_TAIL.

The first two ring proofs used to leave these cases out of their stimulus,
and they now include both. The proofs ``regs_ring_race`` and
``regs_ring_head`` steer the stimulus toward one case each, so that their
random simulations reach it too. We ran ``regs_ring_2x4``, ``regs_ring_race``
and ``regs_ring_head`` on a scratch copy with the ring unit from before the
fix, and all three proofs and all three simulations failed (every simulation
on ``a_refusal``). The regs unit bench has a directed case for each fault
(``doorbell_race`` and ``cq_head_full_ring``), and both expect PSLVERR.

Two more faults came from doorbells that moved an index back, which the
interface rules used to allow within limits.

* The queue manager accepts two cycles after it sampled the free completion
  slots. With a completion ring of two entries, CQ_HEAD 2, CQ_TAIL 2 and
  reservations at 3, a write of CQ_HEAD = 1 with its access cycle one or two
  cycles before the next acceptance was taken, and the acceptance then
  reserved a third slot. The checker of ``mct_regs_queues`` failed on
  ``a_accept_slot``.
* The context unit keeps a held head valid whatever SQ_TAIL does. With
  SQ_HEAD 0 and SQ_TAIL 1 and the head held, a write of SQ_TAIL = 0 was taken,
  and the held head would then be accepted, leaving SQ_HEAD 1 and SQ_TAIL 0.
  We found this by reading the code. Mutant M67 drops the forward-only rule
  again, and on the whole design ``reg_doorbell`` then accepts a held head
  with SQ_HEAD equal to SQ_TAIL and fails on ``a_accept_nonempty``.

The interface rules now let doorbells move forward only. The ring harness
accepts on the delayed sample as described above, and ``regs_ring_head``
steers half of the doorbells backward. On a scratch copy with the ring unit
from before this change, ``regs_ring_race`` and ``regs_ring_head`` failed on
``a_refusal``, because the reference follows the new rule. With the old rule
put back into the reference of that copy, so that ``a_refusal`` agreed with
the old unit, both proofs failed on ``a_occupancy`` (the race proof also on
``a_free``). The race simulation failed on ``a_occupancy`` and the head
simulation on ``a_free``.
The regs unit bench has a directed case for each fault
(``cq_head_back_before_accept`` and ``sq_tail_back_held_head``), both expect
PSLVERR, and on the old unit the first stopped the bench on
``a_accept_slot`` and the second failed on the missing PSLVERR.

To check that these proofs can fail, we planted one bug at a time in scratch
copies of the two units and ran the proof and the simulation of the first
configuration. Every bug made both fail:

=================================================  =====================  =============
planted bug                                        proof fails in         simulation
                                                                          fails in
=================================================  =====================  =============
ring indices lose the wrap bit (mask of size - 1)  a_indices, a_free      a_refusal
a SQ_TAIL doorbell that fills the ring is refused  a_refusal              a_refusal
a slot counts as free with size slots reserved     a_free, a_empty_full   a_free
a refused write still updates the register         a_clear                a_unchanged
a flush ends with completions still unwritten      a_end                  a_end
a resume during a flush takes effect at once       a_pause                a_pause
a flush ends in the cycle of a SQ_TAIL access      a_end                  a_end
=================================================  =====================  =============

Verilator 5.052 sampled nets declared inside a generate loop after the clock
edge when a concurrent assertion in the same loop read them, so a correct
property of the flush harness failed in simulation. The flush and ring
harnesses therefore keep every term of their simulation assertions at module
level.

Coverage
--------

``make coverage BUILD=large`` and ``make coverage BUILD=small`` build the
top-level testbench with Verilator line and user coverage, run the CI list of
``dv/tb`` with one coverage file per test, and merge the files with
``verilator_coverage``. Each build has its own folder under
``build/coverage``, so the two can run side by side. Verilator places a line
point on every block of statements and a branch point on every arm of an
``if``, a ``case`` and a conditional operator, and instances of a generate
loop share their points. The line and branch points of the bound checkers
are left out.

Entries in ``dv/coverage/exclusions.txt`` remove points by line, line range
or function, each with its reason, and an entry that matches no point fails
the target. The only exclusions are package functions that are called to
compute parameters and nothing else. Verilator folds those calls while
elaborating, so their bodies never run.

The target fails when line or branch coverage is below 90 %, when a CI test
left no coverage file, when the test run printed no summary line, or when a
cover point fails its check (see below). It writes the merged data, an
annotated copy of the sources, the list of points never hit and the count of
every cover point with the tests that hit it to ``build/coverage/<build>``.
A failing test is listed in the report but does not fail the target, because
its coverage file is still complete.

Build time
~~~~~~~~~~

Verilator used to put the coverage model of the large build into a few very
large functions, and their compile took most of the 41 minutes of the build.
The testbench build, and with it the coverage build, now splits the
generated code into files of about 20,000 statements and functions of about
2,000 (``--output-split`` and ``--output-split-cfuncs``) and compiles with
``-O1`` instead of ``-O2``, which took one of the largest generated files
from 93 to 51 seconds at the cost of slower tests. The coverage target
compiles with one job per core under ``nice``. Set ``COVERAGE_JOBS`` to use
fewer. Note that the simulator is rebuilt when a source or the testbench
Makefile changes, but not when only the coverage options change, so such a
change needs a removed ``build/coverage/<build>/sim``.

Results
~~~~~~~

The figures below were measured by ``make coverage BUILD=large`` and ``make
coverage BUILD=small`` on the tree with packed blocks and
``encode_abort_output``, with ``COVERAGE_JOBS=2`` while the machine was
shared with other jobs. All 114 tests of the CI list passed in both builds.
The large build took 7 minutes to build and 12 to run its tests, and the
small one 6 and 10. The large build reached 95.5 % (1485/1555) of lines
and 97.4 % (2367/2430) of branches, and the small build 95.7 % (1434/1499)
of lines and 97.6 % (2267/2322) of branches, the same as before the new
test. The table
gives each unit under the instance name the report prints. The large build
counts more decoder points than the small one, because its lane networks have
more stages and group sizes.

=======================  ===================  ===================  ===================  ===================
unit                     large line           large branch         small line           small branch
=======================  ===================  ===================  ===================  ===================
``mct_pkg``              38.5 % (5/13)        50.0 % (3/6)         38.5 % (5/13)        50.0 % (3/6)
``u_axi_dma``            90.0 % (63/70)       100.0 % (200/200)    90.0 % (63/70)       100.0 % (200/200)
``u_cb_buffer``          100.0 % (6/6)        100.0 % (18/18)      100.0 % (6/6)        100.0 % (18/18)
``u_decoder``            94.5 % (533/564)     96.0 % (831/866)     94.9 % (482/508)     96.4 % (731/758)
``u_desc_ctx``           97.7 % (210/215)     99.7 % (361/362)     97.7 % (210/215)     99.7 % (361/362)
``u_encoder``            95.4 % (248/260)     95.3 % (347/364)     95.4 % (248/260)     95.3 % (347/364)
``u_rate_recovery``      98.2 % (267/272)     98.8 % (423/428)     98.2 % (267/272)     98.8 % (423/428)
``u_regs_queues``        98.7 % (152/154)     98.9 % (182/184)     98.7 % (152/154)     98.9 % (182/184)
``u_reset_sync``         100.0 % (1/1)        100.0 % (2/2)        100.0 % (1/1)        100.0 % (2/2)
total                    95.5 % (1485/1555)   97.4 % (2367/2430)   95.7 % (1434/1499)   97.6 % (2267/2322)
=======================  ===================  ===================  ===================  ===================

The report made 209 checks in each build, and all of them passed, so both
targets pass. ``abort_encode_output`` counts an abort that reaches an encode
job after bit selection has finished it and before its output writes have.
The writes run while selection does, so this window is short, and the abort
of ``encode_abort`` at the 1,000-byte point lands in selection.
``encode_abort_output`` alone hits the point, 8 times in the large build and
6 in the small one. That is fewer than its jobs that completed OK with every
output burst sent and a response owed (14 and 8), so the testbench's count
is no measure of the point. The points the plan lets stay at zero did so: ``decode_g2`` in the large build, and ``fence_four_engines``,
``decode_p5`` to ``decode_p16``, ``running_blocks_3``, ``running_blocks_4``,
``decode_g8`` and ``decode_g16`` in the small one.

Before packing, the release 1.0 tree reached 96.9 % of lines and 98.4 % of
branches in both builds over 84 tests. Four encoder lines are never reached.
They are the body of ``reach_masks`` in ``mct_enc_select``, a function that
only runs during elaboration. Most other lines never reached outside the
decoder are the flush branch of ``mct_fifo`` in instances whose flush input is
tied low. Block coverage says nothing about toggles or expressions, which
were not measured.

Cover points
~~~~~~~~~~~~

A cover point is an event the CI list must reach. Most are ``cover
property`` statements in the bound checkers, where the state of the unit
shows the event directly. The completion status and reason codes are
counted by the testbench as it reads each record from the completion ring
(``dv/tb/tb_coverage.cpp``), so they count only records that reached memory.
With ``--coverage-user`` both kinds land in the coverage file of each test.
A point is matched by its label, and every point of the design must have a
row in the table below. A build cell that starts with "none" gives the
reason the point may stay at zero in that build, and the target then accepts
a zero. Every other point must be hit at least once.

The points mean the following:

* ``cpl_*``, ``invalid_*`` and ``dma_error_*`` are the status, validation
  reason and DMA channel with its response of the completion records.
* The DMA checker points count an error response on each read and write
  client, the completion writes included.
* The mode points count accepted decode jobs by algorithm, stop rule and
  HARQ mode. The rv points count jobs handed to rate recovery or the encoder
  whose E is below the effective Ncb, or above it so that bit selection
  wraps. The filler points count jobs with F above 0. The ``duo_binary_*``
  points of the context checker count accepted duo-binary decode and encode
  jobs, and duo-binary setups with P = S.
* The ``duo_binary_*`` points of the iteration checker count duo-binary
  blocks committed to the array, those on one lane, those of N = 2,400 and
  their early stops. The decoder checker counts constituent-2 steps read and
  written with A and B exchanged, and the boundary store checker counts the
  tail-biting wraps of the lane-boundary alphas and betas.
* The ``db_*`` points are counted by the testbench on the records of
  duo-binary descriptors. Decode records with status OK are counted by
  algorithm, by standard rate and with one lane or P = S, and CRC failures
  and early stops among them too. Encode records with status OK are also
  counted by N mod 7, the row of the circulation state table they use. The
  other points count ABORTED decode and encode records, INVALID encode
  records, FLUSHED records and DMA_ERROR records.
  ``db_decode_after_lte`` and ``lte_decode_after_db`` count an OK decode
  record whose code differs from that of the OK decode record before it, of
  any queue, which follows the order of blocks on the array closely.
* The abort points count the cycle in which the abort reaches a job, by the
  stage the job is in: waiting in the job table before rate recovery takes
  it, in rate recovery before its first HARQ-out write or while its HARQ-out
  writes run, in a shadow slot, active on the array, or retiring (posted for
  its final CRC and output). For an encode job the stages are the input
  read, encoding, the copy into the matrices, bit selection and the output
  writes.
* The fence points count cycles with a block on the array and 1, 4 or all
  but one engine fenced. The ``decode_p*`` and ``decode_k*`` points count
  blocks committed to the array.
* The packing points of the iteration checker count cycles with exactly one
  to four blocks on the array (``running_blocks_*``), with two or more
  (``two_blocks_at_once``) and with every context busy, and blocks committed
  with each group size G (``decode_g*``). ``report_beside_running_block`` is
  a skipped block reported while another block runs,
  ``release_after_later_block`` a block that retires while an earlier one
  still holds the oldest region, and ``whole_array_waits`` a whole-array head
  slot waiting for packed blocks to end. ``fence_kept_by_block`` is a block
  that keeps its mask because the applied one would fence its whole group,
  ``fence_in_packed_group`` a change of a running packed block's mask inside
  its group, ``abort_packed_block`` an abort that reaches a running packed
  block, and ``whole_array_after_packed`` a whole-array block committed next
  after a packed one. ``packed_blocks_read`` of the decoder checker is a
  cycle in which two blocks read the banks.
* ``flush_paused`` is a flush written to a paused queue, ``flush_slot_wait``
  a flush with descriptors left and no free completion slot,
  ``flush_ring_move`` a ring base or size write during a flush, and
  ``flush_second`` and ``flush_resume`` a second flush and a resume written
  during a flush.
* The doorbell points count each way an SQ_TAIL or CQ_HEAD write breaks its
  rule: beyond twice the ring size, more than a ring ahead of SQ_HEAD,
  passing CQ_TAIL, and more than a ring behind the reserved slots.
* ``weights_with_paused_queue`` is an acceptance while the open queues have
  different weights and an enabled queue is paused. ``irq_by_count`` is an
  interrupt raised by a count threshold above 1 and ``irq_by_timer`` one
  raised by the timer. ``completion_ring_full`` is a completion ring holding
  as many unread records as it has slots.
* The ``c_*`` points of the statistics checker count hazards of the
  statistics update: records of one queue in consecutive cycles
  (``c_same_queue_back_to_back``), two such records with status OK
  (``c_ok_after_ok``), and a clear in the cycle of a record's update or of
  the record itself (``c_clear_with_update``, ``c_clear_with_fetch``).

In the small build the fence of all but one engine is a fence of three. Note
that of the directed tests only ``abort_retiring`` reaches a retiring block.
The retiring step of ``abort_stages`` writes its abort after the first B
response of the output, and by then the decoder has already reported the
block. The table names up
to three tests per build, directed tests first.

===============================  ======================  ==================================  ==================================
point                            measured in             large build                         small build
===============================  ======================  ==================================  ==================================
cpl_ok                           testbench               abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         50 more                             50 more
cpl_invalid                      testbench               decode_harq_m128, encode, qstat     decode_harq_m128, encode, qstat
                                                         and 8 more                          and 8 more
cpl_aborted                      testbench               abort_harq_partial, abort_stages,   abort_harq_partial, abort_stages,
                                                         encode_abort and 7 more             encode_abort and 8 more
cpl_flushed                      testbench               encode_abort, flush,                encode_abort, flush,
                                                         flush_one_slot and 9 more           flush_one_slot and 9 more
cpl_dma_error                    testbench               dma_error_record, dma_errors,       dma_error_record, dma_errors,
                                                         encode_dma and 1 more               encode_dma and 1 more
cpl_fetch_error                  testbench               fetch_error, qstat, queue_retire    fetch_error, qstat, queue_retire
invalid_op                       testbench               validation                          validation
invalid_k_range                  testbench               encode, validation                  encode, validation
invalid_f1_even                  testbench               qstat, queue_retire, queues and 4   qstat, queue_retire, queues and 3
                                                         more                                more
invalid_f2_odd                   testbench               validation                          validation
invalid_f_range                  testbench               validation                          validation
invalid_qpp_not_perm             testbench               validation, validation_qpp          validation, validation_qpp
invalid_e_below_k                testbench               decode_harq_m128, encode,           decode_harq_m128, encode,
                                                         validation                          validation
invalid_reserved                 testbench               encode, validation, stress_1 and 2  encode, validation, stress_1 and 2
                                                         more                                more
invalid_filler                   testbench               validation                          validation
invalid_ncb                      testbench               encode, validation                  encode, validation
invalid_iter                     testbench               validation, stress_3                validation, stress_3
invalid_scale                    testbench               validation                          validation
invalid_align                    testbench               encode, validation                  encode, validation
invalid_db_n                     testbench               db_encode, db_qstat, db_validation  db_encode, db_qstat, db_validation
                                                         and 1 more                          and 1 more
invalid_db_p_range               testbench               db_validation, db_validation_order  db_validation, db_validation_order
invalid_arp_not_perm             testbench               db_validation, db_validation_order  db_validation, db_validation_order
invalid_db_pattern               testbench               db_validation, db_validation_order  db_validation, db_validation_order
invalid_db_e                     testbench               db_encode, db_qstat, db_validation  db_encode, db_qstat, db_validation
                                                         and 1 more                          and 1 more
invalid_db_mode                  testbench               db_validation, db_validation_order  db_validation, db_validation_order
dma_error_llr_slverr             testbench               dma_errors, qstat                   dma_errors, qstat
dma_error_llr_decerr             testbench               dma_errors                          dma_errors
dma_error_harq_in_slverr         testbench               dma_errors                          dma_errors
dma_error_harq_in_decerr         testbench               dma_errors                          dma_errors
dma_error_harq_out_slverr        testbench               dma_errors                          dma_errors
dma_error_harq_out_decerr        testbench               dma_errors                          dma_errors
dma_error_output_slverr          testbench               dma_error_record, dma_errors        dma_error_record, dma_errors
dma_error_output_decerr          testbench               dma_error_record, dma_errors        dma_error_record, dma_errors
dma_error_enc_in_slverr          testbench               encode_dma                          encode_dma
dma_error_enc_in_decerr          testbench               encode_dma                          encode_dma
dma_error_enc_out_slverr         testbench               encode_dma                          encode_dma
dma_error_enc_out_decerr         testbench               encode_dma                          encode_dma
db_decode_ok                     testbench               db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
db_decode_crc_fail               testbench               db_decode_sizes, db_decode_stop,    db_decode_sizes, db_decode_stop,
                                                         db_qstat                            db_qstat
db_decode_early_stop             testbench               db_decode_stop, db_dma_errors,      db_decode_stop, db_dma_errors,
                                                         db_encode_loopback                  db_encode_loopback
db_decode_aborted                testbench               db_abort, db_flush, db_qstat        db_abort, db_flush, db_qstat
db_decode_logmap                 testbench               db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
db_decode_maxlog                 testbench               db_decode_rates, db_decode_sizes,   db_decode_rates, db_decode_sizes,
                                                         db_decode_stop and 2 more           db_decode_stop and 2 more
db_decode_one_lane               testbench               db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 8 more          db_decode_sizes and 8 more
db_decode_all_lanes              testbench               db_decode_sizes, db_reconfig        db_abort, db_decode_rates,
                                                                                             db_decode_sizes and 10 more
db_decode_after_lte              testbench               db_abort, db_dma_errors, db_fence   db_abort, db_dma_errors, db_fence
                                                         and 3 more                          and 3 more
lte_decode_after_db              testbench               db_abort, db_dma_errors, db_fence   db_abort, db_dma_errors, db_fence
                                                         and 3 more                          and 3 more
db_decode_rate_1_3               testbench               db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
db_decode_rate_2_5               testbench               db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 4 more          db_decode_sizes and 3 more
db_decode_rate_1_2               testbench               db_decode_rates, db_decode_sizes,   db_decode_rates, db_decode_sizes,
                                                         db_decode_stop and 5 more           db_decode_stop and 5 more
db_decode_rate_2_3               testbench               db_decode_rates, db_decode_sizes,   db_decode_rates, db_decode_sizes,
                                                         db_encode_loopback and 3 more       db_encode_loopback and 3 more
db_decode_rate_3_4               testbench               db_decode_rates, db_decode_sizes,   db_decode_rates, db_decode_sizes,
                                                         db_qstat and 1 more                 db_qstat and 1 more
db_decode_rate_4_5               testbench               db_decode_rates, db_decode_sizes,   db_decode_rates, db_decode_sizes,
                                                         db_reconfig                         db_reconfig
db_decode_rate_6_7               testbench               db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 3 more          db_decode_sizes and 3 more
db_encode_ok                     testbench               db_abort, db_dma_errors, db_encode  db_abort, db_dma_errors, db_encode
                                                         and 4 more                          and 4 more
db_encode_invalid                testbench               db_encode, db_validation            db_encode, db_validation
db_encode_aborted                testbench               db_abort                            db_abort
db_encode_n_mod7_1               testbench               db_encode, db_encode_every_n        db_encode, db_encode_every_n
db_encode_n_mod7_2               testbench               db_abort, db_dma_errors, db_encode  db_abort, db_dma_errors, db_encode
                                                         and 2 more                          and 2 more
db_encode_n_mod7_3               testbench               db_abort, db_dma_errors, db_encode  db_abort, db_dma_errors, db_encode
                                                         and 3 more                          and 3 more
db_encode_n_mod7_4               testbench               db_encode, db_encode_every_n        db_encode, db_encode_every_n
db_encode_n_mod7_5               testbench               db_encode, db_encode_every_n        db_encode, db_encode_every_n
db_encode_n_mod7_6               testbench               db_encode, db_encode_every_n,       db_encode, db_encode_every_n,
                                                         db_encode_loopback and 1 more       db_encode_loopback and 1 more
db_flushed                       testbench               db_flush                            db_flush
db_dma_error                     testbench               db_dma_errors                       db_dma_errors
desc_read_slverr                 DMA checker             fetch_error, qstat, queue_retire    fetch_error, qstat, queue_retire
desc_read_decerr                 DMA checker             fetch_error                         fetch_error
llr_read_slverr                  DMA checker             dma_errors, qstat                   dma_errors, qstat
llr_read_decerr                  DMA checker             dma_errors                          dma_errors
harq_in_read_slverr              DMA checker             dma_errors                          dma_errors
harq_in_read_decerr              DMA checker             dma_errors                          dma_errors
enc_in_read_slverr               DMA checker             encode_dma                          encode_dma
enc_in_read_decerr               DMA checker             encode_dma                          encode_dma
harq_out_write_slverr            DMA checker             dma_errors                          dma_errors
harq_out_write_decerr            DMA checker             dma_errors                          dma_errors
dec_out_write_slverr             DMA checker             dma_error_record, dma_errors        dma_error_record, dma_errors
dec_out_write_decerr             DMA checker             dma_error_record, dma_errors        dma_error_record, dma_errors
enc_out_write_slverr             DMA checker             encode_dma                          encode_dma
enc_out_write_decerr             DMA checker             encode_dma                          encode_dma
cpl_write_slverr                 DMA checker             cpl_write_error                     cpl_write_error
cpl_write_decerr                 DMA checker             cpl_write_decerr                    cpl_write_decerr
maxlog_no_stop_no_harq           context checker         decode_algo, decode_k40,            decode_algo, decode_k40,
                                                         decode_modes and 5 more             decode_modes and 4 more
maxlog_no_stop_harq_store        context checker         decode_modes, regs_header,          decode_modes, regs_header,
                                                         stress_3                            stress_1 and 1 more
maxlog_no_stop_harq_combine      context checker         decode_modes, stress_2, stress_3    decode_modes, stress_2, stress_3
maxlog_crc_stop_no_harq          context checker         decode_modes, stress_1              decode_modes, stress_1, stress_3
maxlog_crc_stop_harq_store       context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_crc_stop_harq_combine     context checker         decode_modes, stress_1, stress_2    decode_modes, stress_2, stress_3
                                                         and 1 more
maxlog_stable_stop_no_harq       context checker         decode_modes, stress_2              decode_modes, stress_3
maxlog_stable_stop_harq_store    context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_3
                                                         and 1 more
maxlog_stable_stop_harq_combine  context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more
maxlog_either_stop_no_harq       context checker         decode_modes, dma_error_record,     decode_modes, dma_error_record,
                                                         stress_1 and 2 more                 stress_1 and 2 more
maxlog_either_stop_harq_store    context checker         decode_modes, stress_1, stress_3    decode_modes, stress_1, stress_3
maxlog_either_stop_harq_combine  context checker         decode_modes, stress_1, stress_3    decode_modes, stress_1, stress_3
logmap_no_stop_no_harq           context checker         abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         42 more                             41 more
logmap_no_stop_harq_store        context checker         abort_stages, decode_harq,          abort_stages, decode_harq,
                                                         decode_modes and 6 more             decode_modes and 4 more
logmap_no_stop_harq_combine      context checker         abort_harq_partial,                 abort_harq_partial,
                                                         axi_interleave, decode_harq and 8   axi_interleave, decode_harq and 8
                                                         more                                more
logmap_crc_stop_no_harq          context checker         decode_filler, decode_modes,        decode_filler, decode_modes,
                                                         decode_stop and 8 more              decode_stop and 9 more
logmap_crc_stop_harq_store       context checker         decode_modes, stress_2              decode_modes, stress_1, stress_3
logmap_crc_stop_harq_combine     context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more
logmap_stable_stop_no_harq       context checker         decode_modes, decode_stop,          decode_modes, decode_stop,
                                                         dma_error_record and 3 more         dma_error_record and 2 more
logmap_stable_stop_harq_store    context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
logmap_stable_stop_harq_combine  context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_3
                                                         and 1 more
logmap_either_stop_no_harq       context checker         decode_modes, decode_stop, qstat    decode_modes, decode_stop, qstat
                                                         and 3 more                          and 2 more
logmap_either_stop_harq_store    context checker         decode_modes, stress_3              decode_modes, stress_1, stress_2
                                                                                             and 1 more
logmap_either_stop_harq_combine  context checker         decode_modes, stress_2, stress_3    decode_modes, stress_1, stress_2
                                                                                             and 1 more
decode_rv0_below_ncb             context checker         abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         45 more                             45 more
decode_rv0_past_ncb              context checker         axi_interleave, decode_modes,       axi_interleave, decode_modes,
                                                         decode_rv and 8 more                decode_rv and 8 more
decode_rv1_below_ncb             context checker         decode_harq, decode_modes,          decode_harq, decode_modes,
                                                         decode_rv and 4 more                decode_rv and 4 more
decode_rv1_past_ncb              context checker         abort_harq_partial, decode_harq,    abort_harq_partial, decode_harq,
                                                         decode_modes and 6 more             decode_modes and 6 more
decode_rv2_below_ncb             context checker         abort_harq_partial, decode_filler,  abort_harq_partial, decode_filler,
                                                         decode_harq and 9 more              decode_harq and 9 more
decode_rv2_past_ncb              context checker         decode_modes, decode_rv, stress_2   decode_modes, decode_rv, stress_2
                                                         and 1 more                          and 1 more
decode_rv3_below_ncb             context checker         axi_interleave, decode_filler,      axi_interleave, decode_filler,
                                                         decode_harq and 5 more              decode_harq and 5 more
decode_rv3_past_ncb              context checker         decode_harq_m128, decode_modes,     decode_harq_m128, decode_modes,
                                                         decode_rv and 4 more                decode_rv and 4 more
encode_rv0_below_ncb             context checker         encode, encode_abort,               encode, encode_abort,
                                                         encode_cycles and 2 more            encode_cycles and 2 more
encode_rv0_past_ncb              context checker         encode, encode_abort,               encode, encode_abort,
                                                         encode_abort_stages and 2 more      encode_abort_stages and 2 more
encode_rv1_below_ncb             context checker         encode, encode_abort, encode_dma    encode, encode_abort, encode_dma
                                                         and 2 more                          and 2 more
encode_rv1_past_ncb              context checker         encode, encode_abort,               encode, encode_abort,
                                                         encode_abort_stages and 2 more      encode_abort_stages and 2 more
encode_rv2_below_ncb             context checker         encode, encode_abort,               encode, encode_abort,
                                                         encode_abort_stages and 3 more      encode_abort_stages and 3 more
encode_rv2_past_ncb              context checker         encode, regs_header                 encode, regs_header
encode_rv3_below_ncb             context checker         encode, encode_abort                encode, encode_abort
encode_rv3_past_ncb              context checker         encode, encode_abort, encode_dma    encode, encode_abort, encode_dma
                                                         and 2 more                          and 2 more
decode_filler                    context checker         decode_filler, encode_loopback,     decode_filler, encode_loopback,
                                                         validation                          validation
encode_filler                    context checker         encode, encode_loopback,            encode, encode_loopback,
                                                         encode_tables                       encode_tables
duo_binary_decode                context checker         db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
duo_binary_encode                context checker         db_abort, db_dma_errors, db_encode  db_abort, db_dma_errors, db_encode
                                                         and 4 more                          and 4 more
duo_binary_all_lanes             context checker         db_decode_sizes, db_reconfig        db_abort, db_decode_rates,
                                                                                             db_decode_sizes and 10 more
duo_binary_block                 iteration checker       db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
duo_binary_one_lane              iteration checker       db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 8 more          db_decode_sizes and 8 more
duo_binary_n2400                 iteration checker       db_abort, db_decode_sizes,          db_abort, db_decode_sizes,
                                                         db_decode_stop and 7 more           db_decode_stop and 7 more
duo_binary_early_stop            iteration checker       db_decode_stop                      db_decode_stop
duo_binary_read_swap             decoder checker         db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
duo_binary_write_swap            decoder checker         db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 19 more         db_decode_sizes and 19 more
packed_blocks_read               decoder checker         cpl_error_queues, db_abort,         db_decode_rates, db_decode_sizes,
                                                         db_decode_rates and 38 more         db_flush and 28 more
duo_binary_wrap_alpha            boundary store checker  db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
duo_binary_wrap_beta             boundary store checker  db_abort, db_decode_rates,          db_abort, db_decode_rates,
                                                         db_decode_sizes and 10 more         db_decode_sizes and 10 more
abort_decode_job_table           job table checker       abort_stages, flush, stress_1 and   abort_stages, flush, stress_1 and
                                                         2 more                              2 more
abort_decode_shadow              job table checker       abort_stages, flush,                abort_stages, flush, stress_1 and
                                                         flush_one_slot and 1 more           2 more
abort_decode_rr_before_harq_out  rate recovery checker   abort_stages, stress_2, stress_3    abort_stages, flush, qstat and 3
                                                                                             more
abort_decode_rr_harq_out         rate recovery checker   abort_harq_partial, abort_stages,   abort_harq_partial, abort_stages,
                                                         flush and 3 more                    stress_2 and 1 more
abort_decode_active              iteration checker       abort_stages, flush, qstat and 3    abort_stages, flush_one_slot,
                                                         more                                flush_writes and 3 more
abort_decode_retiring            iteration checker       abort_retiring, stress_1            abort_retiring
fence_one_engine                 iteration checker       fence_running, stress_3             fence_running, stress_1
fence_four_engines               iteration checker       fence_running, stress_2             none, because four engines are all
                                                                                             of them and such a fence is
                                                                                             refused, so fence_all_but_one
                                                                                             covers three instead
fence_all_but_one                iteration checker       fence_decode, fence_running,        fence_decode, fence_running,
                                                         reg_fence                           reg_fence and 2 more
decode_p1                        iteration checker       abort_stages, axi_interleave,       abort_stages, axi_interleave,
                                                         cpl_write_decerr and 25 more        cpl_write_decerr and 25 more
decode_p2                        iteration checker       decode_lanes, decode_sizes,         decode_lanes, decode_sizes,
                                                         reconfig and 5 more                 reconfig and 5 more
decode_p3                        iteration checker       decode_lanes                        decode_lanes
decode_p4                        iteration checker       decode_lanes, validation_qpp        abort_harq_partial,
                                                                                             abort_retiring, abort_stages and
                                                                                             41 more
decode_p5                        iteration checker       decode_lanes                        none, because P is at most 4 with
                                                                                             four engines
decode_p6                        iteration checker       decode_lanes                        none, because P is at most 4 with
                                                                                             four engines
decode_p7                        iteration checker       decode_lanes                        none, because P is at most 4 with
                                                                                             four engines
decode_p8                        iteration checker       decode_lanes, encode_tables,        none, because P is at most 4 with
                                                         validation_qpp and 3 more           four engines
decode_p9                        iteration checker       decode_lanes                        none, because P is at most 4 with
                                                                                             four engines
decode_p10                       iteration checker       decode_lanes, decode_sizes,         none, because P is at most 4 with
                                                         reconfig                            four engines
decode_p11                       iteration checker       decode_lanes                        none, because P is at most 4 with
                                                                                             four engines
decode_p12                       iteration checker       decode_lanes, validation_qpp        none, because P is at most 4 with
                                                                                             four engines
decode_p13                       iteration checker       decode_lanes, decode_sizes,         none, because P is at most 4 with
                                                         decode_stop and 1 more              four engines
decode_p14                       iteration checker       decode_lanes, decode_sizes,         none, because P is at most 4 with
                                                         fence_decode and 1 more             four engines
decode_p15                       iteration checker       decode_lanes, decode_sizes,         none, because P is at most 4 with
                                                         reconfig and 1 more                 four engines
decode_p16                       iteration checker       abort_harq_partial,                 none, because P is at most 4 with
                                                         abort_retiring, abort_stages and    four engines
                                                         40 more
decode_k40                       iteration checker       abort_stages, axi_interleave,       abort_stages, axi_interleave,
                                                         cpl_write_decerr and 21 more        cpl_write_decerr and 21 more
decode_k6104                     iteration checker       decode_sizes, fence_decode,         decode_sizes, fence_decode,
                                                         reconfig                            reconfig
decode_k6144                     iteration checker       abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         24 more                             23 more
running_blocks_1                 iteration checker       abort_harq_partial,                 abort_harq_partial,
                                                         abort_harq_wait, abort_paused and   abort_harq_wait, abort_paused and
                                                         102 more                            102 more
running_blocks_2                 iteration checker       address_top, cpl_error_queues,      address_top, cpl_error_queues,
                                                         db_abort and 45 more                db_decode_rates and 43 more
running_blocks_3                 iteration checker       cpl_error_queues, db_decode_rates,  none, because the small build runs
                                                         db_decode_sizes and 26 more         at most two blocks at once
running_blocks_4                 iteration checker       db_decode_rates, db_decode_sizes,   none, because the small build runs
                                                         db_flush and 6 more                 at most two blocks at once
two_blocks_at_once               iteration checker       address_top, cpl_error_queues,      address_top, cpl_error_queues,
                                                         db_abort and 45 more                db_decode_rates and 43 more
every_context_busy               iteration checker       db_decode_rates, db_decode_sizes,   address_top, cpl_error_queues,
                                                         db_flush and 6 more                 db_decode_rates and 43 more
decode_g2                        iteration checker       none, because the smallest group    abort_stages, address_top,
                                                         of the large build has four         axi_interleave and 68 more
                                                         engines
decode_g4                        iteration checker       abort_stages, address_top,          abort_harq_partial,
                                                         axi_interleave and 68 more          abort_harq_wait, abort_paused and
                                                                                             81 more
decode_g8                        iteration checker       decode_lanes, encode_tables,        none, because the small build has
                                                         pack_mixed and 9 more               four engines
decode_g16                       iteration checker       abort_harq_partial,                 none, because the small build has
                                                         abort_harq_wait, abort_paused and   four engines
                                                         80 more
report_beside_running_block      iteration checker       abort_stages, db_abort,             abort_stages, db_abort,
                                                         db_dma_errors and 17 more           db_dma_errors and 16 more
release_after_later_block        iteration checker       db_abort, db_decode_rates,          db_decode_rates, db_decode_sizes,
                                                         db_decode_sizes and 23 more         db_flush and 17 more
whole_array_waits                iteration checker       abort_harq_partial, abort_paused,   abort_harq_partial, abort_paused,
                                                         abort_stages and 53 more            abort_stages and 60 more
fence_kept_by_block              iteration checker       pack_fence_keep                     pack_fence_keep, pack_mixed_4
fence_in_packed_group            iteration checker       pack_fence_keep, pack_fence_rank    pack_fence_keep, pack_fence_rank,
                                                                                             pack_mixed_4
abort_packed_block               iteration checker       pack_mixed_2, pack_mixed_3,         pack_mixed, pack_mixed_2,
                                                         pack_mixed_4 and 2 more             pack_mixed_3 and 3 more
whole_array_after_packed         iteration checker       abort_stages, axi_interleave,       abort_stages, axi_interleave,
                                                         cpl_write_error and 35 more         cpl_write_error and 33 more
abort_encode_input               encoder checker         abort_paused, db_abort,             abort_paused, db_abort,
                                                         encode_abort and 1 more             encode_abort and 1 more
abort_encode_trellis             encoder checker         encode_abort, encode_abort_output   encode_abort, encode_abort_output
abort_encode_copy                encoder checker         encode_abort_stages                 encode_abort_stages
abort_encode_select              encoder checker         db_abort, encode_abort,             db_abort, encode_abort,
                                                         encode_abort_output and 1 more      encode_abort_output and 1 more
abort_encode_output              encoder checker         encode_abort_output                 encode_abort_output
sq_tail_beyond_ring              register checker        reg_doorbell                        reg_doorbell
sq_tail_past_head                register checker        reg_doorbell                        reg_doorbell
cq_head_beyond_ring              register checker        reg_doorbell                        reg_doorbell
cq_head_past_tail                register checker        reg_doorbell                        reg_doorbell
cq_head_behind_reserved          register checker        reg_cq_head_behind                  reg_cq_head_behind
flush_paused                     register checker        flush_paused, qstat, reg_ring_move  flush_paused, qstat, reg_ring_move
                                                         and 5 more                          and 5 more
flush_slot_wait                  register checker        flush, flush_one_slot,              flush, flush_one_slot,
                                                         flush_writes and 3 more             flush_writes and 3 more
flush_ring_move                  register checker        flush_writes, stress_1              flush_writes, stress_2
flush_second                     register checker        flush_writes                        flush_writes
flush_resume                     register checker        flush_writes, stress_1, stress_2    flush_writes, stress_1, stress_2
                                                         and 1 more                          and 1 more
weights_with_paused_queue        register checker        queues, stress_1, stress_2 and 1    queues, stress_1, stress_2 and 1
                                                         more                                more
irq_by_count                     register checker        irq                                 irq
irq_by_timer                     register checker        irq                                 irq
completion_ring_full             register checker        flush, flush_one_slot,              flush, flush_one_slot,
                                                         flush_writes and 3 more             flush_writes and 3 more
c_same_queue_back_to_back        statistics checker      dma_errors, encode, encode_abort    abort_stages, encode, encode_dma
                                                         and 9 more                          and 12 more
c_ok_after_ok                    statistics checker      db_dma_errors, pause_frozen,        db_abort, db_encode_every_n,
                                                         perf_counters and 5 more            db_validation_order and 5 more
c_clear_with_update              statistics checker      qstat_clear_race                    qstat_clear_race
c_clear_with_fetch               statistics checker      qstat_clear_race                    qstat_clear_race
===============================  ======================  ==================================  ==================================

Whole-design synthesis
----------------------

``make synth BUILD=large`` and ``make synth BUILD=small`` synthesize
``mct_top`` with the synthesis steps of the OpenROAD flow scripts (Yosys with
the slang frontend, ASAP7 RVT cells) and time the netlist in OpenSTA at the
slow corner against the 3,125 ps clock. The RAM wrappers map onto the
platform's fakeram7 and fakeregfile macros wherever the macro tiling takes at
most half the area of flops (see RAM wrappers in the microarchitecture
document), and other arrays stay in flops. Every module keeps its own hierarchy, and ABC maps with the
flow's area script because its speed script took over 20 minutes on rate
recovery alone.

The stock flow gives every instance its own copy of the module, so the 16
engines of the large build and the hundreds of flop RAM banks were each mapped
again, and a run did not finish technology mapping in three and a half hours.
Timing the flat large netlist also took about 18 GB. ``syn/mct_top/run.sh``
therefore runs the flow's steps itself:

1. The build is elaborated with the flow's slang arguments, and
   ``dedupe.py`` merges modules whose RTLIL is identical apart from source
   locations and generated names. The small build comes down to 112
   distinct modules to map (306 module instances), and the large build to
   114 (538 module instances).
2. The distinct modules are packed into 16 shares of similar size, and each
   share is mapped by its own Yosys process (``synth.tcl``), with the other
   modules left as boxes with their ports. ``SYNTH_JOBS`` processes (4 by
   default) run side by side, each under a virtual memory limit of
   ``SYNTH_JOB_MEM_MB`` (8,000 by default). The netlists are joined into
   ``mct_top.v``, and the script checks that it holds every module exactly
   once. A share whose netlist came from the same design, list and script is
   kept, and so is an elaboration newer than the sources, the file lists and
   ``config.mk``, so a rerun maps only what changed.
3. Timing runs bottom-up over blocks: the RAM wrappers, the SISO engines and
   the units, which are the children of the top and of the decoder. Each
   distinct block is timed alone (``unit.tcl``), with the blocks below it
   standing in as the timing models that OpenSTA's ``write_timing_model``
   wrote for them, and then writes its own model.
4. The top and decoder netlists are timed with every unit as its model under
   ``constraint.sdc`` (``top.tcl``). This gives the paths between units and
   the paths inside the top's and the decoder's own logic.

``synth.tcl`` runs the coarse steps of Yosys's ``synth`` once and without its
``check`` passes. The flow runs them twice around its choice of what to
flatten, and nothing is flattened here. On the read multiplexers of the
encoder input store the ``check`` passes had not finished after 40 minutes,
and ``check -assert -mapped`` still runs on every mapped share. The script writes
``build/synth_<build>/report.txt`` and fails when a share, a block, a unit, a
log section or a figure is missing, when the netlist holds a unit that the
report does not list, or when a timing log holds a line it does not
understand. The units are the children of the top and of the decoder, with
one read and one parity address unit and a pair of tail beta units for every
segment and a pair of read networks for every half. The write address units
(one for each segment) sit inside the decoder's write side, and the report finds
them among its timing models.

Note that this is a netlist before placement. There are no wires, no buffers on
high-fanout nets and no clock tree, so every slack below is better than the
placed design will show. For the same reason only data pins are timed, and the
recovery checks of the asynchronous resets wait for the reset tree. Register to
register means flop or macro clock to flop data pin or macro input. A block
timed alone sees a BUFx2 driver on every input and the 3.9 fF load that ABC
assumes on every output, so a flop that drives both its own unit and a
neighbour sees that load rather than the neighbour's pins. A unit's worst
slack covers the blocks inside it, and paths between units are listed apart.
Cells include the macros, and area is the Liberty cell area in square
micrometres.

Packed decoder
~~~~~~~~~~~~~~

Both builds of the packed decoder were synthesized with
``make synth BUILD=large`` and ``make synth BUILD=small`` at
``SYNTH_JOBS=3``. The two runs overlapped and shared the machine with
Verilator builds at a load of 15 to 30 on eight cores. The large build took
2,324 s in all (29 s of elaboration, mapping done after 1,122 s with a
largest process of 1.6 GB, and timing with a largest process of 1.3 GB). The
small build took 1,549 s (123 s of elaboration, mapping done after 1,149 s at
2.3 GB, and timing at 1.2 GB).

No path fails in either build, and the TNS is 0 inside and between units. The
tables give every unit beside the last runs before packing, which are listed
further down. The macro counts are the same as before packing in every unit.

These runs still had the code block buffer's banks in flops (large build) or
in 312 small macros (small build). The buffer now folds eight words into one
register file word, and ``make synth`` of both builds on that RTL gives the
whole design 2,438,649 cells, 391,233 µm² and 497 macros in the large build
and 1,190,836 cells, 229,453 µm² and 336 macros in the small one, with the
same worst slack inside units and +1,025.3 ps between units in the small
build. The microarchitecture document (Code block buffer) has the buffer's
own figures.

Large build (16 engines, 4 segments):

=====================  =========  ===========  ======  ==========  =========  ===========  ==========
unit                   cells      area (µm²)   macros  worst       cells      area (µm²)   worst
                                                       slack (ps)  before     before       slack (ps)
                                                                   packing    packing      before
                                                                                           packing
=====================  =========  ===========  ======  ==========  =========  ===========  ==========
``mct_axi_dma``        38,202     9,079        22      +2,184.6    38,471     9,112        +2,192.3
``mct_cb_buffer``      1,399,915  193,872      0       +2,356.8    1,399,905  193,873      +2,341.9
``mct_desc_ctx``       99,385     13,931       0       +1,423.7    98,259     13,825       +1,451.6
``mct_encoder``        340,658    42,728       11      +1,049.5    338,781    42,721       +1,090.1
``mct_rate_recovery``  268,098    83,472       192     +1,316.8    261,426    82,682       +1,438.2
``mct_regs_queues``    70,551     9,100        0       +1,194.7    70,024     9,028        +1,226.2
``mct_reset_sync``     5          1            0       +2,986.3    5          1            +2,986.3
``mct_decoder``        1,598,474  208,345      176     +1,375.9    1,441,236  190,707      +1,391.8
total                  3,815,288  560,528      401     +689.0      3,648,107  541,950      +659.0
=====================  =========  ===========  ======  ==========  =========  ===========  ==========

Small build (4 engines, 2 segments):

=====================  =========  ===========  ======  ==========  =========  ===========  ==========
unit                   cells      area (µm²)   macros  worst       cells      area (µm²)   worst
                                                       slack (ps)  before     before       slack (ps)
                                                                   packing    packing      before
                                                                                           packing
=====================  =========  ===========  ======  ==========  =========  ===========  ==========
``mct_axi_dma``        27,844     6,031        12      +2,173.8    27,767     6,029        +2,175.8
``mct_cb_buffer``      10,800     87,029       312     +2,316.9    10,768     87,026       +2,302.5
``mct_desc_ctx``       82,836     11,741       0       +1,596.7    82,069     11,668       +1,649.2
``mct_encoder``        332,427    41,925       8       +1,087.9    332,210    41,878       +1,056.2
``mct_rate_recovery``  197,913    75,039       192     +1,401.9    191,322    74,241       +1,521.5
``mct_regs_queues``    41,830     5,360        0       +1,395.9    40,852     5,239        +1,354.7
``mct_reset_sync``     5          1            0       +2,986.3    5          1            +2,986.3
``mct_decoder``        497,545    75,019       76      +1,378.6    438,779    68,536       +1,406.1
total                  1,191,200  302,145      600     +1,026.1    1,123,772  294,617      +1,056.2
=====================  =========  ===========  ======  ==========  =========  ===========  ==========

A unit's slack is its worst register-to-register path inside it, and the
slack of the total row also covers the paths between units. The decoder is
split up below. A row of several instances gives their sum and the worst
slack of any of them.

=========================================  ========================  ========================
decoder part                               large build               small build
                                           (cells, µm², macros, ps)  (cells, µm², macros, ps)
=========================================  ========================  ========================
iteration control (``u_iter_ctrl``)        118,905, 15,547, 0,       109,991, 14,210, 0,
                                           +1,529.5                  +2,060.5
SISO array (``u_array``)                   979,982, 118,099, 80,     248,368, 29,799, 20,
                                           +1,375.9                  +1,378.6
boundary store (``u_bnd_store``)           165,692, 20,285, 32,      31,619, 5,756, 8,
                                           +1,719.3                  +1,910.0
extrinsic memory (``u_ext_mem``)           1,696, 17,801, 64,        1,480, 13,357, 48,
                                           +2,922.3                  +2,890.8
write side (``u_write``)                   120,658, 13,373, 0,       38,788, 4,446, 0,
                                           +1,793.0                  +1,881.2
of which write address units               73,588, 7,885, 0,         26,730, 2,910, 0,
                                           +2,018.7                  +2,067.4
read and parity address units              147,176, 15,770, 0,       53,460, 5,820, 0,
                                           +2,018.7                  +2,067.4
tail beta units                            5,864, 810, 0, +2,589.7   2,924, 398, 0, +2,586.8
read networks (``g_read_net``)             27,506, 3,116, 0,         1,900, 256, 0, +2,953.9
                                           +2,952.4
decoder's own logic                        30,995, 3,545, 0,         9,015, 976, 0, +2,608.5
                                           +2,303.8
=========================================  ========================  ========================

Packing adds 157,238 cells to the large decoder (11 %) and 58,766 cells to
the small one (13 %). Every segment now has its own read, parity and write
address unit where the decoder had one of each, so the large build holds
twelve address units of 18,397 cells (220,764 in all) and the small build six
of 13,365 cells. Iteration control grew from
105,923 to 118,905 cells in the large build and from 104,415 to 109,991 in
the small one, and the boundary store from 131,521 to 165,692 cells and from
23,922 to 31,619.

The worst path inside a unit is still the encoder's ARP start in its address
unit, from ``u_trellis/k_q`` into ``enc_step_q`` (+1,049.5 ps in the large
build and +1,087.9 ps in the small one). Inside the decoder the worst path
runs from the SISO array's registered code select (``code_q``) into
``cfg_code`` of an engine, at +1,375.9 ps and +1,378.6 ps.

Between units the worst path of the large build now runs from the segment
context output of iteration control (``seg_ctx``) into the boundary store, at
+689.0 ps. Before packing it was the fence mask into ``cmd_init`` of the read
and parity address units (+659.0 ps), and the per-segment ``agu_init`` into
``cmd_init`` is now at +823.5 ps. Counting the top's ports gives no worse
path in the large build. In the small build the worst path between units
runs from ``seg_ctx`` into the systematic inputs of the SISO array
(``in_sys``) at +1,026.1 ps (+1,324.2 ps before packing), and +963.1 ps once
the top's ports are counted (+925.3 ps before). The netlist of the small
build's run is the one that ``make gls-top`` simulates.

Earlier runs
~~~~~~~~~~~~

The first runs of both builds went through this flow to the end. The
small build's run shared the machine with two detailed routes and CI jobs (a
load of 28 to 57 on eight cores, and at times less than 0.5 GB of free
memory). The large build ran with ``SYNTH_JOBS=2`` beside two detailed
routes that held most of the memory, and took 1,112 s in all. A second run
of the large build on a fresh clone, beside a layout and CI, gave the same
cells, area and slacks in 1,383 s, and a third, after the one-bit change to
rate recovery below, took 1,345 s.

============================  ==========================  ==========================
step                          small build                 large build
============================  ==========================  ==========================
elaboration and merging       2.8 minutes (Yosys 0.7 GB)  40 s (Yosys 0.6 GB)
modules elaborated, to map    289, 104                    501, 104
shares mapped                 16 of 16                    16 of 16 in 671 s
largest mapping process       2.4 GB                      1.3 GB
timing                        done, largest process 1.1   done, largest process
                              GB                          0.9 GB
============================  ==========================  ==========================

Fifteen of the small build's shares were first mapped three to five at a time
within 2 hours 20 minutes. The share that holds the encoder input store
(``mct_enc_input``) first failed at the old 3,000 MB limit after 14 minutes,
and then mapped in 16 minutes (810 s of processor time) under a 7,000 MB
limit, so the default is now 8,000 MB. That last run, which kept the other
15 shares, and the timing took 1,379 s. On a machine with free cores the
large build's shares took 2 to 4 minutes each.

Before packing, ``make synth BUILD=small`` with the duo-binary mode
wired at the top gave this table, where a unit's slack is its worst
register-to-register path inside it. It took 444 s with ``SYNTH_JOBS=3``
beside two layouts and a Verilator build (32 s of elaboration, 305 s of
mapping with a largest process of 2.4 GB, and the timing, whose largest
process took 1.2 GB).

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_axi_dma``                27,767     6,029        12      +2,175.8
``mct_cb_buffer``              10,768     87,026       312     +2,302.5
``mct_desc_ctx``               82,069     11,668       0       +1,649.2
``mct_encoder``                332,210    41,878       8       +1,056.2
``mct_rate_recovery``          191,322    74,241       192     +1,521.5
``mct_regs_queues``            40,852     5,239        0       +1,354.7
``mct_reset_sync``             5          1            0       +2,986.3
``mct_decoder``                438,779    68,536       76      +1,406.1
total                          1,123,772  294,617      600     +1,056.2
=============================  =========  ===========  ======  ==================

No path fails, and the TNS is 0 everywhere. The worst path inside a unit is
the encoder's ARP start in its address unit (+1,056.2 ps, from
``u_trellis/k_q`` into ``enc_step_q``), between units +1,324.2 ps on the
fence mask of iteration control into ``cmd_init`` of the read and parity QPP
units, and +925.3 ps once the top's ports are counted. Within the decoder,
iteration control takes 104,415 cells, the boundary store 23,922 cells and
8 macros, the SISO array 245,576 cells and 20 macros, and the extrinsic
memory 1,480 cells and 48 macros. The earlier ``make gls-top`` runs
simulated the netlist of this run.

``make synth BUILD=large`` before packing (the engines' registered code
select included) gave the table below in 1,002 s (658 s of mapping, largest
process 1.2 GB) beside two layouts.

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_axi_dma``                38,471     9,112        22      +2,192.3
``mct_cb_buffer``              1,399,905  193,873      0       +2,341.9
``mct_desc_ctx``               98,259     13,825       0       +1,451.6
``mct_encoder``                338,781    42,721       11      +1,090.1
``mct_rate_recovery``          261,426    82,682       192     +1,438.2
``mct_regs_queues``            70,024     9,028        0       +1,226.2
``mct_reset_sync``             5          1            0       +2,986.3
``mct_decoder``                1,441,236  190,707      176     +1,391.8
total                          3,648,107  541,950      401     +659.0
=============================  =========  ===========  ======  ==================

No path fails, and the TNS is 0 inside and between units. The worst path
inside a unit is the encoder's ARP start (+1,090.1 ps), and between units
the fence mask into ``cmd_init`` of the read and parity QPP units
(+659.0 ps). The code select path of the run below is gone.

The earlier small build run below predates the duo-binary mode at the top.
``make synth BUILD=small`` on that design gave this table:

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_axi_dma``                53,005     9,012        6       +2,175.0
``mct_cb_buffer``              10,898     87,034       312     +2,314.5
``mct_desc_ctx``               60,940     8,867        0       +1,637.9
``mct_encoder``                297,095    38,754       8       +1,336.0
``mct_rate_recovery``          975,978    136,929      0       +1,358.7
``mct_regs_queues``            40,954     5,255        0       +1,354.1
``mct_reset_sync``             5          1            0       +2,986.3
``mct_decoder``                446,306    69,602       72      +1,379.4
total                          1,885,181  355,454      398     +1,336.0
=============================  =========  ===========  ======  ==================

This run was made after the LLR beat count of rate recovery took one bit
more. It took 59 minutes with ``SYNTH_JOBS=2`` on a shared machine:
97 s of elaboration, 41 minutes of mapping and 18 minutes of timing. The
mapping time is set by the share of the encoder input store alone (29
minutes, 2.4 GB), while the other 15 shares ran beside it two at a time in
3 to 9 minutes each.

No path fails. Inside the units the worst slack is +1,336.0 ps (in the
encoder), between units +1,353.4 ps, and +912.2 ps once the top's ports are
counted, all with a TNS of 0. The worst path between units runs from the
context unit's SQ_HEAD outputs into the register file. Within the decoder,
the SISO array is the worst block at +1,379.4 ps, and the three QPP address
units are at +2,053.4 ps. The encoder's worst path runs inside bit
selection, from its slot register into the offset registers.

``make synth BUILD=large`` on the RTL that first decodes duo-binary blocks at
the top (the tail-biting wrap in the boundary store, 12-bit extrinsic banks,
the level-1 swap at the networks and 2N decisions in iteration control) gave
the table below. The statistics sideband, the later context unit changes and
the engines' code register described below came after that RTL and are not
in it. The run took 1,920 s with ``SYNTH_JOBS=2`` beside two layouts and
Verilator builds, and its largest timing process took 1.2 GB.

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_axi_dma``                38,232     9,078        22      +2,209.7
``mct_cb_buffer``              1,399,863  193,869      0       +2,345.5
``mct_desc_ctx``               98,308     13,834       0       +1,461.4
``mct_encoder``                338,456    42,691       11      +1,090.1
``mct_rate_recovery``          261,927    82,697       192     +1,467.2
``mct_regs_queues``            69,426     8,996        0       +1,226.0
``mct_reset_sync``             5          1            0       +2,986.3
``mct_decoder``                1,421,063  188,851      176     +1,413.2
total                          3,627,280  540,016      401     +11.4
=============================  =========  ===========  ======  ==================

Within the decoder, iteration control takes 104,626 cells (13,723 µm²), the
boundary store 131,461 cells (16,761 µm²) and 32 macros, the extrinsic
memory 1,696 cells and 64 macros, and the decoder's own logic 27,254 cells.
No path fails, and the TNS is 0 inside and between units. The worst path
inside a unit is still the encoder's ARP start (+1,090.1 ps, from
``u_trellis/k_q`` into ``enc_step_q`` of its address unit).

Between units the worst slack fell to +11.4 ps, on a path that did not exist
while the decoder tied the engines to the LTE code. It runs from the code bit
of iteration control's configuration output (``cfg[457]``) into ``cfg_code``
of the SISO array. The array's timing model asks for that pin 2,012 ps before
the clock, because the code selects terms deep in every engine's datapath,
and the one flop drives the 133 fF of the sixteen engines' pins with no buffer,
since this netlist is not placed. The next worst path is the fence mask into
``cmd_init`` of the read and parity QPP units, at +617.2 ps (+685.1 ps in the
run below). The engine array has since been given a registered copy of the
code for each engine, which takes this path out (see the run above).

The run before that one gave the table below. It was made after the
boundary store was rebuilt, the stability compare moved into the CRC read,
the RAM wrappers took macros by area, and the duo-binary logic of the context
unit, the address unit, the SISO engine, rate recovery and the encoder was
added, and took 3,077 s with ``SYNTH_JOBS=3`` beside CI and coverage runs.

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_axi_dma``                38,262     9,083        22      +2,191.6
``mct_cb_buffer``              1,400,571  194,146      0       +2,346.9
``mct_desc_ctx``               94,168     13,383       0       +1,434.9
``mct_encoder``                340,789    42,847       11      +1,090.5
``mct_rate_recovery``          261,368    82,679       192     +1,409.6
``mct_regs_queues``            69,493     9,003        0       +1,228.4
``mct_reset_sync``             5          1            0       +2,986.3
``mct_decoder``                1,388,401  185,262      176     +1,405.9
total                          3,593,057  536,404      401     +685.1
=============================  =========  ===========  ======  ==================

Within the decoder, iteration control takes 104,721 cells (135,028 before the
stability compare moved), the boundary store 120,447 cells and 32 macros
(508,640 cells before), and the extrinsic memory 1,280 cells and 64 macros.
No path fails. The worst slack inside a unit is the encoder's ARP start in
its address unit (+1,090.5 ps), and between units +685.1 ps, on the fence
mask path below, with a TNS of 0.

The table that follows is the run before these changes, after the LLR beat
count of rate recovery took one bit more. Besides rate recovery, the
encoder and iteration control came out a few hundred cells apart from the run
before, with the same RTL, because a module is mapped together with the
others of its share.



=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_axi_dma``                38,443     9,114        22      +2,188.0
``mct_cb_buffer``              1,400,101  194,109      0       +2,356.2
``mct_desc_ctx``               75,619     10,729       0       +1,521.0
``mct_encoder``                300,080    39,416       11      +1,344.4
``mct_rate_recovery``          1,050,614  146,056      0       +1,437.1
``mct_regs_queues``            69,920     9,015        0       +1,223.2
``mct_reset_sync``             5          1            0       +2,986.3
``mct_decoder``                2,051,608  258,834      64      +1,355.3
total                          4,986,390  667,274      97      +726.0
=============================  =========  ===========  ======  ==================

No path fails here either. Inside the units the worst slack is +1,223.2 ps
(in the register file), and between units +726.0 ps, the same with the top's
ports counted, all with a TNS of 0. The worst path between units runs from
the fence mask of iteration control into ``cmd_init`` of the read and parity
QPP units, the same path as in the older large synthesis below (+528 ps
there). Within the decoder, the SISO array is the worst block at
+1,355.3 ps.

The tables below are from the stock flow, run whole on one core, on the
design as it stood before the encoder, abort, flush and per-queue statistics
were added. In them a path belongs to the unit that captures it. The small
build took about 45 minutes and peaked at 4.3 GB, and the large build took
about 2 hours 15 minutes with OpenSTA near 18 GB.

Small build (4 engines, 4 queues, 128-bit AXI):

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_regs_queues``            22,402     2,711        0       +1,992
``mct_desc_ctx``               57,009     8,190        0       +1,774
``mct_axi_dma``                53,097     9,025        6       +2,235
``mct_rate_recovery``          977,304    136,939      0       +1,408
``mct_cb_buffer``              10,120     86,969       312     +2,016
``mct_decoder``, total         445,945    69,629       72      +1,325
  SISO array                   239,317    29,365       16      +1,325
  iteration control            128,665    15,590       0       +2,072
  boundary store               21,697     5,064        8       +2,153
  QPP units (three)            42,608     4,602        0       +1,407
  extrinsic memory             1,080      13,322       48      +2,749
  crossbars (six)              2,464      341          0       +2,657
  tail betas, window FIFO      3,814      543          0       +2,263
  own logic                    6,300      802          0       +2,112
whole design                   1,565,884  313,464      390     +1,325
=============================  =========  ===========  ======  ==================

The worst register-to-register path of the small build is the alpha metric
loop of an engine (``fwd_load_s2`` to ``u_smu_alpha/metric_q``). No path has
negative slack, the worst slack over every data endpoint, ports included, is
+1,249 ps, and the total negative slack is 0.

Rate recovery holds 62 % of the cells. Its buffer has 96 banks of 193 × 8 bits,
which are below the macro threshold of the RAM wrapper and so become about
150,000 flops with their read multiplexers.

Large build (16 engines, 8 queues, 256-bit AXI):

=============================  =========  ===========  ======  ==================
unit                           cells      area (µm²)   macros  worst slack (ps)
=============================  =========  ===========  ======  ==================
``mct_regs_queues``            36,859     4,398        0       +1,943
``mct_desc_ctx``               65,529     9,354        0       +1,659
``mct_axi_dma``                38,412     9,109        22      +2,235
``mct_rate_recovery``          1,048,400  145,459      0       +1,365
``mct_cb_buffer``              1,407,005  193,809      0       +1,993
``mct_decoder``, total         2,052,117  259,019      64      +528
  SISO array                   956,406    117,410      64      +1,261
  iteration control            135,028    16,276       0       +1,316
  boundary store               508,640    66,322       0       +1,375
  QPP units (three)            110,344    11,878       0       +528
  extrinsic memory             277,344    39,722       0       +2,642
  crossbars (six)              35,088     3,948        0       +2,647
  tail betas, window FIFO      3,814      543          0       +2,263
  own logic                    25,453     2,919        0       +1,388
whole design                   4,648,329  621,148      86      +528
=============================  =========  ===========  ======  ==================

The worst register-to-register path of the large build runs from the fence
mask in iteration control (``u_iter_ctrl/fence_mask``) into the sub-block
index registers of the parity QPP unit (``u_agu_parity/sub_odd``). Here too no
path has negative slack, the worst slack over every data endpoint is +528 ps,
and the total negative slack is 0. With 16 banks per half the code block
buffer, boundary store and extrinsic memory banks all fall below the macro
threshold, so these three and rate recovery make up 70 % of the cells, almost
all of them flop RAMs with their read multiplexers.

Placement, routing, the clock tree, hold checks, the fast corner and power
have not been run on the whole design. The layout section below covers single
blocks, and the gate-level section runs the whole small build's netlist one
unit at a time.

Layout
------

The whole subsystem is too large to place and route on our machine, so we lay
it out block by block. ``make pnr BUILD=large`` (or ``BUILD=small``) runs the
stock OpenROAD flow on each block of that build in turn, and ``make pnr
BUILD=large BLOCK=mct_siso`` runs one. Every block has its own ``config.mk``
and SDC under ``syn/pnr/<block>/``, and ``syn/pnr/block.mk`` holds what they
share: ASAP7, one 3,125 ps clock on ``clk``, the WC and BC corners, the
fakeram7 and fakeregfile macros behind the RAM wrappers with a 2 µm halo, the
slang frontend and four threads. The block parameters come from
``rtl/mct_large.f`` or ``rtl/mct_small.f``, as in the whole-design synthesis.
After routing, ``syn/pnr/timing.tcl`` times the block with its extracted
parasitics per corner, and ``syn/pnr/report.py`` collects every block of the
build into ``build/pnr/<build>/report.txt``. The script fails when a report,
a section of it or a figure is missing.

Blocks
~~~~~~

A block is a unit of ``mct_top``, of the decoder or of the encoder that stays
under about 60,000 cells in a flattened Yosys generic synthesis of the module
alone (``read_slang``, ``synth -flatten`` and ``stat``), with the parameters
it gets in the build. ``syn/pnr/blocks.txt`` lists the blocks of each build
in the order that ``make pnr`` runs them. A block over the limit, or past the
specification's 40,000-cell line for one layout, is laid out by its units
instead. Where the units are still too large, we lay them out at a reduced
size in one of three ways:

* a module parameter set in the unit's ``config.mk`` (the decode job table at
  2 of its 8 slots, the boundary store at 2 engines, the deinterleave stream
  at 4 engines and rate recovery's fetch unit at 128-bit beats),
* a copy of a package that the layout config writes into the run's own
  folder, where no parameter sizes the unit (the encoder's input stage at a
  quarter of its bit store, ``KMax`` = 1,536, and its selection stage at half
  its window, 8 low ports and 32 rows in place of 16 and 64),
* a cut in the RTL that makes each part a module of its own (the register
  file's own logic as ``mct_regs_apb``, the hard-decision store's eight planes, the three buffer arrays of
  the rate recovery walk and the deinterleaver's three streams).

A reduced layout says nothing about timing at full size. The input stage's
read multiplexers and the selection stage's popcount, compaction and shifters
are shorter at the reduced sizes, and none of these units has a routed figure
at full size on its current RTL. Where instances differ in a parameter, only one is laid out:
context 0 of block control, the plane of buffer 0, walk array 0 and
deinterleave stream 0.

A module without parameters is the same in both builds, so we lay it out
once, in the large build. This holds for the SISO engine, the setup, trellis
and staging stages, ``mct_desc_ctx_check``, ``mct_iter_seq`` and
``mct_rr_db_rows``. ``mct_rr_deint_stream`` has parameters, but its layout
configuration fixes them, so one layout serves both builds too. The boundary store at 2
engines uses one configuration for both builds and is laid out in the large
one, while its lane networks are laid out in the small build.

The whole encoder is far too large for one layout, so we lay it out stage by
stage. ``AxiDataW`` is the only build parameter that reaches the stages, and
only the input, selection and output stages take it. The counts below are
Yosys generic cells, in which a macro counts as one cell.

===================  =======  =======  ==========================================
stage                large    small    layout
===================  =======  =======  ==========================================
``mct_enc_setup``    2,365    same     large build
``mct_enc_input``    90,447   open     both builds, at a quarter of its bit store
``mct_enc_trellis``  5,269    same     large build, with the duo-binary logic
``mct_enc_staging``  1,447    same     large build
``mct_enc_matrix``   83,018   same     neither build
``mct_enc_select``   45,958   44,697   both builds, at half its window
``mct_enc_output``   2,806    1,647    both builds
===================  =======  =======  ==========================================

The generic synthesis of the input stage did not finish in either build, so
its large count is of ASAP7 cells from the layout flow's own synthesis, which
puts it over the limit. Its small count is still open. The matrix and
selection counts were taken again, with the same Yosys commands, after the
low ports were cut to the rows that a walk reaches. Before that they were
90,457, 53,608 and 52,800.

The staging RAM sits in four ``fakeregfile_128x64`` macros and the output
buffer in seven ``fakeregfile_32x46``. The interleaver matrices hold
3 × 193 × 32 bits in flops, read a whole column at a time and through sixteen
low ports. Their read multiplexers keep them at 70,025 ASAP7 cells with 64
rows, and at 32,290 with 32 rows and half the window (the flow's synthesis).
The config for the smaller size is ready but has not been run, because its
route is expected near 11 GB. ``syn/pnr/not_laid_out.txt`` lists every unit
that stays out with its cell count. A stage that has a config but
has not been laid out yet is listed there too, and its row is removed after
its first layout.

Port budgets
~~~~~~~~~~~~

Each SDC puts a minimum and a maximum delay on every port, so hold is checked
at the ports as well as setup. The budget of a port depends on what drives or
receives it in ``mct_top``, and every SDC takes the figures below from
``syn/pnr/budgets.tcl``:

==========================================  ==============  ==========
port                                        max (ps)        min (ps)
==========================================  ==============  ==========
input from a neighbour flop                 160 + 150       105 + 20
input through a few gates of a neighbour    160 + 625       105 + 20
input through a neighbour's datapath        160 + 1,250     105 + 20
output into a neighbour flop                100 − 160       −105
output into a neighbour's logic             1,250 − 160     −105
APB and AXI inputs of ``mct_top``           160 + 625       105 + 20
APB and AXI outputs of ``mct_top``          625 − 160       −105
==========================================  ==============  ==========

Port delays are measured from the ideal clock edge, while a neighbour's flops
hang on the same clock tree as the block's own and see the edge one clock
insertion delay later. Every budget therefore adds the neighbour's insertion
delay, 160 ps at WC on the maximum side and 105 ps at BC on the minimum side.
These are the smallest network latencies of the QPP address unit after CTS
(``syn/pnr/insertion.tcl`` on its ``4_cts.odb``, which gave 161 to 208 ps at
WC and 105 to 140 ps at BC). The encoder's setup stage gave 131 to 167 ps and
71 to 95 ps, and the SISO engine's tree reaches 240 to 380 ps at WC. A flop
input then costs the neighbour's clock-to-output time and a wire at WC, and
its minimum is the clock-to-output time at BC with no wire. An output into a
flop leaves 100 ps for the wire and setup, and must hold until the
neighbour's clock edge arrives.

Note that the flow reads one SDC for both corners, so the hold check at WC
sees the BC figure on the inputs and pads them for the difference between the
corners' insertion delays (55 ps, more in a block whose tree is deeper than
the QPP unit's). Hold repair works on both corners, so some hold buffers stay
for that check, which is not a target.

A path that crosses a boundary is only sure to close when the driving block's
output budget and the receiving block's input budget on it add up to at least
one period, because each block may then use only what the other left it (the
insertion delays cancel). That holds wherever one side of the boundary is a flop. It does not hold where logic sits
on both sides: an output into a neighbour's logic (1,250 ps) that meets an
input through a few gates (625 ps) lets the two blocks use 1,875 ps and
2,500 ps of one 3,125 ps path (the encoder's output requests into the DMA are
an example). Such paths are left to the whole-design timing after synthesis,
and the block layouts say nothing about them.
Each SDC names the neighbour logic it assumed in a short comment per group of
ports. For example, ``cmd_init`` and ``cmd_forward`` of the QPP unit come from
the sequencer's pass logic, which adds the popcount of the fence mask to the
pass base, so they get 40 % of the period. Its rows and sub-block indices go
straight into the decoder's s1 and w1 flops and get the flop budget.

Results
~~~~~~~

The gate of ``make pnr`` fails a block on negative setup or hold slack at
either corner, a router DRC violation, or a port or endpoint without a delay.
The tables of this section give setup at WC and hold at BC only, from each
block's last layout before the gate checked all four. The blocks laid out
again under the full gate, with all four slacks, are in the README's table of
block layouts at both corners, and the README's known issues name the rest.

Every block below was laid out with the port budgets above, by ``make pnr
BUILD=large BLOCK=<block>``, and timed after detailed routing with extracted
parasitics at each corner. ``syn/pnr/report.py`` printed the table. The hold
buffers are those that the flow's hold repair inserted after CTS and after
global routing.

===================  ======  ========  ======  ======  =========  ==========  =====  =====  =======
block                cells   area      util.   macros  WC WNS     BC hold     DRC    WC     hold
                             (µm²)     (%)             (ps)       (ps)               (mW)   buffers
===================  ======  ========  ======  ======  =========  ==========  =====  =====  =======
``mct_siso``         57,693  7,477     47.0    5       +582.9     +24.6       0      44.80  3,419
``mct_qpp_agu``      33,625  3,845     45.3    0       +404.3     +45.6       0      25.60  30
``mct_axi_dma``      46,813  9,809     38.7    22      +1,079.9   −15.4       0      51.10  5,024
``mct_enc_setup``    4,492   511       49.9    0       +1,600.5   +17.8       0      1.64   1
``mct_enc_trellis``  6,903   811       47.9    0       +1,322.7   +24.9       0      3.04   43
``mct_enc_staging``  3,603   1,543     47.3    4       +1,644.0   +3.5        0      7.88   263
``mct_enc_select``   46,105  4,726     38.9    0       +230.2     +39.4       0      30.70  928
``mct_enc_output``   7,173   1,572     50.1    7       +1,107.3   +0.8        0      14.00  908
===================  ======  ========  ======  ======  =========  ==========  =====  =====  =======

Every block in the table meets setup at WC (with a TNS of 0) and has no DRC
violation, and every block but the DMA master meets hold at BC. The rows of
the trellis, staging, selection and output stages are their layouts before
the duo-binary logic, the selection stage's at full size. Their current
layouts are in the table under Units and reduced sizes below.

The SISO engine, the QPP unit and the setup stage had been laid out once
before, with every port budgeted against the ideal clock edge. Adding the
insertion delay to the budgets cut the hold buffers of the QPP unit from 965
to 17 (its cells fell from 29,768 to 28,819) and those of the SISO engine
from 3,999 to 2,264 (52,187 cells to 50,453), although the engine now also
repairs hold with a 20 ps margin (``HOLD_SLACK_MARGIN`` in its
``config.mk``). The engine keeps more because its own tree (240 to 380 ps at
WC) is deeper than the shared figure, and because the hold check at WC sees
the BC figure on its inputs. That second reason is our reading of the budget
arithmetic, not a count of the repairs by corner. The engine's first layout
missed hold at BC by 9.3 ps, from the ``fwd_addr_s2`` flops into the write
address of an alpha buffer fakeregfile, whose model asks for 50 ps of hold
and whose clock comes from a branch of its own. With the margin and the new
budgets its worst hold slack at BC is +8.0 ps, so the second attempt meets the
target. Its detailed route took 58 minutes with a peak of 13.8 GB. The setup
stage went from 4,623 to 4,492 cells.

The SISO engine was laid out a third time, with its duo-binary datapath
(``cfg_code``, the 12-bit extrinsic halves and the symbol metrics) and with
its input buffer in a ``fakeregfile_64x64`` beside the four alpha buffers. Its
SDC had given ``cfg_code`` no input delay, so we first gave it the flop
budget, since the code comes straight from a configuration flop. The engine
grew from 50,453 to 57,693 cells and its hold buffers from 2,264 to 3,419, all
of them inserted after CTS. Setup at WC fell from +693.5 ps to +582.9 ps
(``bwd_load_s[3]`` into the beta metrics) and hold at BC rose from +8.0 ps to
+24.6 ps (``bwd_bank_s[2]`` into ``bwd_bank_s[3]``), with no DRC violation, so
it meets every target. The run took 1 hour 41 minutes, of which the detailed
route took 65 minutes with six threads (``NUM_CORES=6`` given to make) and
peaked at 16.8 GB.

The SISO engine was laid out a fourth time under the four-corner gate, on the
RAM wrapper that folds consecutive words into one macro word. It has 59,146
cells and 3,543 hold buffers. Setup is +560.2 ps at WC (``cfg_code`` into the
beta metrics) and +1,351.4 ps at BC, and hold is +22.4 ps at BC
(``bwd_step_q`` into the input buffer macro) and +61.3 ps at WC. There is no
DRC violation. The run took 72 minutes beside one CI run, and the detailed
route peaked at 16.0 GB. Its routed netlist passes the 168 cases of the SISO
bench and the reset check (``make gls BLOCK=mct_siso``).

The QPP unit was laid out again with its ARP mode for the duo-binary code,
which took it from 28,819 to 33,625 cells and from 17 to 30 hold buffers,
with setup at +404.3 ps (+362.3 ps before) and hold at +45.6 ps. The run took
1 hour 32 minutes, 1 hour 14 minutes of it in a detailed route that peaked at
9.8 GB beside other layouts and Verilator builds. Its SDC gave the new
``cfg_code`` and ``cfg_arp`` ports no input delay, so the flow left every
path from them untimed, and the layout figures above do not cover them. We
then timed the routed unit again with the flop budget on those ports (they
are iteration control's configuration flops, like ``cfg_k``). Setup at WC
stays at +404.3 ps, the worst path from ``cfg_code`` having +1,472.0 ps, and
hold at BC falls to +35.3 ps, from ``cfg_arp[6]`` into
``arp_increment_q[6]``, so the unit meets both targets with the ports
timed. The SDC now gives both ports the flop budget, as do the SDCs of the
completion writer and the statistics unit for their new completion code
ports.

The staging and output stages keep their RAMs in fakeregfile macros (four
``fakeregfile_128x64`` and seven ``fakeregfile_32x46``) and took 263 and 908
hold buffers. Which pins those buffers serve was not counted.

The DMA master took two attempts. Its own tree is far deeper than the shared
figures (360 to 539 ps at WC and 264 to 393 ps at BC after CTS, measured with
``insertion.tcl`` on a CTS run without repair). Its die is 161 µm on a side,
at the 35 % utilization that gives its 22 read buffer macros room. With the
shared figures, the hold repair after CTS found 1,894 endpoints short by up to 346 ps, mostly the
AXI read data and the splitters' address registers, and stopped at the flow's
buffer limit after 8,358 buffers with −191.8 ps left, so the first attempt
ended in CTS. For the second, its ``config.mk`` sets its own smallest
latencies (355 ps at WC and 260 ps at BC) in place of the shared figures,
which is what a neighbour would see once the top-level tree balances the
blocks. CTS then inserted 4,992 hold buffers and the block routed with no DRC
violation. It misses hold at BC by 15.4 ps on an output driven straight from
a flop: ``busy_q`` of a read splitter reaches ``dma_clients_rd_req_ready[1]``
at 244.6 ps, because the routed tree clocks that flop at 188 ps, earlier than
the 260 ps that CTS estimated with placement parasitics. The miss is listed
in the README with this figure.

The register file and queue manager came out of the flow's synthesis at
61,667 cells, just over the limit of about 60,000, and we tried it anyway.
Its CTS step inserted 261 hold buffers, but the detailed route grew past
20 GB and still had 22,845 violations after its first pass. We stopped it
after 59 minutes so that the DMA master and the selection stage could route,
and it is listed under Not laid out.

It is now laid out as its units, each with its own SDC, in which a port
that meets a sibling unit gets the budget of the logic behind it there. The
units below are of the large build (8 queues). The top module's own logic
(APB decode, read multiplexer, response, status, error, interrupt and
eligibility flops) was cut out later as ``mct_regs_apb``, and its layout is in
the table under Units and reduced sizes, as is the performance counters' new
layout with the packing counters. The ``mct_regs_perf`` rows here are from
before those counters.

=====================  ======  ========  ======  =========  ==========  =====  =====  =======
unit                   cells   area      util.   WC WNS     BC hold     DRC    WC     hold
                               (µm²)     (%)     (ps)       (ps)               (mW)   buffers
=====================  ======  ========  ======  =========  ==========  =====  =====  =======
``mct_regs_tables``    5,034   551       50.4    +631.9     +23.3       0      0.40   43
``mct_regs_perf``      1,896   219       53.2    +1,373.6   +22.9       0      0.13   2
``mct_regs_wrr``       363     33        53.1    +1,248.7   +13.0       0      0.06   2
``mct_regs_flush``     975     95        69.0    +455.3     +14.2       0      0.04   18
``mct_regs_ring``      24,777  2,825     49.4    +13.7      +37.5       0      2.91   9
``mct_regs_irq``       2,670   302       49.8    +1,778.2   +6.3        0      0.31   0
``mct_regs_cpl``       4,399   544       52.4    +1,528.0   +14.5       0      1.05   1
``mct_regs_stats``     37,699  4,796     49.0    +320.9     +32.9       0      3.49   196
=====================  ======  ========  ======  =========  ==========  =====  =====  =======

The arbiter and the flush unit are second attempts, which repair hold with a
20 ps margin (``HOLD_SLACK_MARGIN``) after first attempts that missed hold by
1.0 ps and 6.1 ps on outputs driven straight from a flop. The flush unit took
2 minutes and the interrupt unit 7. The ring unit took an hour and misses
setup at WC by 1.8 ps (TNS −1.8 ps, one endpoint). Its failing path starts at
``pstrb[0]``, which gets the budget of a few gates of APB decode (785 ps at
WC), and runs through the unit's page decode to ``error``, which gets the
budget of the register file's read multiplexer (1,090 ps before the edge).
That leaves the unit 1,250 ps, and the routed path took 1,251.8 ps. The
second attempt, in the table, repairs setup with a 20 ps margin
(``SETUP_SLACK_MARGIN`` in its ``config.mk``) and meets every target with
+13.7 ps at WC (24,777 cells). It took 53 minutes beside two other layouts,
a synthesis and gate-level builds, with a detailed route of 41 minutes that
peaked at 7.0 GB. Its timing step found no port without a delay.

The completion writer was laid out on the RTL that carries the job's code
beside the completion record, for the statistics unit to count 2N decoded bits
for a duo-binary block, with the new ``ctx_regs_cpl_code`` port budgeted as a
flop of the context unit. It took 12 minutes. The statistics unit's first
layout on the same RTL, with ``done_code`` budgeted as a flop of the
completion writer, reached detailed routing and was stopped in its first
pass, unfinished, so that the SISO engine's route and gate-level run had the
machine. Its next layout, in the table, meets every target. It took 69
minutes beside another layout, a synthesis and gate-level builds, with a
detailed route of 55 minutes that peaked at 10.2 GB, and its timing step
found no port without a delay.

The encoder's selection stage (44,515 cells after the flow's synthesis) first
stopped in pin placement, because its 4,297 pins did not fit the edge of a
die at the default 45 % utilization. At 38 % it reached detailed routing with
no overflow in global routing, but the router was left with thousands of
local M2 and M3 spacing, end-of-line and short violations (21,402 after its
first pass, 4,372 after the second and 3,551 after the third), and the run
was cut off before it finished. For the second attempt its ``config.mk``
lowers the placement density from 0.60 to 0.45. Its first pass then left
17,835 violations, mostly end-of-line keep-outs on M2, the third 2,812 and
the seventh none. The detailed route took 47 minutes with six threads
(``NUM_CORES=6`` given to make) and peaked at 15.1 GB, and the whole flow
took 1 hour 30 minutes on a machine shared with CI. CTS inserted the 928
hold buffers, and global routing needed none.

Three blocks of the small build were laid out the same way, by ``make pnr
BUILD=small BLOCK=<block>`` with ``NUM_CORES=6`` given to make, beside a
verification run. The QPP unit and the output stage meet every target, and
the DMA master misses hold.

===================  ======  ========  ======  ======  =========  ==========  =====  =====  =======
block (small)        cells   area      util.   macros  WC WNS     BC hold     DRC    WC     hold
                             (µm²)     (%)             (ps)       (ps)               (mW)   buffers
===================  ======  ========  ======  ======  =========  ==========  =====  =====  =======
``mct_qpp_agu``      12,188  1,395     45.4    0       +465.0     +20.6       0      7.79   1
``mct_axi_dma``      53,708  8,915     37.3    6       +1,233.0   −24.0       0      24.50  2,102
``mct_axi_dma`` (2)  32,492  6,349     38.7    12      +1,219.2   −3.6        0      29.70  3,378
``mct_axi_dma`` (3)  33,169  6,398     39.0    12      +1,214.3   +30.8       0      29.80  4,055
``mct_enc_output``   4,099   884       49.7    4       +1,247.6   +8.6        0      7.99   416
===================  ======  ========  ======  ======  =========  ==========  =====  =====  =======

The QPP unit of the small build has 4 lanes, and its output stage writes beats
of 128 bits into four ``fakeregfile_32x46`` macros, against seven in the large
build. They took 15 and 7 minutes from synthesis to the end. The DMA master
took an hour, with a detailed route of 35 minutes that peaked at 18.3 GB. Its
``config.mk`` budgets the ports against the large build's DMA tree (355 ps at
WC, 260 ps at BC), but the routed tree of the small build clocks the flop
behind ``dma_clients_wr_rsp_valid[0]`` at 181.6 ps at BC, so that output misses
its hold budget by 24.0 ps. The large build fails on the same kind of path.
After CTS, with placement parasitics (``insertion.tcl``), the small build's own
tree starts at 244.8 ps at BC and 379.5 ps at WC, close to the budgets it used,
so figures of its own would move the budget by about 15 ps. It is the routed
tree that reaches the flop early, in both builds.

The second attempt, row (2), ran on the RAM wrapper rule that puts its
read buffers in 12 macros, with the BC budget at 180 ps. It took 69 minutes
beside other layouts and gate-level builds (its detailed route 36 minutes,
peak 10.1 GB), and its timing step found no port without a delay. The outputs
driven from flops now meet hold, and setup keeps +1,219.2 ps at WC, but one
path inside the block misses hold at BC by 3.6 ps: the read pointer
``rd_ptr_q[0]`` of client 2's read buffer into ``raddr_in[0]`` of its
``fakeregfile_128x64``. The routed tree clocks the flop at 149.2 ps and the
macro's ``rclk`` at 224.9 ps, and the macro's Liberty model asks for 50 ps of
hold, against 122 ps of data path with one hold buffer. The third attempt,
row (3), keeps the 180 ps budget and repairs hold with a 20 ps margin
(``HOLD_SLACK_MARGIN``, set for the small build only in its ``config.mk``).
It meets every target, with +30.8 ps of hold at BC and +1,214.3 ps of setup
at WC, and no port without a delay. It took 75 minutes beside the register
file's layouts and gate-level builds (its detailed route 39 minutes, peak
10.3 GB), and CTS and routing inserted 4,055 hold buffers, 677 more than the
second attempt.

The register file of the small build (4 queues) was laid out unit by unit in
the same way as the large one's, with the same configurations and SDCs, by
``make pnr BUILD=small BLOCK=<unit>``. Every unit below meets every target,
each on its first finished attempt, and each timing step found no port without a
delay. The six small units took 4 to 16 minutes each, one after another, and
the ring unit 29 minutes beside them.

=====================  ======  ========  ======  =========  ==========  =====  =====  =======
unit (small)           cells   area      util.   WC WNS     BC hold     DRC    WC     hold
                               (µm²)     (%)     (ps)       (ps)               (mW)   buffers
=====================  ======  ========  ======  =========  ==========  =====  =====  =======
``mct_regs_tables``    4,834   531       49.6    +591.8     +21.9       0      0.42   18
``mct_regs_perf``      1,896   219       53.2    +1,373.6   +22.9       0      0.13   2
``mct_regs_wrr``       219     20        56.8    +1,410.2   +12.6       0      0.03   3
``mct_regs_flush``     511     48        71.1    +453.9     +12.8       0      0.02   31
``mct_regs_ring``      12,647  1,434     49.1    +91.5      +23.5       0      1.35   3
``mct_regs_irq``       1,361   149       51.1    +1,774.1   +0.1        0      0.15   0
``mct_regs_cpl``       3,292   407       51.4    +1,419.4   +18.8       0      0.84   4
``mct_regs_stats``     19,786  2,497     49.0    +485.3     +39.1       0      1.76   40
=====================  ======  ========  ======  =========  ==========  =====  =====  =======

The statistics unit's first small layout stopped in detailed routing when the
machine's disk filled up, beside the mutant table's builds. The run in the
table took 57 minutes, with a detailed route of 44 minutes that peaked at
6.3 GB.

The large DMA master missed hold at BC after two attempts as one block, and
at 46,813 cells it is past the 40,000-cell line, so it is now laid out as the
two engines below ``mct_axi_dma``. The read engine (``mct_dma_read``) holds the
splitters, burst lists and read buffers of the four read clients, and the
write engine (``mct_dma_write``) the write splitters, the two burst order
lists and the AW and W slices. Only the idle flop and the constant burst
attributes stay in ``mct_axi_dma``. The read engine keeps the master's flow
settings, 35 % utilization for its macros and the master's own clock
insertion figures (355 ps at WC, and 260 ps at BC in the large build or
180 ps with a 20 ps hold margin in the small one), because its read buffer
macros are what makes the master's tree deep. The write engine has no macros
and a tree like that of a mid-sized block, so it keeps the shared figures and
utilization. With the master's figures each of its few hundred W channel
outputs would be padded for hold. Every port has the budget of the same port
in the master's SDC. The two ``idle`` outputs meet the client requests in an
AND in front of the master's idle flop, so they get the budget of a few gates.

=====================  ======  ========  ======  ======  =========  ==========  =====  =====  =======
engine (large)         cells   area      util.   macros  WC WNS     BC hold     DRC    WC     hold
                               (µm²)     (%)             (ps)       (ps)               (mW)   buffers
=====================  ======  ========  ======  ======  =========  ==========  =====  =====  =======
``mct_dma_write``      10,392  1,250     51.5    0       +1,252.8   +19.9       0      3.35   6
=====================  ======  ========  ======  ======  =========  ==========  =====  =====  =======

The write engine meets every target on its first attempt, and its timing step
found no port without a delay. It took 48 minutes of flow steps with a largest
process of 3.2 GB, 32 minutes of it in the detailed route. Its worst hold
path at BC is ``dma_clients_wr_rsp_valid[2]``, an output driven straight from
a flop.

The read engine came out of the flow's synthesis at 26,277 cells on a die of
151 µm on a side, and CTS inserted 2,086 hold buffers for 872 endpoints. The
machine's kernel killed its first two detailed routes when the memory of the
whole machine ran out beside other jobs: at 20 % of the first pass, at
9.5 GB, and in the second pass, with 4,681 violations left and 12.8 GB in
use. The third run finished (see Units and reduced sizes) and misses hold at
BC on AXI address outputs. The small
build's engines were not laid out, and its whole-block layout, which meets
every target, stays its result.

The context unit came to 71,973 cells as one block, so it is laid out as its
six units: head prefetch (``mct_desc_ctx_fetch``), validation (``_check``),
job setup (``_setup``), the decode job table with its shadow contexts
(``_jobs``), the encode job table (``_enc``) and completion order and retire
(``_retire``). The top module's own logic stays out, that is, the head
descriptor registers of each queue and the accept select that reads them by
the granted queue. The block has no flow settings of its own, so the units
use the shared ones. A port that meets the register file, the DMA master or a
job handshake has the budget of the block's SDC, and a port between two
units has the budget of the logic behind it in the other unit. For example,
``fetched_desc`` is the prefetch's assembly register and gets the flop budget
in the validation unit's SDC, while ``cpl_read_slot`` and ``cpl_taken`` come
out of the retire unit's arbitration over the queues and get 40 % of the
period in the job tables. The record that a job table reads back for the
retire unit is a slot select driven by the retire unit's own pick, so that
path has logic on both sides, like the paths between blocks described under
Port budgets.

The flow's synthesis gave the counts below. The decode job table alone is
past the 40,000-cell line in both builds and has no unit below it, so its
``config.mk`` sets its ``Slots`` parameter to 2 of the 8. The validation unit
has no parameters and is laid out in the large build only.

==========================  ======  ======
unit                        large   small
==========================  ======  ======
``mct_desc_ctx_fetch``      4,156   2,928
``mct_desc_ctx_check``      5,902   same
``mct_desc_ctx_setup``      6,579   5,489
``mct_desc_ctx_jobs``       47,474  47,688
``mct_desc_ctx_enc``        5,040   5,020
``mct_desc_ctx_retire``     10,505  5,418
==========================  ======  ======

=======================  ======  ========  ======  =========  ==========  =====  =====  =======  =======
unit (large)             cells   area      util.   WC WNS     BC hold     DRC    WC     hold     minutes
                                 (µm²)     (%)     (ps)       (ps)               (mW)   buffers
=======================  ======  ========  ======  =========  ==========  =====  =====  =======  =======
``mct_desc_ctx_check``   6,850   789       49.1    +1,362.7   +22.0       0      2.82   2        28
``mct_desc_ctx_setup``   7,132   948       47.7    +1,616.4   +19.5       0      0.64   2        24
``mct_desc_ctx_enc``     6,203   940       50.1    +293.3     +18.3       0      2.21   1        14
``mct_desc_ctx_fetch``   5,634   683       53.4    +339.6     +18.5       0      1.95   3        26
``mct_desc_ctx_retire``  11,639  1,537     48.1    +178.4     +38.3       0      3.53   136      23
=======================  ======  ========  ======  =========  ==========  =====  =====  =======  =======

Each unit in the table meets every target on its first attempt, and each
timing step found no port without a delay. The minutes are the sum of the
flow's steps, beside other layouts and builds, and the largest process was
2.0 to 5.7 GB. The encode job table's worst setup path runs from
``cpl_read_slot`` to ``cpl_read[8]``. Both ports meet logic of the retire
unit, so the two budgets leave the unit's own slot select 625 ps, of which the
routed path takes 332 ps.

The retire unit's detailed route ran with three threads (``NUM_CORES=3``
given to make), the others with two. Its worst setup path, from
``decode_ready[3]`` to ``decode_taken``, also has logic of the job tables on
both ends.

The decode job table's full-size layout was stopped at the start of its
detailed route, because a unit of 47,474 cells could not be routed in the
time that was left. Its layouts at 2 slots and those of the small build's
context units are in the table under Units and reduced sizes.

The runs shared the eight cores with each other, with the mutant and coverage
runs and with the first runs of the QPP unit and setup stage that measured the
insertion delay. The SISO engine took about 1 hour 40 minutes from synthesis
to the end, the QPP unit about 50 minutes (1 hour 32 minutes with its ARP
mode, beside other layouts), and the encoder stages 10 to 30 minutes each.


Units and reduced sizes
~~~~~~~~~~~~~~~~~~~~~~~

The table below holds the layouts by unit and at reduced sizes that are not
in the tables above. Each row was measured after detailed routing by ``make
pnr BUILD=<build> BLOCK=<block>`` as given in its row. Setup
is the WNS at WC and hold the worst slack at BC. A size in parentheses is the
reduced size that the row was laid out at.

==================================================  =====  ======  =========  =========  ==========================
block                                               build  cells   WC setup   BC hold    make target (``BLOCK``
                                                                   (ps)       (ps)       is the block)
==================================================  =====  ======  =========  =========  ==========================
``mct_regs_apb``                                    large  1,829   +294.1     +14.0      ``make pnr BUILD=large``
``mct_regs_apb``                                    small  1,667   +251.2     +17.9      ``make pnr BUILD=small``
``mct_regs_perf`` (with the packing counters)       large  2,402   +1,293.5   +12.5      ``make pnr BUILD=large``
``mct_regs_perf`` (with the packing counters)       small  2,449   +1,284.8   +10.6      ``make pnr BUILD=small``
``mct_dma_read``                                    large  33,478  +1,153.3   −18.0      ``make pnr BUILD=large``
``mct_desc_ctx_jobs`` (2 of 8 slots)                large  19,100  +158.5     +40.2      ``make pnr BUILD=large``
``mct_desc_ctx_jobs`` (2 of 8 slots)                small  19,048  +182.6     +41.2      ``make pnr BUILD=small``
``mct_desc_ctx_setup``                              small  6,171   +1,564.3   +21.9      ``make pnr BUILD=small``
``mct_desc_ctx_enc``                                small  6,174   +309.9     +18.6      ``make pnr BUILD=small``
``mct_desc_ctx_fetch``                              small  4,046   +372.7     +14.1      ``make pnr BUILD=small``
``mct_desc_ctx_retire``                             small  6,296   +250.9     +23.8      ``make pnr BUILD=small``
``mct_rr_hout_write``                               large  3,812   +334.7     +11.9      ``make pnr BUILD=large``
``mct_rr_llr_align``                                large  8,624   +705.4     +34.4      ``make pnr BUILD=large``
``mct_rr_db_fill``                                  large  4,225   +1,105.9   +11.9      ``make pnr BUILD=large``
``mct_rr_walk_array`` (array 0 of 3)                large  17,586  +805.7     +33.1      ``make pnr BUILD=large``
``mct_rr_deint_stream`` (stream 0 of 3, 4 engines)  large  18,674  +1,370.4   +16.7      ``make pnr BUILD=large``
``mct_rr_hout_write``                               small  3,254   +340.8     +12.1      ``make pnr BUILD=small``
``mct_rr_llr_align``                                small  3,807   +1,050.5   +45.8      ``make pnr BUILD=small``
``mct_rr_db_fill``                                  small  3,719   +1,358.6   +3.6       ``make pnr BUILD=small``
``mct_rr_job_seq``                                  large  14,604  +222.5     +36.4      ``make pnr BUILD=large``
``mct_rr_job_seq``                                  small  14,406  +224.9     +38.5      ``make pnr BUILD=small``
``mct_iter_seq``                                    large  460     +120.2     +12.8      ``make pnr BUILD=large``
``mct_iter_block`` (context 0 of 4)                 large  5,273   +145.4     +16.7      ``make pnr BUILD=large``
``mct_iter_block`` (context 0 of 4)                 small  5,043   +142.8     +15.2      ``make pnr BUILD=small``
``mct_iter_post``                                   large  14,967  +1,313.7   +39.1      ``make pnr BUILD=large``
``mct_iter_post``                                   small  13,201  +1,304.3   +38.5      ``make pnr BUILD=small``
``mct_iter_hd_plane`` (plane of buffer 0)           large  10,828  +1,396.2   +30.0      ``make pnr BUILD=large``
``mct_iter_hd_plane`` (plane of buffer 0)           small  10,568  +1,121.4   +29.6      ``make pnr BUILD=small``
``mct_bnd_store`` (2 engines, first attempt)        large  18,307  −147.6     +11.6      ``make pnr BUILD=large``
``mct_bnd_store`` (2 engines, second attempt)       large  17,323  +559.2     +31.6      ``make pnr BUILD=large``
``mct_bnd_store_gather``                            small  3,118   +80.9      +61.6      ``make pnr BUILD=small``
``mct_bnd_store_scatter``                           small  2,996   +356.4     +65.2      ``make pnr BUILD=small``
``mct_enc_trellis`` (with the duo-binary logic)     large  7,714   +97.9      +12.3      ``make pnr BUILD=large``
``mct_enc_staging``                                 large  3,647   +1,656.9   +12.2      ``make pnr BUILD=large``
``mct_enc_output``                                  large  7,229   +1,137.9   +4.0       ``make pnr BUILD=large``
``mct_enc_select`` (half window)                    large  24,362  +407.1     +39.8      ``make pnr BUILD=large``
``mct_enc_select`` (half window)                    small  23,491  +565.1     +43.5      ``make pnr BUILD=small``
``mct_enc_input`` (quarter of the bit store)        large  22,621  +1,046.1   +46.8      ``make pnr BUILD=large``
``mct_enc_input`` (quarter of the bit store)        small  22,398  +1,011.0   +37.9      ``make pnr BUILD=small``
==================================================  =====  ======  =========  =========  ==========================

Every row but two meets setup at WC with a TNS of 0 and hold at BC, with no
DRC violation. The two misses are these:

* ``mct_dma_read`` misses hold by 18.0 ps on 43 AXI address outputs. Its
  ports were budgeted with the whole DMA master's insertion figures (355 and
  260 ps), while its own routed tree is 242 to 328 ps at WC and 153 to
  199 ps at BC. The second config, with 240 and 150 ps and a 20 ps hold
  margin, is committed and has not been run, because the other layouts held
  the 12.7 GB its route needs. OpenSTA on the first routed database with that
  SDC gives +12.7 ps of hold, which is not a layout figure.
* ``mct_bnd_store`` missed setup by 147.6 ps (TNS −29,060.9 ps) on its
  first attempt. Every violating path runs from ``seg_ctx`` to the initial
  metric outputs, whose budget left the store 20 % of the period. The second
  attempt's SDC gives those outputs a flop capture budget, and that layout
  meets every target (+559.2 ps, +31.6 ps).

``mct_iter_seq`` is a second attempt with a 20 ps hold margin, after a first
that missed hold by 3.0 ps on its ``issue`` outputs. The trellis stage's
worst setup path is the ARP mode's start of the address unit (+1,322.7 ps
before the duo-binary logic). The job table's record select
(``cpl_read_slot`` to ``cpl_read``) has 625 ps between its two port budgets.
Synthesis puts that select about 180 ps slower at 8 slots than at 2, and
routing added about 185 ps at 2 slots, so a full-size layout under these
budgets would land near zero slack or miss. The ``mct_regs_apb`` SDC splits
the APB access cycle differently from the SDCs of the ring, tables,
statistics and flush units, so no layout shows that the access chain closes
as a whole.

Not laid out
~~~~~~~~~~~~

The units below have no layout of their own. The cell counts are those of
``syn/pnr/not_laid_out.txt``. Units
marked "config ready" have a configuration that has not been run, mostly
because the shared memory of the machine did not admit their routes in time.

=========================  =====  =======  ====================================================
unit                       build  cells    reason
=========================  =====  =======  ====================================================
``mct_rate_recovery``      large  268,098  laid out by units, the top's own logic has none
``mct_rate_recovery``      small  197,913  laid out by units, the top's own logic has none
``mct_rr_walk``            large  86,781   walk and walk bank logic not cut, arrays 1 and 2
                                           differ from array 0
``mct_rr_deint``           large  96,487   stream 2 differs from stream 0 and has no layout
``mct_rr_db_rows``         large  20,324   config ready (same module in both builds)
``mct_rr_fetch``           large  25,011   config ready at 128-bit beats (47,724 cells at 256)
``mct_rr_buffer``          large  2,690    config ready, 192 register file macros
``mct_rr_walk_array``      small  none     config ready
``mct_cb_buffer``          large  20,683   config ready, 96 macros, route expected at 15 to
                                           20 GB
``mct_cb_buffer``          small  11,408   laid out with 48 macros, missed hold at BC by
                                           12.7 ps after two attempts
``mct_bnd_store``          large  165,692  laid out at 2 engines only
``mct_bnd_store``          small  31,619   laid out at 2 engines with the large build
``mct_bnd_store_gather``   large  none     config ready at 40 bits a value (12,468 cells)
``mct_bnd_store_scatter``  large  none     config ready at 40 bits a value (13,529 cells)
``mct_ext_mem``            large  1,696    64 macros, stopped in its first route pass at
                                           11.5 GB, config at 45 % not run
``mct_ext_mem``            small  1,087    config ready at 45 %, 48 macros
``mct_iter_ctrl``          large  118,905  laid out by units, the top's own logic has none
``mct_iter_ctrl``          small  109,991  laid out by units, the top's own logic has none
``mct_iter_block``         large  none     contexts 1 to 3 have no layout of their own
``mct_regs_queues``        large  61,667   laid out by units, route stopped at over 20 GB
``mct_regs_queues``        small  40,852   laid out by units
``mct_desc_ctx``           large  71,973   laid out by units, head registers and accept
                                           select have none
``mct_desc_ctx``           small  72,445   laid out by units, head registers and accept
                                           select have none
``mct_axi_dma``            large  46,813   laid out as its two engines, missed hold by
                                           15.4 ps as one block
``mct_dma_read``           large  26,277   missed hold by 18.0 ps, second attempt not run
``mct_enc_matrix``         large  83,018   flop matrices, config ready at 32 rows and half
                                           the window
``mct_enc_matrix``         small  83,018   the same module as in the large build
=========================  =====  =======  ====================================================

The counts are not all of one kind. The encoder matrices are counted in Yosys
generic gates after flattening, the small register file in the whole-design
synthesis, the large register file and context unit in ASAP7 cells from the
layout flow's synthesis, and the small context unit as the sum of its units
after that synthesis.

Gate-level test
---------------

``make gls BLOCK=siso`` and ``make gls BLOCK=qpp`` run a netlist of one SISO
engine or of the decoder's QPP address unit (16 lanes, as in the large build)
through the unit bench of that block. They take the routed netlist that
``make pnr`` writes for the large build, and ``NETLIST=<file>`` points them at
another one. A missing netlist fails the target. The target is not part of
CI.

Verilator builds the flops of the ASAP7 Verilog cell models with blocking
assignments (see Whole small build below), so Yosys first reads the cell
functions from the platform's Liberty files (RVT, typical corner), flattens
the netlist into them and writes it out again. The unit bench is then built on
that netlist in place of the RTL, with the project's models of the fakeregfile
macros, and makes the same checks as in the unit suite. Only the build rule
differs. It leaves out the bound checker of the replaced module, whose
internal signals are gone, and in the QPP bench the two permutation networks
stay RTL. The simulation has no delays, so it says nothing about timing.

Icarus Verilog then runs the netlist as the flow wrote it, with the
platform's own cell models (the ``*RVT*.v`` files and ``empty.v``), starting
from unknown state. A small testbench per block in ``dv/gls`` checks that the
control outputs are known (not X) from reset on:

==========  ==============================================================================
block       checks
==========  ==============================================================================
siso        ``out_valid``, ``out_last``, ``out_beta_valid``, ``out_alpha_valid`` and
            ``idle`` in every cycle through reset, eight idle cycles and one window of
            20 steps, every data output while its valid is asserted, then 20 output
            steps, one beta and one alpha, and ``idle`` at the end
qpp         ``state``, ``row_even`` and ``sub_even`` (reset flops) through reset, all
            outputs after ``cmd_init`` and through eight forward and eight backward
            commands, and the step field at 16 and back at 0
dma_read    the request readies, read valids, ``idle``, ``m_axi_arvalid`` and
            ``m_axi_rready`` in every cycle through reset, eight idle cycles and one
            one-beat read of client 1, the AR fields and the beat it hands back, and
            ``idle`` before and after it
dma_write   the request and beat readies, response valids, ``idle``, ``m_axi_awvalid``,
            ``m_axi_wvalid`` and ``m_axi_bready`` in the same way, with one one-beat
            write of client 2, its AW and W fields and its response
==========  ==============================================================================

The QPP unit has no valid or idle output, and its odd-step registers are not
reset, so ``row_odd`` and ``sub_odd`` are checked only once ``cmd_init`` has
loaded them.

Results
~~~~~~~

The first runs were made before the routed netlists were ready, on the
netlists of the earlier stages, and the last two rows of the table are the
routed ones. The SISO engine ran after placement, after clock tree synthesis
and after global routing of ``make pnr``, with netlists written from its
databases by OpenROAD's ``write_verilog``, as the flow writes ``6_final.v``.
From clock tree synthesis on, the netlist has 309 clock buffers between
``clk`` and the flops. The QPP unit ran on the netlist of the synthesis step
of ``make pnr``, because its layout had not started then. Both blocks also
ran on a netlist from the flow's synthesis step alone, with a configuration
of our own that read only the block's sources.

====================================================  ====================  ===========
netlist                                               unit bench            reset check
====================================================  ====================  ===========
``mct_siso``, synthesis step alone                    72 passed, 0 failed   passed
``mct_siso``, ``make pnr`` after placement            72 passed, 0 failed   passed
``mct_siso``, ``make pnr`` after clock tree           72 passed, 0 failed   passed
``mct_siso``, ``make pnr`` after global routing       72 passed, 0 failed   passed
``mct_qpp_agu``, 16 lanes, synthesis step alone       6 passed, 0 failed    passed
``mct_qpp_agu``, 16 lanes, ``make pnr`` synthesis     6 passed, 0 failed    passed
``mct_siso``, routed ``6_final.v``                    72 passed, 0 failed   passed
``mct_qpp_agu``, 16 lanes, routed ``6_final.v``       6 passed, 0 failed    passed
``mct_qpp_agu`` with ARP, routed ``6_final.v``        12 passed, 0 failed   passed
``mct_siso`` with duo-binary, routed ``6_final.v``    168 passed, 0 failed  passed
====================================================  ====================  ===========

Each SISO bench run before the duo-binary datapath made all its 72 tests with
18,530 checks. The QPP bench ran its 16-lane build, which covers every P from
1 to 16. Its 4-lane build (the small build) was not run, because the target
covers the large build only. The tail beta bench and the RAM wrapper bench
were not run either, since their units are not part of these netlists.

The routed ``6_final.v`` of both blocks passed ``make gls`` with its default
netlist. The runs in the table are of the second layouts, made with the
port budgets that include the clock insertion delay, and took about 10
minutes for the QPP unit and 5 for the SISO engine. The first layouts' netlists
had passed the same runs before (661 s and 361 s).

To make sure that the bench really runs the netlist, a copy of the flattened
SISO netlist with one bit of ``out_ext`` inverted was run as well, and all 72
tests failed. Started without reset, the reset checks of both blocks fail.

The QPP unit's layout with its ARP mode ran the bench's twelve tests, six of
them on the ARP mode (validation, interleaved and natural order, lane counts,
the worked examples and an LTE block after an ARP block), in 7.4 minutes
with a largest process of 1.3 GB.
The SISO engine's layout with its duo-binary datapath ran all 168 tests of
its bench, 72 LTE and 96 duo-binary, with 43,697 checks, in 4.1 minutes with
a largest process of 2.0 GB. Its reset check first had to be brought up to
the engine's ports, because it still drove no ``cfg_code`` and 8-bit
extrinsic halves, and it runs with the LTE code.

On this machine, shared with other builds, one ``make gls`` took 6 to 11
minutes for either block. Most of it is the Verilator build, and the QPP
bench itself runs for about 7 minutes.

Units of the DMA master and the context unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls BLOCK=<unit>`` also takes any block in the Makefile's
``GLS_BLOCKS`` list, from the layout of the build that ``BUILD`` names. The
list holds the DMA engines, the context units, ``mct_regs_apb`` and the units
of rate recovery, iteration control, the boundary store and the encoder (see
Other laid-out units below). For a unit of the DMA master or of the context
unit, the target works as follows. The unit's netlist is
flattened in the same way and replaces its RTL in the block's own bench
(``dv/unit/dma`` or ``dv/unit/ctx``), while the other units stay RTL, and the
bench runs only that build's bus width and parameters. Two bound checkers are
left out where they cannot work. The DMA checker samples the AXI outputs at
the first clock edge in reset, before any reset edge has cleared the cell
flops, so a netlist fails it from the models' start values alone. The bench
itself checks the same outputs after every clock in reset. The context
unit's checker reads flops inside the job tables and the retire unit by
name, so it is left out when one of those three is the netlist. The DMA
engines have reset checks in ``dv/gls`` (see the table above). The context
units have none, and the target prints that it has no reset check for them.

====================================================  ====================  ===========
netlist                                               unit bench            reset check
====================================================  ====================  ===========
``mct_dma_write``, ``make pnr`` synthesis             6 passed, 0 failed    passed
``mct_dma_read``, ``make pnr`` synthesis              not run               passed
``mct_desc_ctx_fetch``, ``make pnr`` synthesis        28 passed, 0 failed   none
``mct_dma_write``, routed ``6_final.v``               6 passed, 0 failed    passed
``mct_desc_ctx_check``, routed ``6_final.v``          28 passed, 0 failed   none
``mct_desc_ctx_setup``, routed ``6_final.v``          28 passed, 0 failed   none
``mct_desc_ctx_enc``, routed ``6_final.v``            28 passed, 0 failed   none
``mct_desc_ctx_fetch``, routed ``6_final.v``          28 passed, 0 failed   none
``mct_desc_ctx_retire``, routed ``6_final.v``         28 passed, 0 failed   none
====================================================  ====================  ===========

All of these are large-build netlists. The synthesis rows were run by hand
with ``NETLIST=`` on the netlist of the flow's synthesis step while the
layouts ran. The read engine's reset check there was run in Icarus alone,
without the bench. Its routed netlist has been run since (see below).

Other laid-out units
~~~~~~~~~~~~~~~~~~~~

The routed netlists of the layouts under Units and reduced sizes ran through
their unit benches by ``make gls BLOCK=<block>`` (with ``BUILD=small`` for the
small build), except where the table says the run was made by hand. A unit
at a reduced size runs only the cases that fit that size.

==================================================  =====  ===================================  ======
netlist                                             build  unit bench                           reset
                                                                                                check
==================================================  =====  ===================================  ======
``mct_dma_read``                                    large  DMA, 6 of 6                          passed
``mct_desc_ctx_jobs`` (2 slots)                     large  context, 27 of 28                    passed
``mct_desc_ctx_jobs`` (2 slots)                     small  context, 27 of 28                    not recorded
``mct_desc_ctx_setup``, ``_enc``, ``_fetch``,       small  context, 28 of 28 each               not recorded
``_retire``
``mct_regs_apb``                                    both   register file, 27 of 27              passed
``mct_regs_perf``, by hand                          both   register file 27 of 27, statistics   not recorded
                                                           4 of 4
``mct_rr_hout_write``, ``_llr_align``,              both   rate recovery, 63 of 63 each         passed
``_db_fill``
``mct_rr_walk_array``                               large  rate recovery, 63 of 63              passed
``mct_rr_job_seq``                                  both   rate recovery, 63 of 63 each         passed
``mct_rr_deint_stream``                             small  rate recovery, 63 of 63              passed
``mct_iter_seq``, ``mct_iter_block``                large  decoder, 66 cases                    passed
``mct_iter_block``                                  small  decoder, 42 cases                    passed
``mct_iter_post``                                   small  decoder, 42 cases                    passed
``mct_iter_post``                                   large  decoder, 66 cases                    passed
``mct_iter_hd_plane``                               small  hard-decision store, 18 cases        none
``mct_iter_hd_plane``                               large  hard-decision store, 42 cases        not recorded
``mct_bnd_store`` (2 engines, both attempts)        large  decoder, 95 cases each               passed
``mct_bnd_store_gather``, ``_scatter``              small  5,000 random vectors each            not recorded
``mct_enc_trellis``, ``_staging``, ``_output``      large  encoder, 32 of 32 each               passed
``mct_enc_output``                                  small  encoder, 32 of 32                    passed
``mct_enc_select`` (half window)                    both   encoder, 28 cases                    none
``mct_enc_input`` (quarter store)                   both   encoder, 9 cases                     none
==================================================  =====  ===================================  ======

Every listed case passed. The job table's netlist fails ``abort_waiting`` in
both builds, because that test needs more than 2 slots, and the RTL at 2
slots fails it the same way. The performance counters' netlist ran by hand,
because ``make gls`` has no path for the register units other than
``mct_regs_apb``. The decoder cases of iteration control cover every packed
case, K = 6,144, the stop rules, fences and output write errors. The small
``mct_iter_seq`` is the same module, and its netlist passes the small bench
too. The hard-decision plane's netlist checks its buffer 1 twin through an
inverted buffer select. The boundary store's 95 cases are all the decoder
bench cases that the RTL passes at 2 engines. The lane networks are checked
against the lane map, with no vector wrong. The selection stage leaves out
the rate and throughput checks, because half the window halves the rate, and
the input stage runs the 9 cases that fit its store (K up to 1,008 and N up
to 212). The input and selection stages have no reset check, and no reset
check result was recorded for the rows marked "not recorded".

Whole small build
~~~~~~~~~~~~~~~~~

``make gls-top`` takes the netlist that ``make synth BUILD=small`` writes
(``build/synth_small/mct_top.v``, or another one with ``NETLIST=<file>``) and
runs two tests of the top-level CI list on it, ``decode_harq`` (HARQ store and
combine, with a chain of three K = 6,144 jobs on one buffer) and ``encode``
(23 encode jobs on four queues, INVALID ones included). It then runs a reset
check from X on the whole netlist in Icarus. ``GLS_TOP_TESTS`` picks other
tests. The target is not part of CI, and a missing netlist fails it.

The netlist keeps the hierarchy of the synthesis, one module for every set of
identical ones. The macros behind the RAM wrappers are simulated by our models
in ``dv/gls/mct_macro_models.sv``, with one read and one write port for the
register files and a single port for the fakeram7 shapes. Their read data is
defined only in the cycle after a read, as the wrappers assume, and is X in
every other cycle. Verilator turns that X into a random value, so a user that
relies on the data holding fails. A RAM wrapper that stayed in flops is
replaced by a behavioural model of its ports in the same way, because on a
chip such an array would be a macro too. In the small build's netlist of
this release every RAM wrapper is built from macros, so none is replaced.

Icarus runs the standard cells on the platform's ``*RVT*.v`` models, whose
flops are UDPs. Verilator 5.052 builds these models as well, but it turns the
clock edge of a sequential UDP into blocking assignments, so a process that
reads the flop later in the same edge sees its new value. Verilator puts such
readers first where it can, but it did not for a loop of two flops or for the
descriptor fetch beside the DMA master's netlist (see the results below). For
the Verilator builds the target therefore writes cell models from the
platform's Liberty files (RVT, typical corner) with Yosys, one module per
cell, whose flops use nonblocking assignments as the RTL does. The netlist
keeps its hierarchy, except the encoder's (see below).

Verilator cannot build the whole netlist on our machine. It holds 871,267
distinct cells, and Verilator needed about 20 kB a cell on a single module
(950 MB for the 46,607 cells of bit selection). We tried Verilator's
hierarchical blocks, but every block's run reads the whole netlist again. The
planning run reached 8.3 GB and the first two block runs 5 GB each, the
machine ran out of free memory, and we stopped the build. So the target builds
the testbench on the RTL with one unit of ``mct_top`` replaced by its netlist
at a time, for each of its eight units. The unit's part of the netlist is cut
out of the whole one, and every module below the unit is renamed so that it
cannot clash with an RTL module. The unit's bound checker is left out with its
RTL, and the parameters that ``mct_top`` passes to it are dropped. The
testbench reads only the ports of ``mct_top``, so the tests rely on its
port-level checks, which compare every completion record, output byte and
HARQ-out byte with the reference model.

Icarus runs the whole netlist (``dv/gls/tb_top_reset.sv``), which takes about
11 GB to compile. The bench holds reset for six cycles from X and checks that
PREADY, the AXI valids and readies and irq are low in reset. After reset it
checks in every cycle that PREADY, PSLVERR, BREADY and RREADY are known and
that irq and the AXI valids are low, and it reads ID, VERSION, BUILD and
STATUS against their reset values and an unmapped address for PSLVERR. The W
payload (WDATA, WSTRB and WLAST) comes from a register slice without reset,
so it is X until the first write beat, which AXI allows while WVALID is low.
WLAST is therefore checked only while WVALID is asserted. A first run that
checked WLAST in every cycle failed on it.

Verilator's front end had not finished the encoder's part of the netlist
(332,142 cell instances in 13 modules, in the netlist before this one) after
50 minutes at 3.2 GB. The target therefore has
Yosys read the same Liberty cell models and the encoder's part, run ``proc``
and ``flatten``, drop unused wires and write it as one module
(``GLS_FLATTEN`` names the units this applies to, the encoder by default).
The macros stay instances of their models. The cells' logic and flops are
unchanged, written out as assignments and ``always`` blocks in place of
cell instances. Yosys takes about 7 minutes and 9.2 GB, and Verilator then
builds the flat module in 8 to 13 minutes at 4.6 GB.

The netlist of these runs came from ``make synth BUILD=small`` on the current
RTL, with the duo-binary mode wired at the top.

=========================  ==========================  ==========================
unit as netlist            ``decode_harq``             ``encode``
=========================  ==========================  ==========================
``mct_reset_sync``         passed (15,364 cycles)      passed (5,814 cycles)
``mct_cb_buffer``          passed (15,364 cycles)      passed (5,814 cycles)
``mct_axi_dma``            passed (15,364 cycles)      passed (5,814 cycles)
``mct_regs_queues``        passed (15,364 cycles)      passed (5,814 cycles)
``mct_desc_ctx``           passed (15,364 cycles)      passed (5,814 cycles)
``mct_rate_recovery``      passed (15,364 cycles)      passed (5,814 cycles)
``mct_encoder``            passed (15,364 cycles)      passed (5,814 cycles)
``mct_decoder``            passed (15,364 cycles)      passed (5,814 cycles)
=========================  ==========================  ==========================

Every passing run took exactly as many cycles as the RTL run of the same test
with the same seed. The reset check from X on the whole netlist passed all
its 520 checks.

The earlier runs of this target used the platform's cell models in Verilator
too. The reset synchronizer, code block buffer, register file and context unit
passed with them, but with the DMA master's netlist every descriptor came back
wrong and each job completed INVALID, although the same netlist passed the DMA
unit bench. To see the first wrong beat without changing Verilator's order, a
temporary probe in the testbench read the model's variables after each rising
edge. In ``decode_harq`` the descriptor client's read buffer wrote the same
four beats to the same addresses as the RTL (cycles 62 to 65), but the
descriptor fetch assembled beats 1, 2 and 3 in the places of beats 0, 1 and 2.
In the generated code the fetch's RTL process ran after the blocking updates
of the flops of the buffer's output FIFO, so it saw the FIFO after the pop. A
build with ``--trace`` orders the code differently and passed, which is why a
run with trace lines had passed once. Two DFFHQx4 cells wired as a two-bit
Johnson counter show the fault alone. Verilator runs them with a period of 2
on the platform's models and with the period of 4 of the RTL on the Liberty
models. On the Liberty models the DMA master's netlist passes both tests, and
the DMA unit bench built by hand on the same netlist passes its 6 tests at
three random initial states. Every unit in the table was run again on these
models.

The table comes from two runs of the target on this netlist, beside
layouts and other builds. The first, before the encoder was flattened, ran
the seven other units and the reset check, and the second ran all eight
units. In the second the decoder's build stopped when the machine's disk
filled up before the reset check, so the reset check and the decoder were
each run on their own again (``GLS_UNITS``). Every unit and the reset check
passed in each run that finished them. A unit took 0.6 to 2.6 minutes to build,
with a largest process of 0.4 to 1.9 GB. Rate recovery took 31 to 37 minutes
and 4.2 GB, the decoder 19 minutes and 8.2 GB (58 minutes in its rerun beside
CI and the whole mutant table), and the encoder 6.7 minutes of
flattening and 8 to 13 minutes of build. Both tests ran in under 6 s. The
Icarus compile of the whole netlist took 2.8 to 3.2 minutes and 10.9 GB, and
the reset check ran in 1.3 to 1.6 minutes at 4.2 GB.

Not run yet
-----------

The units listed under Not laid out have no layout, and those marked "config
ready" there have a configuration that was not run. The second attempts of
the DMA read engine and the boundary store were not run, so both still miss
a target. No unit laid out at a reduced size has a full-size layout of its
current RTL, and ``make gls-top`` was not run with any encoder stage. Placement, routing
and a clock tree have not been run on the whole design.

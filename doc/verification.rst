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
regs (stats)       ``mct_regs_stats``                          every snapshot word, every cycle, against a
                                                               cycle model under random records, snapshots
                                                               and clears, with runs of back-to-back records
                                                               of one queue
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
regs_header           the software register header against the block: every address it
                      names answers, reset values and fields through its masks and
                      shifts, descriptor and record layouts against the model, and five
                      records of different kinds read back through the header
reg_tables            staging and APPLY of the global tables
reg_doorbell          doorbell checks with wrap-bit indices and a full ring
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
decode_lanes          one block for every lane count P from 1 to 16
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
decode_harq_m128      HARQ input bytes of -128
stress_1 to stress_3  seeded random traffic and queue commands (see below)
dma_errors            SLVERR and DECERR on every data channel
fetch_error           descriptor read error
cpl_write_error       completion write error pauses the queue
cpl_write_decerr      the same with DECERR
reset_traffic         reset in mid-traffic with the memory side, APB access in the
                      first cycle after reset, then a clean job
fence_decode          one block unfenced, fenced mid half-iteration and on one engine
fence_running         fences of one engine, four engines and all but one, each set
                      while a block runs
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
encode_abort_stages   abort of one encode job in bit selection and of the next waiting
                      to copy into the matrices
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

Formal proofs
-------------

``make formal`` proves properties of the small units that the top-level
tests reach only by chance: order, nothing lost or duplicated, exclusive
grants and progress within a bound. Each harness in ``formal/`` instantiates
one unit at a small size and turns free inputs into legal stimulus by masking
(no pop when empty, no write beyond the client's share, commands only inside
the lane), so the only assumption is reset in the first cycle. Data carried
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

The last run of ``make formal`` gave these results. Run times are for one
proof, with the machine shared with other builds. The whole target, with the
14 proofs and 14 Verilator runs one at a time (``JOBS=1``), took 13 minutes.

======================  ==============================================  ==============  ====================  ======  =====
module                  properties                                      size            proof                 result  time
======================  ==============================================  ==============  ====================  ======  =====
``mct_fifo``            every pop returns the oldest entry, occupancy   depth 3         abc pdr, unbounded    pass    2 s
                        equals pushes minus pops, never full and
                        empty together, count at most the depth
``mct_fifo``            the same                                        depth 4         abc pdr, unbounded    pass    6 s
``mct_dma_rr_arb``      grant only to a requester, one grant at most,   3 requesters    abc pdr, unbounded    pass    1 s
                        a grant whenever there is a request, the last
                        winner has the lowest priority, a waiting
                        requester is passed over at most
                        (requesters - 1) times
``mct_dma_rr_arb``      the same                                        4 requesters    abc pdr, unbounded    pass    1 s
``mct_dma_splitter``    burst length 1 to 16, no burst crosses a 4 KB   32-byte beat    k-induction, depth 8  pass    3 s
                        page, bursts continue the request in address
                        order and end on its last beat with the last
                        flag, idle exactly when nothing is owed,
                        output held while not ready, at most one
                        bubble cycle
``mct_dma_splitter``    the same                                        16-byte beat    k-induction, depth 8  pass    3 s
``mct_dma_rd_buffer``   beats leave in write order, nothing lost or     3 words         abc pdr, unbounded    pass    11 s
                        duplicated, valid only with data held, empty
                        exactly when nothing is held, a held beat is
                        offered within two cycles
``mct_dma_rd_buffer``   the same                                        4 words         abc pdr, unbounded    pass    10 s
``mct_regs_wrr``        accepts only a queue that was eligible, at      3 queues        abc pdr, unbounded    pass    33 s
                        most weight acceptances in a row while
                        another queue is eligible, at most five
                        cycles without an acceptance while a queue is
                        eligible, a queue that stays eligible is
                        passed over at most 15 (queues - 1) times
``mct_regs_wrr``        the same                                        4 queues        abc pdr, unbounded    pass    107 s
``mct_qpp_agu``         row and sub-block index of both steps of        K 120, P 3      abc pdr, unbounded    pass    87 s
                        every lane equal pi, for any order of init,
                        forward, backward and load inside the lane,
                        distinct sub-blocks across the lanes, a
                        forward followed by a backward restores the
                        state
``mct_qpp_agu``         the same                                        K 104, P 2      abc pdr, unbounded    pass    228 s
``mct_dma_slice``       beats leave in order, nothing lost or           4-bit data      abc pdr, unbounded    pass    1 s
                        duplicated, valid exactly when data is held,
                        at most two entries, output held while not
                        ready, input ready except after a stalled
                        cycle
``mct_dma_read``        every client's credit at most its share,        32-bit bus      BMC, depth 16         pass    33 s
                        credit plus beats granted and not yet taken
                        equals the share
``mct_regs_ring``       SQ_TAIL, CQ_HEAD, the sizes and the completion  2 queues,       abc pdr, unbounded    pass    95 s
                        indices equal a wrap-bit reference, doorbells   rings of 1 to
                        and ring moves refused exactly by the           4 entries
                        interface rules, a refused write changes no
                        field, a free slot exactly when fewer than
                        size slots are reserved past CQ_HEAD (so an
                        empty and a full ring differ), slots written
                        and jobs in flight match, no ring holds more
                        than its size
``mct_regs_ring``       the same                                        1 queue, rings  abc pdr, unbounded    pass    78 s
                                                                        of 1 to 8
``mct_regs_ring``       the same, with doorbells in the cycle of an     1 queue, rings  abc pdr               fail    10 s
                        acceptance of their queue                       of 1 to 4
``mct_regs_ring``       the same, with CQ_HEAD writes a full ring past  1 queue, rings  abc pdr               fail    9 s
                        CQ_TAIL                                         of 1 to 4
``mct_regs_flush``      flush busy rises only on a flush command and    2 queues, SQ    abc pdr, unbounded    pass    2 s
                        pauses the queue, a flush ends only with        ring of 2, 2
                        SQ_HEAD equal to SQ_TAIL, every slot written    CQ slots
                        and no doorbell moving SQ_TAIL in that cycle,
                        and it ends in the next cycle once these hold
                        without a SQ_TAIL access, flush acceptances
                        only with a descriptor and a free slot, pause
                        and resume pending equal a reference, abort
                        pulses only outside a flush
``mct_regs_flush``      the same                                        1 queue, SQ     abc pdr, unbounded    pass    1 s
                                                                        ring of 4, 3
                                                                        CQ slots
======================  ==============================================  ==============  ====================  ======  =====

The splitter proof reads four internal registers in helper assertions, so
that induction closes. The read engine is too large for an unbounded proof,
and a run to depth 24 was still solving step 17 after seven minutes, so its
proof is bounded at 16 cycles, enough for a request to pass from the client
to the memory and back. Its memory model answers bursts in address order and
does not interleave IDs. The QPP unit is proved for two interleaved
configurations and not for natural order.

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

The ring harness drives ``mct_regs_ring`` the way the APB port does, with one
access every other cycle, any byte strobes and index values that are mostly
small. Its reference holds every index and size from the interface rules and
plays the context unit, which advances SQ_HEAD on acceptance and clears it on
a ring move. An acceptance needs an enabled or flushing queue, a descriptor
and a free completion slot, and a record is written back only after it was
taken. Sizes are written as 0 to 2 (0 to 3 for one queue) or as the refused 13
to 15. We read "beyond 2·size" as an index of 2·size or more, and "passes
CQ_TAIL" as CQ_TAIL not lying between the new head and the reserved slots.
The six ring and flush rows of the table come from one run of those proofs
with ``scripts/run_formal.py`` and their names, two at a time.

The flush harness plays SQ_HEAD, SQ_TAIL and its doorbells under the SQ_TAIL
rule, a count of reserved completion slots, and the arbiter. The arbiter
decides a cycle ahead and leaves five quiet cycles after each acceptance, as
``mct_regs_wrr`` does. A resume written during a flush
must leave the queue paused until the flush ends and then clear the pause. A
pause write or a failed completion write cancels it. The interface document
does not say what a failed completion write does to a pending resume, and we
expect it to cancel it because the write must leave the queue paused.

Two cases fail on the design and are listed in ``dv/known_failures.txt``.
The two passing ring proofs leave them out of their stimulus, and the proofs
``regs_ring_race`` and ``regs_ring_head`` put one of them back each.

* A doorbell in the cycle of an acceptance of its queue is checked against
  the indices before the acceptance. For example, with a ring of two entries,
  SQ_HEAD 0 and SQ_TAIL 1, an acceptance and a write of SQ_TAIL = 0 in the
  same cycle leave SQ_HEAD at 1 and SQ_TAIL at 0 with no PSLVERR. The ring
  then reads as three descriptors. A CQ_HEAD write that moves the head back
  in the cycle of an acceptance can reserve more slots than the ring holds in
  the same way. The random simulation of this proof did not meet the case in
  200,000 cycles, so only the proof is listed.
* With every completion slot reserved and none written, a CQ_HEAD write of
  CQ_TAIL + size is taken. For example, with a ring of one entry, CQ_TAIL 0
  and one slot reserved, a write of CQ_HEAD = 1 gets no PSLVERR. The ring
  then looks empty while a completion is still owed, so the next acceptance
  can reserve the slot that is about to be written. The check compares the
  distance from the new head to CQ_TAIL with the ring size, and that distance
  cannot tell this head from one a full ring behind CQ_TAIL.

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
The target now splits the generated code into files of about 20,000
statements and functions of about 2,000 (``--output-split`` and
``--output-split-cfuncs``), and compiles them with one job per core under
``nice``. Set ``COVERAGE_JOBS`` to use fewer. It also compiles with ``-O1``
instead of ``-O2``, which took one of the largest generated files from 93 to
51 seconds at the cost of slower tests. Note that the simulator is rebuilt
only when a source changes, so a change of these options needs a removed
``build/coverage/<build>/sim``.

Results
~~~~~~~

The figures below come from one run of each build over the CI list of 53
tests, in which every test passed. The two builds ran side by side on this
machine while it was shared with other builds (load average near 30 on eight
cores). The large build took 11 minutes to build and its tests 4, and the
small build took 7.5 minutes to build and its tests 2.5.

=======================  ===================  ===================  ===================  ===================
unit                     large line           large branch         small line           small branch
=======================  ===================  ===================  ===================  ===================
``mct_regs_queues``      98.7 % (149/151)     98.8 % (170/172)     98.7 % (149/151)     98.8 % (170/172)
``mct_desc_ctx``         97.1 % (166/171)     99.4 % (314/316)     97.1 % (166/171)     99.1 % (313/316)
``mct_axi_dma``          90.0 % (63/70)       100 % (200/200)      90.0 % (63/70)       100 % (200/200)
``mct_rate_recovery``    98.1 % (206/210)     99.1 % (331/334)     98.1 % (206/210)     99.1 % (331/334)
``mct_cb_buffer``        100 % (6/6)          100 % (18/18)        100 % (6/6)          100 % (18/18)
``mct_decoder``          97.8 % (306/313)     98.1 % (461/470)     97.8 % (306/313)     98.1 % (461/470)
``mct_encoder``          96.9 % (188/194)     95.8 % (293/306)     96.9 % (188/194)     95.1 % (291/306)
``mct_reset_sync``       100 % (1/1)          100 % (2/2)          100 % (1/1)          100 % (2/2)
package functions        100 % (5/5)          75.0 % (3/4)         100 % (5/5)          75.0 % (3/4)
total                    97.2 % (1090/1121)   98.4 % (1792/1822)   97.2 % (1090/1121)   98.2 % (1789/1822)
=======================  ===================  ===================  ===================  ===================

Both builds count the same lines and branches, because the instances of a
generate loop share their points. Most lines never reached are the flush
branch of ``mct_fifo`` in instances whose flush input is tied low. Block
coverage says nothing about toggles or expressions, which were not measured.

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
  wraps. The filler points count jobs with F above 0.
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
that only ``abort_retiring`` reaches a retiring block. The retiring step of
``abort_stages`` writes its abort after the first B response of the output,
and by then the decoder has already reported the block. The table names up
to three tests per build, directed tests first.

===============================  ======================  ==================================  ==================================
point                            measured in             large build                         small build
===============================  ======================  ==================================  ==================================
cpl_ok                           testbench               abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         49 more                             49 more
cpl_invalid                      testbench               decode_harq_m128, encode, qstat     decode_harq_m128, encode, qstat
                                                         and 8 more                          and 8 more
cpl_aborted                      testbench               abort_harq_partial, abort_stages,   abort_harq_partial, abort_stages,
                                                         encode_abort and 6 more             encode_abort and 7 more
cpl_flushed                      testbench               encode_abort, flush,                encode_abort, flush,
                                                         flush_one_slot and 9 more           flush_one_slot and 9 more
cpl_dma_error                    testbench               dma_errors, encode_dma, qstat       dma_errors, encode_dma, qstat
cpl_fetch_error                  testbench               fetch_error, qstat, queue_retire    fetch_error, qstat, queue_retire
invalid_op                       testbench               validation                          validation
invalid_k_range                  testbench               encode, validation                  encode, validation
invalid_f1_even                  testbench               qstat, queue_retire, queues and 5   qstat, queue_retire, queues and 5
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
invalid_iter                     testbench               validation, stress_2, stress_3      validation, stress_2, stress_3
invalid_scale                    testbench               validation                          validation
invalid_align                    testbench               encode, validation                  encode, validation
dma_error_llr_slverr             testbench               dma_errors, qstat                   dma_errors, qstat
dma_error_llr_decerr             testbench               dma_errors                          dma_errors
dma_error_harq_in_slverr         testbench               dma_errors                          dma_errors
dma_error_harq_in_decerr         testbench               dma_errors                          dma_errors
dma_error_harq_out_slverr        testbench               dma_errors                          dma_errors
dma_error_harq_out_decerr        testbench               dma_errors                          dma_errors
dma_error_output_slverr          testbench               dma_errors                          dma_errors
dma_error_output_decerr          testbench               dma_errors                          dma_errors
dma_error_enc_in_slverr          testbench               encode_dma                          encode_dma
dma_error_enc_in_decerr          testbench               encode_dma                          encode_dma
dma_error_enc_out_slverr         testbench               encode_dma                          encode_dma
dma_error_enc_out_decerr         testbench               encode_dma                          encode_dma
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
dec_out_write_slverr             DMA checker             dma_errors                          dma_errors
dec_out_write_decerr             DMA checker             dma_errors                          dma_errors
enc_out_write_slverr             DMA checker             encode_dma                          encode_dma
enc_out_write_decerr             DMA checker             encode_dma                          encode_dma
cpl_write_slverr                 DMA checker             cpl_write_error                     cpl_write_error
cpl_write_decerr                 DMA checker             cpl_write_decerr                    cpl_write_decerr
maxlog_no_stop_no_harq           context checker         decode_algo, decode_k40,            decode_algo, decode_k40,
                                                         decode_modes and 5 more             decode_modes and 6 more
maxlog_no_stop_harq_store        context checker         decode_modes, regs_header,          decode_modes, regs_header,
                                                         stress_1 and 2 more                 stress_1 and 2 more
maxlog_no_stop_harq_combine      context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more
maxlog_crc_stop_no_harq          context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_3
                                                         and 1 more
maxlog_crc_stop_harq_store       context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_crc_stop_harq_combine     context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_stable_stop_no_harq       context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_stable_stop_harq_store    context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_stable_stop_harq_combine  context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_either_stop_no_harq       context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
maxlog_either_stop_harq_store    context checker         decode_modes, stress_1, stress_3    decode_modes, stress_1, stress_3
maxlog_either_stop_harq_combine  context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_3
                                                         and 1 more
logmap_no_stop_no_harq           context checker         abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         40 more                             41 more
logmap_no_stop_harq_store        context checker         abort_stages, decode_harq,          abort_stages, decode_harq,
                                                         decode_modes and 5 more             decode_modes and 6 more
logmap_no_stop_harq_combine      context checker         abort_harq_partial,                 abort_harq_partial,
                                                         axi_interleave, decode_harq and 8   axi_interleave, decode_harq and 8
                                                         more                                more
logmap_crc_stop_no_harq          context checker         decode_filler, decode_modes,        decode_filler, decode_modes,
                                                         decode_stop and 8 more              decode_stop and 7 more
logmap_crc_stop_harq_store       context checker         decode_modes, stress_2              decode_modes, stress_1, stress_2
                                                                                             and 1 more
logmap_crc_stop_harq_combine     context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
logmap_stable_stop_no_harq       context checker         decode_modes, decode_stop,          decode_modes, decode_stop,
                                                         stress_1 and 2 more                 stress_1 and 2 more
logmap_stable_stop_harq_store    context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
logmap_stable_stop_harq_combine  context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                         and 1 more                          and 1 more
logmap_either_stop_no_harq       context checker         decode_modes, decode_stop, qstat    decode_modes, decode_stop, qstat
                                                         and 3 more                          and 2 more
logmap_either_stop_harq_store    context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
                                                                                             and 1 more
logmap_either_stop_harq_combine  context checker         decode_modes, stress_1, stress_2    decode_modes, stress_1, stress_2
decode_rv0_below_ncb             context checker         abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         44 more                             44 more
decode_rv0_past_ncb              context checker         axi_interleave, decode_modes,       axi_interleave, decode_modes,
                                                         decode_rv and 8 more                decode_rv and 8 more
decode_rv1_below_ncb             context checker         decode_harq, decode_modes,          decode_harq, decode_modes,
                                                         decode_rv and 4 more                decode_rv and 4 more
decode_rv1_past_ncb              context checker         abort_harq_partial, decode_harq,    abort_harq_partial, decode_harq,
                                                         decode_modes and 6 more             decode_modes and 5 more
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
abort_decode_job_table           job table checker       abort_stages, flush                 abort_stages, flush, stress_3
abort_decode_shadow              job table checker       abort_stages, flush,                abort_stages, flush, stress_2 and
                                                         flush_one_slot and 1 more           1 more
abort_decode_rr_before_harq_out  rate recovery checker   abort_stages                        abort_stages, flush, qstat
abort_decode_rr_harq_out         rate recovery checker   abort_harq_partial, abort_stages,   abort_harq_partial, abort_stages,
                                                         flush and 1 more                    stress_3
abort_decode_active              iteration checker       abort_stages, flush, qstat and 2    abort_stages, flush_one_slot,
                                                         more                                flush_writes and 2 more
abort_decode_retiring            iteration checker       abort_retiring                      abort_retiring
fence_one_engine                 iteration checker       fence_running, stress_3             fence_running, stress_1
fence_four_engines               iteration checker       fence_running                       none, because four engines are all
                                                                                             of them and such a fence is
                                                                                             refused, so fence_all_but_one
                                                                                             covers three instead
fence_all_but_one                iteration checker       fence_decode, fence_running,        fence_decode, fence_running,
                                                         reg_fence and 1 more                reg_fence and 1 more
decode_p1                        iteration checker       abort_stages, axi_interleave,       abort_stages, axi_interleave,
                                                         cpl_write_decerr and 25 more        cpl_write_decerr and 25 more
decode_p2                        iteration checker       decode_lanes, decode_sizes,         decode_lanes, decode_sizes,
                                                         reconfig and 5 more                 reconfig and 5 more
decode_p3                        iteration checker       decode_lanes                        decode_lanes
decode_p4                        iteration checker       decode_lanes, validation_qpp        abort_harq_partial,
                                                                                             abort_retiring, abort_stages and
                                                                                             40 more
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
                                                         39 more
decode_k40                       iteration checker       abort_stages, axi_interleave,       abort_stages, axi_interleave,
                                                         cpl_write_decerr and 21 more        cpl_write_decerr and 21 more
decode_k6104                     iteration checker       decode_sizes, fence_decode,         decode_sizes, fence_decode,
                                                         reconfig                            reconfig
decode_k6144                     iteration checker       abort_harq_partial,                 abort_harq_partial,
                                                         abort_retiring, abort_stages and    abort_retiring, abort_stages and
                                                         23 more                             22 more
abort_encode_input               encoder checker         encode_abort                        encode_abort
abort_encode_trellis             encoder checker         encode_abort                        encode_abort
abort_encode_copy                encoder checker         encode_abort_stages                 encode_abort_stages
abort_encode_select              encoder checker         encode_abort, encode_abort_stages   encode_abort_stages
abort_encode_output              encoder checker         encode_abort                        encode_abort
sq_tail_beyond_ring              register checker        reg_doorbell                        reg_doorbell
sq_tail_past_head                register checker        reg_doorbell                        reg_doorbell
cq_head_beyond_ring              register checker        reg_doorbell                        reg_doorbell
cq_head_past_tail                register checker        reg_doorbell                        reg_doorbell
cq_head_behind_reserved          register checker        reg_cq_head_behind                  reg_cq_head_behind
flush_paused                     register checker        flush_paused, qstat, reg_ring_move  flush_paused, qstat, reg_ring_move
                                                         and 5 more                          and 5 more
flush_slot_wait                  register checker        flush, flush_one_slot,              flush, flush_one_slot,
                                                         flush_writes and 3 more             flush_writes and 1 more
flush_ring_move                  register checker        flush_writes                        flush_writes
flush_second                     register checker        flush_writes                        flush_writes
flush_resume                     register checker        flush_writes                        flush_writes, stress_1
weights_with_paused_queue        register checker        queues, stress_1, stress_2 and 1    queues, stress_1, stress_2 and 1
                                                         more                                more
irq_by_count                     register checker        irq                                 irq
irq_by_timer                     register checker        irq                                 irq
completion_ring_full             register checker        flush, flush_one_slot,              flush, flush_one_slot,
                                                         flush_writes and 3 more             flush_writes and 3 more
c_same_queue_back_to_back        statistics checker      dma_errors, encode, encode_abort    abort_stages, dma_errors, encode
                                                         and 8 more                          and 11 more
c_ok_after_ok                    statistics checker      none, because no two OK records of  encode_tables
                                                         one queue had their B responses in
                                                         consecutive cycles in this run.
                                                         The statistics unit bench takes
                                                         this case.
c_clear_with_update              statistics checker      none, because the CI list never     none, because the CI list never
                                                         clears QSTAT while records of the   clears QSTAT while records of the
                                                         queue arrive, as the testbench      queue arrive, as the testbench
                                                         cannot predict the counts across    cannot predict the counts across
                                                         such a clear. The random clears of  such a clear. The random clears of
                                                         the statistics unit bench take      the statistics unit bench take
                                                         this case.                          this case.
c_clear_with_fetch               statistics checker      none, because the CI list never     none, because the CI list never
                                                         clears QSTAT while records of the   clears QSTAT while records of the
                                                         queue arrive, as the testbench      queue arrive, as the testbench
                                                         cannot predict the counts across    cannot predict the counts across
                                                         such a clear. The random clears of  such a clear. The random clears of
                                                         the statistics unit bench take      the statistics unit bench take
                                                         this case.                          this case.
===============================  ======================  ==================================  ==================================

Whole-design synthesis
----------------------

``make synth BUILD=large`` and ``make synth BUILD=small`` synthesize
``mct_top`` with the OpenROAD flow scripts (Yosys with the slang frontend,
ASAP7 RVT cells) and time the netlist in OpenSTA at the slow corner against the
3,125 ps clock. The RAM wrappers map onto the platform's fakeram7 and
fakeregfile macros, and RAMs of 4,096 bits or fewer stay in flops. Every module
keeps its own hierarchy, so that cells and paths can be summed per unit, and
ABC maps with the flow's area script because its speed script took over 20
minutes on rate recovery alone. The script writes ``build/synth_<build>/report.txt``
and fails when a unit, a report section or a figure is missing, or when the
timing output holds a line it does not understand.

The figures below were taken on the design as it stood before the encoder,
abort, flush and per-queue statistics were added, because the large build
takes over two hours to synthesize. The current small build was synthesized
once more afterwards (see the end of this section).

Note that this is a netlist before placement. There are no wires, no buffers on
high-fanout nets and no clock tree, so every slack below is better than the
placed design will show. For the same reason only data pins are timed, and the
recovery checks of the asynchronous resets wait for the reset tree. Register to
register means flop or macro read clock to flop data pin or macro input, and a
path belongs to the unit that captures it. Cells include the macros, and area
is the Liberty cell area in square micrometres.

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

Placement, routing, the clock tree, hold checks, the fast corner, power and a
gate-level simulation have not been run. One ``make synth`` runs on one core.
The small build took about 45 minutes (39 of them in Yosys, 4 in OpenSTA) and
peaked at 4.3 GB. The large build took about 2 hours 15 minutes (1 hour 58
minutes in Yosys, 11 minutes in OpenSTA), and OpenSTA peaked near 18 GB, so it
needs a machine to itself.

Not run yet
-----------

Layout (``make pnr``) and the gate-level test of the synthesized netlist have
not been run. ``make formal`` and ``make coverage`` are not part of CI because
of their run time. The large build has been synthesized only in the state
described in the synthesis section, before the encoder was added.

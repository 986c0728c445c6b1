Design review record
====================

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. A second reading of the plan
against the requirements found four more cases (S1 to S4), the review of
the duo-binary mode found seven (D1 to D7), the review of packing small
blocks onto engine groups found eight (K1 to K8), and a reading of the
packed decoder as it landed found three more (L1 to L3), and a top-level test
of partly fenced groups found one more (L4). Each row gives the
failing case, its severity, the fix now in the design, and the test or run
that covers it. The status column says whether that test exists and passes
in the current tree; "open" means it does not yet, and says why. Every row
that is open is also a known issue in the README.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 27 20 10

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
     - status
   * - R1
     - Block n (K=6,144, poly1) runs to it_max while block n+1 (K=6,136,
       P=13, poly2) commits. The final CRC of block n either used block n+1's
       K and polynomial or held the commit back past the 64-cycle budget.
     - serious
     - Iteration control keeps a retiring context (K, P, polynomial, store
       buffer, iteration count) for the final CRC, verdict and output. The CRC
       unit and the two store buffers change hands by interlock.
     - decoder smoke bench ``retire_overlap``: K=6,144 with poly1 running
       to it_max 15, then K=6,136 (P=13 in the large build) with poly2, K=40
       and K=1,024. The bench fails unless every block after the first
       commits before the block ahead of it reports its result
     - covered, passes
   * - R2
     - With P=16 lane b+1 overwrote the boundary beta at (b+1)·384 in window
       slot 1 while lane b read it in slot 12, so results depended on the
       window count.
     - serious
     - Lane-boundary alphas and betas are latched at every half-iteration
       start. Every boundary value comes from the previous iteration, and is
       zero in the first.
     - decoder bench groups ``short`` (K=64 to 120, one window per lane)
       and ``k6144`` (12 windows per lane in the large build, 48 in the
       small one), checking every extrinsic of every half-iteration
     - covered, passes
   * - R3
     - K=6,120 gives P=15. With bank (f + floor(f/S)) mod S consecutive rows
       of a sub-block shared a bank, so the fill took about 2,655 cycles and
       the array idled.
     - serious
     - Layout bank (r + b) mod S, word floor(r/S)·P + b. Every row of all
       lanes and any S consecutive rows of one sub-block are conflict-free.
     - ``qpp`` bench groups ``interleaved``, ``row_banks`` and
       ``bank_capacity`` for every P in both builds; ``rr`` bench
       ``timing``, which fails when the fill of K=6,120 or K=4,600 takes more
       than 1.4 times that of K=6,144 (1.12 and 0.92 in the large build)
     - covered, passes
   * - R4
     - An encode head fetched while the encoder was busy blocked the next
       decode fetch.
     - serious
     - Every queue's head is prefetched and validated, and a queue is
       eligible only when the pipeline its head needs has room.
     - top ``encode_mixed``: eight K=6,144 decode jobs at six iterations,
       alone and again beside a queue of 24 K=6,144 encode jobs that keeps an
       encode head waiting; decode bits per clock must stay within 2 % and
       PERF_IDLE_MAX at most 64 in both runs (``encode_mixed_fast`` does the
       same at three iterations in the long list)
     - covered, passes
   * - R5
     - K=6,136, f1=1, f2=2 passed the parity checks but π reached only 1,680
       positions.
     - serious
     - Validation requires gcd(f1, K) = 1 and every prime factor of K to
       divide f2.
     - top ``validation`` (K=6,136, f1=1, f2=2) and ``validation_qpp``;
       ``ctx`` bench ``reasons`` (the same case) and ``qpp_pairs``
     - covered, passes
   * - R6
     - A reset in mid-burst with an unreset memory side would let stale beats
       complete old bursts.
     - serious
     - ``rst_n`` is the AXI ARESETn and the memory side resets with it. A
       quiescent status bit lets software drain first.
     - top ``reset_traffic``
     - covered, passes
   * - R7
     - The same job before and after a fence ran with P=16 and P=12 and gave
       different results.
     - serious
     - P depends on K and the build only. Lanes run in passes over the
       unfenced engines. A fence applies at a half-iteration boundary and is
       acknowledged when the engines are idle. Fencing every engine is
       refused.
     - decoder bench group ``fence``; top ``fence_decode`` and
       ``reg_fence``; the decoder checker (no work to an acknowledged
       engine)
     - covered, passes
   * - R8
     - Software moved a disabled queue's completion ring while jobs were in
       flight, and their completions landed outside the new ring.
     - serious
     - Ring base and size writes are accepted only while the queue is
       drained.
     - top ``reg_ring_move`` and ``ring_move_busy``: ring writes are refused
       while the queue is enabled, disabled with a doorbell rung, has a job
       in flight, holds a head or is flushing (``flush_writes``), and accepted
       once drained; the stress runs also try refused ring writes
     - covered, passes
   * - R9
     - A flush with one free completion slot and nine visible descriptors had
       nowhere to write its completions and blocked every queue.
     - serious
     - FLUSHED completions take slots one at a time through flush
       acceptances, each with a free completion slot. Flush busy is visible
       and resume waits for it.
     - top ``flush_one_slot``: nine descriptors flushed into a one-slot
       completion ring held full while queue 0 completes twelve jobs, flush
       busy held until CQ_HEAD moves; also ``flush`` and ``flush_paused``
       with every outcome checked by stage
     - covered, passes
   * - R10
     - The sequence 6,144, 40, 40, 6,144 idled the array about 800 cycles
       because the second long block could not load early.
     - serious
     - Job table of 8 decode jobs, two shadow slots, and a code block pool
       allocated by block size. Idle cycles are counted with the next block
       ready and not ready.
     - top ``reconfig``: mean idle per boundary reported, and the test fails
       when PERF_IDLE_MAX (the longest single idle gap with the next block
       ready) exceeds 64 cycles. Its second part runs 6,144, 40, 40, 6,144
       and fails when PERF_IDLE_NOT_READY, counted from inside the first
       decode, exceeds 64 cycles, which is where a late load of the second
       long block would show
     - covered, passes
   * - R11
     - A literal two-level Log-MAP tree in the one-cycle ACS loop put about
       five carry chains in series, 3.9 to 4.9 ns against 3,125 ps.
     - serious
     - The same tree is computed from the six pairwise differences in
       parallel, with gamma differences from the branch metric unit.
     - ``make synth-smu``: +441 ps register-to-register after synthesis
     - covered, met
   * - R12
     - With Ls+La up to 160 and Lp up to 32, the radix-4 candidate spread
       reached 576 and the modulo compare could pick the wrong winner.
     - minor
     - The a-priori sum is clamped to ±63 and the tail LLRs to ±15, which
       keeps every compare below 512 (bound in the architecture document).
     - ``siso`` bench scenarios ``saturated`` and ``one_sided`` of every
       seed; decoder bench group ``saturated``
     - covered, passes
   * - R13
     - A job with Ncb = 12,000 after one with Ncb = Kw kept the first job's
       values beyond Ncb.
     - minor
     - Positions at or beyond Ncb hold zero.
     - ``rr`` bench ``short_ncb_after_full``
     - covered, passes
   * - R14
     - A job accepted between two column permutation writes captured a table
       that was no permutation.
     - minor
     - Staging registers and one APPLY write, which checks the permutation.
     - top ``reg_tables``
     - covered, passes
   * - R15
     - An abort after 300 of 579 HARQ-out beats, with harq_in equal to
       harq_out, left a half-combined buffer that software could not detect.
     - minor
     - The completion flags a partly written HARQ buffer.
     - top ``abort_harq_partial``: aborts after 300 HARQ-out beats of a
       two-pass K=6,144 combine and after 100 beats of a one-pass one, both
       with harq_in equal to harq_out, give ABORTED with harq_partial set;
       ``rr`` bench ``abort_r15_partial``; every ABORTED decode record of
       the top tests is checked against its HARQ-out buffer and the HARQ-out
       bursts seen on the bus
     - covered, passes
   * - R16
     - A completely full ring read as empty, and a doorbell past the consumer
       index went unnoticed.
     - minor
     - Indices carry a wrap bit, and doorbells move forward only. A
       doorbell beyond the ring, past the consumer or behind the current
       index is refused with PSLVERR.
     - top ``reg_doorbell``; ``regs`` bench ``ring_checks``,
       ``cq_head_back_before_accept`` and ``sq_tail_back_held_head``;
       proofs ``regs_ring_race`` and ``regs_ring_head``
     - covered, passes
   * - S1
     - The plan used one row-column interleaver for all three streams, but
       LTE shifts the parity-2 stream by one position. Every parity-2 LLR
       would land one step off, and the model would agree with the design.
     - serious
     - The v2 offset is specified for the encoder, the null map, the
       deinterleaver and the model. The deinterleave pass keeps column 31 of
       the previous row. The model is checked against hand-derived LTE
       positions.
     - model self-check of hand-derived LTE positions (for K=6,144, v2
       position 193 carries y2(17), v2(3,093) carries d2(134) beside d0(133),
       d2(0) sits at w(16,599)), tail placement of a hand-stepped K=40 block
       and k0 per rv; ``rr`` bench; ``encoder`` bench and top ``encode``,
       ``encode_tables`` bit-exact against the model; top
       ``encode_loopback`` decodes the encoder's own output through rate
       recovery and must pass its CRC
     - covered, passes
   * - S2
     - Job B combined with harq_in equal to job A's harq_out could read the
       old buffer, because A's writes had no response yet.
     - serious
     - HARQ-in reads wait for the write responses of every earlier HARQ-out.
       The interface specification states the order.
     - ``rr`` bench ``harq_chain``, whose memory takes a write only at its
       response; top ``decode_harq`` (a chain of three on one buffer)
     - covered, passes
   * - S3
     - A head prefetched before a ring move survived it and ran from the old
       ring.
     - serious
     - Drained also requires SQ_HEAD = SQ_TAIL, no held head and no
       descriptor read outstanding.
     - top ``ring_move_flush`` and ``reg_ring_move``: a held head and a
       descriptor read in flight at the flush are dropped, and the moved
       ring's first jobs complete with their own tags
     - covered, passes
   * - S4
     - K=6,104 (P=14) needs word 195 of an extrinsic bank of 192 words, 6,272
       hard-decision bits, and K=6,040 needs 20 boundary words a bank.
     - serious
     - Extrinsic banks and code block regions of 196 words, a hard-decision
       store of 196 chunks, boundary banks of 20 words.
     - decoder bench cases ``k6104`` (P=14) and ``k6040`` (P=10) in the
       large build
     - covered, passes
   * - D1
     - N = 56 with P0 = 3 and P1 = P2 = P3 = 0 passes every other rule of the
       mode but has no circulation state, because 7 divides N. The encoder
       cannot end either constituent in the state it started from.
     - serious
     - Validation rejects N a multiple of 7 (rule 14), and the circulation
       state table has six rows, for N mod 7 = 1 to 6.
     - top-level error completions at N = 28 and N = 2,380 (``db_validation``),
       and a check that every accepted N, encoded from its circulation state,
       ends in that state (model self-test, ``encoder`` bench,
       ``db_encode_every_n``)
     - covered, passes in both builds
   * - D2
     - N = 3,036 would need 198 words a bank, more than the stores of the LTE
       layout hold.
     - serious
     - N is at most 2,400, the largest size of the IEEE 802.16 code. Up to
       that size every layout-indexed store keeps its LTE depth (at most 160
       extrinsic words, 16 boundary words and 5,120 decision bits a bank set
       in the large build, and 600, 40 and 4,864 in the small one).
     - decoder bench group ``db_large`` (N = 2,368 with P = 16 in the large
       build, N = 2,384 and 2,400 in both), top ``db_decode_sizes`` at the
       same sizes, and a top-level error completion at N = 2,404
       (``db_validation``)
     - covered, passes in both builds
   * - D3
     - N = 48 with P0 = 13, P1 = 24, P2 = 0 and P3 = 24 gives π(0..3) = 1, 14,
       27, 40. An exchange keyed on odd j exchanges natural couples 14 and 40
       instead of 1 and 27.
     - serious
     - The exchange belongs to the natural couple: position j carries couple
       π(j) with A and B exchanged when π(j) is odd. In constituent 2 it
       applies to the systematic A and B LLRs, the a-priori read (symbols 01
       and 10 exchanged), the extrinsic write and the hard decisions. The
       decoder takes the parity of π(j) from the address units, one bit a
       cycle for all lanes.
     - ``encoder`` bench cases ``db_n48_d3`` and ``db_n48_hand`` (ten output
       bits worked by hand), the mode's accuracy run (``make accuracy``), and
       a decode at N = 48 with these parameters (decoder bench ``db_n48``,
       top ``db_decode_sizes``)
     - covered, passes in both builds. ``db_n48_d3`` fails with the exchange
       keyed on j, and the decoder checker asserts that the exchange only
       happens in constituent 2 of a duo-binary block
   * - D4
     - N = 864 in the large build has P = 12 and M = 72, so a sub-block splits
       into windows of 16, 16, 16 and 24 couples, and a target stated for
       whole windows does not bound its half-iteration.
     - minor
     - Windows are 16 couples and the last window of a sub-block takes the
       remainder (16 to 31 couples). A half-iteration takes at most M + L + 14
       cycles, with L the last window's length, so 110 cycles for this block.
     - ``db_throughput_864``, which reports the half-iteration against
       M + L + 14 and fails above it
     - covered, passes in both builds: 109.0 and 189.0 cycles against 110
       and 190 in the large build, 253.0 and 637.0 against 254 and 638 in
       the small one
   * - D5
     - N = 36 with P0 = 2 and (P1, P2, P3) = (1, 2, 3) is a permutation, but a
       check of gcd(P0, N) = 1 would reject it, because gcd(2, 36) = 2.
     - minor
     - Rule 16 checks gcd(P0, N/4) = 1, iteratively as the QPP check does,
       and that the four class values (P0·c + Q(c) + 1) mod 4 differ, which
       together are the exact condition.
     - ``ctx`` bench case ``db_sizes``, which accepts this descriptor and
       rejects it with P0 = 3 (gcd 3) and with P2 = 0 (two equal class
       values)
     - covered, passes in both builds, and ``db_validation`` has the same
       cases at the top and passes
   * - D6
     - A duo-binary step holds two systematic, two parity and three a-priori
       values, 48 bits, and the window buffers hold 40 bits a step.
     - minor
     - The window buffers widen by 8 bits.
     - ``siso`` bench with duo-binary windows of 16 to 31 couples
     - covered, passes (``siso`` bench, duo-binary windows of 16 to 31
       couples in both algorithms)
   * - D7
     - Clipping each duo-binary gamma symmetrically as for the LTE code (about
       ±53) clips the channel-only metric of symbol 11, which reaches 62 for
       LA = LB = 31.
     - minor
     - The spread of the 16 gammas of a step is clipped instead, keeping three
       times the spread below 2^9 for the modulo compare.
     - the mode's accuracy run (``make accuracy``) and the ``siso`` bench at
       saturated inputs
     - covered, passes (``make accuracy``, 0.106 dB and 0.195 dB against
       limits of 0.25 dB and 0.4 dB, and the ``siso`` bench's saturated and
       saturated-channel cases)
   * - K1
     - Two K = 128 blocks (P = 4) in groups 0 and 1 of the large build both
       write hard-decision words (chunk 0, sub-blocks 0 to 3), because that
       store is addressed by chunk and sub-block, not by bank. Each
       overwrites the other's decisions, and the buffer alternation is one
       global state.
     - serious
     - A group owns the columns of its own banks in every word of both
       buffers, so a chunk of a block on G engines holds 32·G/S decisions
       (this replaces the word ranges of the first fix, which needed several
       write ports a column). Setup checks that the decisions fit the group's
       columns. The buffer select and its hold are kept per context and
       per segment. The bound checker of iteration control asserts that no
       two running blocks own one segment, and so one column.
     - ``pack_decisions`` (four small blocks of different data and stop
       rules at once, then K = 1,544 between small blocks), decoder bench
       ``pack_four`` and ``db_pack_four``, and the hard-decision store bench
     - covered, passes in both builds (``make test``: ``pack_decisions``, ``pack_four``, ``db_pack_four`` and the ``hd_store`` bench)
   * - K2
     - A K = 128 block commits into engines 4 to 7 with each engine's lane
       fixed at commit. FENCE_SET 5 then leaves lanes 0, 2, 3, 0 on the
       engines for the next half-iteration, and lane 1 is never decoded.
     - serious
     - Engines register only the block's context, algorithm, scale and code
       at commit. The lane is derived per pass from the engine's rank among
       the unfenced engines of its group.
     - ``pack_fence_rank``, decoder bench ``pack_fence_mid`` and
       ``pack_fence_commit``
     - covered, passes in both builds (``make test``)
   * - K3
     - Four groups on K = 128 need a new block every 140 cycles, and rate
       recovery paid the 100-cycle read latency once a job and took about
       200 cycles a job, so 0.7 bits a clock could not be met.
     - serious
     - Rate recovery takes the next job and issues its LLR reads when the
       front job starts its combine pass, and builds its column tables four
       columns a cycle.
     - ``rr`` bench case ``pack_stream`` (127.0 cycles a job against 140 in
       the large build) and ``pack_throughput`` in both builds
     - covered, passes (``make test``: 127.0 cycles a job in the large build and 116.1 in the small one, and 0.931 and 0.236 bits a clock against 0.7 and 0.18)
   * - K4
     - A K = 6,144 job failed by SLVERR becomes a skipped whole-array block
       that waits at the head slot for a long block to end, holding every
       ready small block behind it.
     - minor
     - A skipped block takes no group and is reported at once, in order.
     - ``pack_skip``, decoder bench ``pack_skip`` and ``db_pack_skip``
     - covered, passes in both builds (``make test``)
   * - K5
     - K = 1,544, then K = 6,144, then K = 128: the K = 128 block fits a free
       group but waits in order, and PERF_IDLE_MAX read about 2,690 cycles
       although the target held.
     - minor
     - Idle with the next block ready counts only while the head slot is
       ready and a free group of its size exists. Drain waits have their own
       counter, PERF_DRAIN_WAIT.
     - ``pack_reconfig`` in both builds
     - covered, passes in both builds (``make test``: largest idle-ready gap 2 cycles against 64)
   * - K6
     - N = 752 at G = 4 needs 188 words a bank in every bank of its region,
       so the pool holds two such blocks and each group waits for rate
       recovery after every block.
     - minor
     - G is capped so that a packed block's region takes at most a (Q + 2)-th
       of the pool, so N = 752 runs on the whole array.
     - ``ctx`` bench case ``group_rule`` over every legal K and N of both
       builds against the model's rule, and the model's self-test of the
       examples
     - covered, passes in both builds (``make test``: ``ctx`` cases ``large_group_rule`` and ``small_group_rule``, and ``model``)
   * - K7
     - FENCE_SET 5 is acknowledged, then FENCE_SET 4, 6, 7 arrives while the
       block on engines 4 to 7 runs. Reading "keeps its engines" as the
       group's engines would give engine 5 work after its acknowledge.
     - minor
     - The block keeps the effective mask it had before the write, and the
       engines it had given up stay fenced. The interface specification
       says so under Packed blocks.
     - ``pack_fence_keep``, decoder bench ``pack_fence_keep`` and
       ``db_pack_fence_keep`` with a check that no engine starts work after
       its acknowledge
     - covered, passes in both builds (``make test``)
   * - K8
     - FENCE_SET 1 applies to the block in group 0 at its half-iteration
       boundary while the block in group 1 still runs on its old mask, and
       the boundary store's lane networks have one rotation and follow the
       global mask, so one block gets wrong start values.
     - minor
     - The boundary store's lane networks compact and rotate every group on
       its own mask and shift.
     - decoder bench ``pack_fence_groups``, ``db_pack_fence_groups`` and
       ``pack_windows``, and the lane network proofs ``lane_net_*``
     - covered, passes in both builds (``make test``: the decoder bench cases). The ``lane_net_*`` proofs pass in ``make formal`` on this tree
   * - L1
     - In the small build the mixed sequence (``pack_mixed``) stopped making
       progress after its 55th submission. For 1.5 million cycles no queue's
       submission ring took a descriptor, although the large build runs the
       same seed in 67,485 cycles.
     - serious
     - The design was idle, with every ring drained (SQ_HEAD equal to
       SQ_TAIL, CQ_TAIL equal to CQ_HEAD) and no flush in progress. Every
       queue had been flushed with nothing left pending, and the testbench
       clears its own record of a flush only when a later submission or
       stop settles it, which the sequence never issued to a flushing
       queue. The sequence now settles each flush before it asks whether a
       queue takes descriptors. No RTL change was needed.
     - ``pack_mixed`` in both builds, the directed test ``flush_all_resume``, and
       further seeds of the mixed sequence in the CI list
     - covered, passes in both builds (``make test``: ``flush_all_resume``, ``pack_mixed`` and ``pack_mixed_2`` to ``pack_mixed_6``, and ``pack_mixed_long`` of ``make -C dv/tb long``)
   * - L2
     - The wait for ring room in the mixed sequence had no cycle bound, so
       the case above showed as a run that never ended instead of a failure.
     - minor
     - Every wait loop of the testbench ends in the cycle watchdog and names
       the state it waited for. The iteration control checker asserts that
       a committed block reports within a bound taken from its size,
       iterations and the memory's worst latency, and that a ready head
       slot with a free group of its size commits within a few cycles.
     - the testbench's watchdog in every wait loop, and the bound response
       assertions of the iteration control checker in every top-level and
       decoder bench test
     - covered, passes in both builds (``make test``, with the bound assertions on in every top-level and decoder bench test)
   * - L3
     - The known-failures list named the twelve ``pack_*`` top-level tests of
       both builds and the two ``*_results_any_order`` context unit tests,
       and all fourteen passed, so a regression in any of them would not
       have failed CI.
     - minor
     - The stale lines are removed, and the suite summary now fails when a
       listed test passes, naming it.
     - ``make test`` (its summary)
     - covered (``make test``: the summary was run on logs with planted passing and missing entries and failed for each)
   * - L4
     - With engines 0, 1, 4 and 5 unfenced (0 and 2 in the small build), a
       K = 128 block (K = 64) runs in group 0 in two passes, and a K = 40
       block commits into group 1 while a window of the first is open.
       Engines 4 and 5 (2) start stepping inside that window, the engine
       checker fires, and with assertions off the second block never
       completes.
     - serious
     - An engine's lane, activity, the rank given to the networks and the
       busy count follow the live owner of its segment, which is set from
       the block's setup on. The engine's own context register, loaded at
       the commit pulse, only names the block of its algorithm, scale and
       code copies, so a stale value there no longer places the engine in
       the previous block's window.
     - ``pack_fence_commit`` in both builds (the case above, more blocks in
       flight, the fence written while the first block runs, and a fence
       clear that starts a waiting block at once), and ``pack_fence_sweep``
       over fifteen fence masks in both builds
     - covered, passes in both builds (``make test``)

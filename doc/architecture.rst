Microcline-TDEC microarchitecture
=================================

Microcline-TDEC decodes and encodes LTE turbo code blocks, and the
duo-binary tail-biting blocks of DVB-RCS, for jobs that software posts in
descriptor rings. Everything runs in one clock domain
(``clk``, 320 MHz on ASAP7) with one active-low asynchronous reset (``rst_n``)
that is released through a synchronizer wrapper. This document describes the
design as built and fixes every width, rounding and saturation once. The C++
reference model follows it bit for bit, and the ports and registers are
specified in the interface specification.

Builds
------

The build is chosen by top-level parameters of ``mct_top``, set in the
build's file list. Nothing else differs between builds.

======  ============  ======  =============  =========
build   engines (S)   queues  AXI data bits  largest K
======  ============  ======  =============  =========
large   16            8       256            6,144
small   4             4       128            6,144
======  ============  ======  =============  =========

Units
-----

=====================================  =======================  =========================================================
unit                                   module                   job
=====================================  =======================  =========================================================
Register file and queue manager        ``mct_regs_queues``      APB4 slave, rings, doorbells, weighted round-robin,
                                                                completion writes, interrupt, counters
Descriptor and context unit            ``mct_desc_ctx``         head prefetch and validation, job table, setup of derived
                                                                values, shadow slots, commit, completion order
AXI4 DMA master                        ``mct_axi_dma``          read clients with one ID each, write clients, responses
Rate recovery and HARQ                 ``mct_rate_recovery``    combine pass, HARQ write-back, duo-binary
                                                                stream store, deinterleave
Code block buffer                      ``mct_cb_buffer``        banked pool of channel LLRs and tails
Decoder core                           ``mct_decoder``,         array, address units, memories, networks, iteration control,
                                       ``mct_dec_write``        window replay for the writes
QPP address unit                       ``mct_qpp_agu``          common row and per-lane sub-block index
Extrinsic memory and network           ``mct_ext_mem``,         2S extrinsic banks, registered crossbars
                                       ``mct_perm_net``
Branch metric unit                     ``mct_bmu``              radix-4 gammas, consumed as produced
State metric engine                    ``mct_smu``              radix-4 alpha and beta ACS
LLR and extrinsic unit                 ``mct_llr_ext``          a-posteriori LLRs, scaled extrinsics, hard decisions
SISO engine and array                  ``mct_siso``,            one engine per lane, lane-to-engine map, passes
                                       ``mct_siso_array``
Iteration control                      ``mct_iter_ctrl``        sequencer, hard-decision store, CRC, stop rules, output
Turbo encoder and rate matcher         ``mct_encoder``          PCCC encoder, sub-block interleaver, bit selection
=====================================  =======================  =========================================================

``mct_decoder`` groups the array, the address units, the memories and the
networks, and holds the per-bank address logic and the read and write
pipelines between them, so the many bank-level wires stay out of ``mct_top``.

Derived job values
------------------

For a decode job with block size K the decoder uses P lanes. P depends on K
and the build alone. It is the largest p not above S such that 2p divides K
and K/p is at least 32. Lane b (0 to P-1) owns trellis steps bM to bM+M-1 with
M = K/P. Each lane is cut into W = floor(M/32) windows. Windows 0 to W-2 have
32 steps, and window W-1 also takes the remainder, so it has M - 32(W-1)
steps, between 32 and 62. Every window length is even because M is even.

For example K = 6,144 gives P = 16, M = 384 and 12 windows of 32 steps in the
large build, and P = 4, M = 1,536 and 48 windows in the small build. K = 40
gives P = 1 and one window of 40 steps. K = 6,104 gives P = 14 and M = 436 in
the large build, so each lane has 13 windows and the last one has 52 steps.

Duo-binary jobs in the context unit
-----------------------------------

The context unit validates and prepares duo-binary descriptors (code = 1),
and a job that passes goes on to rate recovery and the decoder, or to the
encoder, as an LTE job does. Jobs of the two codes share the job table, the
shadow slots and the completion order.

**Validation.** A duo-binary descriptor goes through the rules in the order of
the interface specification (1, 14 to 18, 8, 19, 11, 12, 13). Most of them are
decided in the cycle the descriptor is taken, as for an LTE one. N mod 7 is
small logic. Because 8 is 1 mod 7, we add the octal digits of N and fold the
sum twice. The class values (P0·c + Q(c) + 1) mod 4 only need the low two bits
of P0 to P3 and N/2 mod 4, which is bits 2:1 of N. Two rules run over several
cycles:

* gcd(P0, N/4) = 1 uses the binary GCD of the QPP check. That loop strips
  factors of 2 from each side on its own, which is only right while one side
  is odd. P0 may be even, so the loop also stops, with a common factor, when
  both sides are even, and it stops at once for P0 = 0. Neither case can
  happen with the odd f1 of an LTE job.
* The kept couples are counted by a restoring division of N by each period,
  MSB first. Writing N = q·period + r, the count is q·ones(pattern) plus the
  ones of the pattern below bit r. The running sum doubles each step and adds
  ones(pattern) when the quotient bit is 1, and one last step adds the rest.
  The Y and W counts run side by side in 13 cycles, and E must equal
  2·(N + n_Y + n_W).

A duo-binary verdict is ready 15 to 27 cycles after the descriptor is taken
(the GCD takes at most 25 steps for any N up to 2,400), well inside the 52
cycles of the QPP squarings. The head keeps three results of validation, which
are n_Y (``y_kept``), N mod 7 and the four ARP increments
d(c) = (P0 + Q(c + 1) - Q(c)) mod N. The increments take two cycles of the
same run, one to reduce each Q(c) below N and one for the sum and a single
correction.

**Setup.** A duo-binary decode job goes through the same sequencer as an LTE
one, in couples. The residue scan runs over N/4 instead of K/2, so P is the
largest p not above S with 4p dividing N and N/p at least 16 couples. The
division gives M = N/P and P0 mod P, and the finish phase gives:

* windows = floor(M/16) and a last window of 16 + (M mod 16) couples, carried
  in ``windows`` and ``last_window_r4`` (one couple is one radix-4 step),
* the region size ((M - 1)/S + 1)·P, because a couple fills one whole row,
* lane_q0(t) = t·P0 mod P for t below P and 0 above, by one modular add a
  lane,
* increment_q(c) and increment_r(c), the quotient and remainder of d(c) by M,
  by the four-step division that also gives the QPP quotients.

The job still takes about 50 cycles. For example N = 36 with P0 = 2 and
(P1, P2, P3) = (1, 2, 3) has P = 1 and M = 36 in both builds. Its positions
π(0) to π(4) are 1, 22, 7, 28 and 9, so the increments are 21, 21, 21 and 17.
With N = 752 the same rules give P = 4 and M = 188 in both builds, 11 windows,
and a last window of 28 couples.

An encode job needs no sequencer. Its seed is the one of a single lane over
the whole block (P = 1, M = N), so increment_r(c) is d(c) itself and the
other fields are 0. The job also carries N mod 7 for the circulation table,
the patterns and periods, and n_Y, which places the W part of the stream at
2N + 2·n_Y.

**Job fields.** The new fields sit at the top of each struct, so a struct
that is 0 there is an LTE job. An LTE job gets code = LTE and 0 in every new
field. A duo-binary job reuses k (N), f1 and f2 (P0 and P1), p and m in
couples, windows and last_window_r4, and adds:

=============  ===========================  ============================================
struct         field                        duo-binary job
=============  ===========================  ============================================
dec_cfg_t      code                         ``CODE_DB``
dec_cfg_t      arp                          ``arp_seed_t`` of the block over M = N/P
enc_job_t      code                         ``CODE_DB``
enc_job_t      arp                          ``arp_seed_t`` with P = 1 and M = N
enc_job_t      n_mod7                       N mod 7, 1 to 6
enc_job_t      y_pattern, w_pattern         the descriptor's patterns
enc_job_t      y_period, w_period           the descriptor's periods minus one
enc_job_t      y_kept                       n_Y
rr_job_t       code, patterns, periods,     as for enc_job_t, with k, e, p, m,
               y_kept                       cb_base and llr_addr as for an LTE job
=============  ===========================  ============================================

Trellis
-------

Both constituent encoders are the LTE recursive systematic encoder with
feedback polynomial 13 and feedforward polynomial 15 (octal). The state is
s = 4·s1 + 2·s2 + s3, where s1 holds the most recent register bit. For an
input bit u:

* the feedback bit is a = u xor s2 xor s3,
* the parity bit is z = a xor s1 xor s3,
* the next state is 4·a + 2·s1 + s2.

Each encoder starts in state 0. After the K information bits, three tail
steps drive it back to state 0 with u = s2 xor s3 (so a = 0). The tail step
sends u as its systematic bit and z = s1 xor s3 as its parity bit.

LLR sign: a positive LLR favours bit 0. Channel LLRs and HARQ values are
8-bit two's complement bytes in memory.

Rate matching and rate recovery
-------------------------------

The encoder produces three streams d0 (systematic), d1 (parity 1) and d2
(parity 2) of D = K + 4 bits each. For k below K, d0 is the information bit
c(k), d1 is z(k) and d2 is z'(k), the parity of the second encoder, whose input
is c(π(i)). The twelve tail bits (x, z of encoder 1 and x', z' of encoder 2)
are placed as in LTE:

=====  =============  =============  =============  =============
k      K              K+1            K+2            K+3
=====  =============  =============  =============  =============
d0     x(K)           z(K+1)         x'(K)          z'(K+1)
d1     z(K)           x(K+2)         z'(K)          x'(K+2)
d2     x(K+1)         z(K+2)         x'(K+1)        z'(K+2)
=====  =============  =============  =============  =============

Filler bits are the first F information bits. They enter the encoder as 0,
and their d0 and d1 values are null. Their d2 values are not null.

Each stream goes through the 32-column sub-block interleaver. With
R = ceil(D/32) rows, Kπ = 32R and ND = Kπ - D, the padded stream y has ND
null values followed by d. The column permutation C(j) is a table that software
loads (its reset value is the LTE pattern). Then

* v0(k) = y0(C(floor(k/R)) + 32·(k mod R)), and v1 likewise from y1,
* v2(k) = y2((C(floor(k/R)) + 32·(k mod R) + 1) mod Kπ).

The one-position offset of v2 is part of LTE and is easy to miss. The
circular buffer w has Kw = 3·Kπ positions: w(k) = v0(k) for k below Kπ,
w(Kπ + 2k) = v1(k) and w(Kπ + 2k + 1) = v2(k).

The descriptor gives Ncb (0 stands for Kw) and rv. The start position is
k0 = R·(2·ceil(Ncb/(8R))·rv + 2). Bit selection walks j = 0, 1, 2, ... over
position (k0 + j) mod Ncb, skips null positions, and emits E values.

Rate recovery reverses this with one soft value per circular-buffer position.
The soft buffer b starts with harq_in(n) for a job with harq=combine, at
positions n below Ncb that are not null, and with 0 everywhere else. A
harq_in byte of -128 is taken as -127, so a position that no e(k) reaches
never writes -128 back. Then, for every received value e(k) in order k = 0
to E-1, b at the position that bit selection gave e(k) becomes
sat8(b + e(k)), where sat8 clamps to -127..127. With harq=store or
harq=combine the whole buffer of Kw bytes is written to harq_out afterwards,
so null positions and positions at or beyond Ncb read back as 0.

The decoder input is sat6(b) at each position of d0, d1 and d2, where sat6
clamps to -31..31. Filler positions of d0 and d1 are then set to +31, the
strongest 0. The tail values are kept separately per block as in the table
above, as a ``tail_llr_t`` whose entry t of each field belongs to trellis
step K+t (for example sys1 is x(K), x(K+1), x(K+2), taken from d0(K), d2(K) and
d1(K+1)).

Decoder arithmetic
------------------

**Inputs.** For step k of a half-iteration the decoder has the systematic
LLR Ls(k) (6 bits), the a-priori extrinsic La(k) (8 bits) and the parity LLR
Lp(k) (6 bits). The systematic and a-priori values are combined once:

  A(k) = sat(Ls(k) + La(k), -63, 63)

The saturation bounds the spread of the metrics (see below). The same A(k) is
used in the gammas and subtracted again to form the extrinsic.

**Gammas.** A radix-2 branch with input u and parity z at step k has

  γ(k, u, z) = (u = 0 ? A(k) : 0) + (z = 0 ? Lp(k) : 0)

and a radix-4 branch over steps 2j and 2j+1 has the sum of its two radix-2
gammas, between -188 and 188. The branch metric unit computes the sixteen
radix-4 values and the differences that the ACS needs from the inputs of
one radix-4 step, and passes them on without storing them.

**Metrics.** Alphas and betas are 10-bit values that wrap modulo 1024, with
no normalization. Compare a with b by d = (a - b) mod 1024 read as a signed
10-bit number: a wins when d is at least 0. max(a, b) is the winner. For
Log-MAP

  max*(a, b) = (max(a, b) + T(\|d\|)) mod 1024

with the correction table T(0) = 3, T(1..3) = 2, T(4..8) = 1 and T(9 or more)
= 0, which is round(4·ln(1 + exp(-d/4))) for LLRs with two fractional bits.
For Max-Log-MAP max* is max.

**Radix-4 recursions.** The four predecessors of state s two steps back are
4·(s mod 2) + i for i = 0..3, and the four successors of s two steps ahead are
2·i + floor(s/4) for i = 0..3, both in ascending order. With candidates
c(i) = (metric of neighbour i + radix-4 gamma of the path) mod 1024, the new
metric is

  max*(max*(c(0), c(1)), max*(c(2), c(3)))

for alpha going forward and for beta going backward. The tree shape is part
of the definition, because max* with corrections is not associative. The
circuit may compute it any way that gives the same result, for example from
the six pairwise differences in parallel.

**Initial values.** A known state (state 0 at the start of each constituent)
is 0 for state 0 and -64 (960) for every other state. An unknown state is 0
for every state.

**Tail betas.** The beta at the trellis end, step K, comes from the three
tail steps of the constituent. The tail LLRs are first clamped to -15..15.
Starting from the known state at step K+3, each tail step k = K+2, K+1, K
gives β(k, s) = (β(k+1, s') + γt(k, s)) mod 1024, where s' = 2·s1 + s2 is the
forced next state and γt uses the tail systematic and parity LLRs of that step
with u = s2 xor s3 and z = s1 xor s3 and no a-priori value.

**Spread bound.** Metrics wrap, so every compare needs the true spread among
its candidates below 512. With A within ±63 and Lp within ±31 a radix-2
branch spread is at most 94. Three steps connect every state to every other,
so after three steps the state metric spread is at most 3·94 plus 3·3 for the
Log-MAP corrections, 291. A radix-4 compare adds at most 188 of branch spread
and 6 of first-level corrections, 485 in all. The known-state start (64 plus
two steps, 252) and the tail (three clamped tail steps of at most 30 each,
then one radix-4 step, 284) stay below that on their way in. This bound is
why A is clamped at 63 and the tail LLRs at 15.

**A-posteriori LLRs.** For radix-4 step j the LLR unit takes α = α(2j) and
β = β(2j+2) and makes them relative to state 0: α'(s) = (α(s) - α(0)) mod
1024 read as signed 10 bits, and β' likewise. From here on the arithmetic is
ordinary signed integer arithmetic, wide enough that nothing wraps (13 bits
are enough). For each symbol (u0, u1) and each start state s the path is
unique and ends in state s''. Its term is α'(s) + γ(2j, u0, z0) +
γ(2j+1, u1, z1) + β'(s''). The symbol metric m(u0 u1) is a max* tree over
the eight terms in start-state order: pairs (0,1), (2,3), (4,5), (6,7), then
pairs of those, then the last pair. Here max*(a, b) = max(a, b) + T(\|a - b\|)
for Log-MAP and max(a, b) for Max-Log-MAP. Then

  L(u0) = max*(m00, m01) - max*(m10, m11)

  L(u1) = max*(m00, m10) - max*(m01, m11)

The raw extrinsic is X = L - A for each of the two steps. The stored
extrinsic is

  Le = sat(floor((X·scale + 8) / 16), -127, 127)

with scale the job's factor in sixteenths (0 to 16). The hard decision is 1
exactly when L is negative.

Decoding schedule
-----------------

**Half-iterations.** Iteration i (from 1) has one half-iteration of
constituent 1 in natural order and then one of constituent 2 in interleaved
order, with π(x) = (f1·x + f2·x²) mod K.

=============  =====================  ====================  ====================
constituent    Ls(k)                  La(k)                 Lp(k)
=============  =====================  ====================  ====================
1              d0(k)                  Le2(k), 0 in iter 1   d1(k)
2              d0(π(k))               Le1(π(k))             d2(k)
=============  =====================  ====================  ====================

Constituent 1 writes Le1(k). Constituent 2 writes Le2(π(k)) and the hard
decision of bit π(k). The last half-iteration of a block only needs the hard
decisions, and the first reads no extrinsic, so the extrinsic memory is never
cleared.

A duo-binary block runs the same schedule over its N couples, one couple a
radix-4 step, in windows of 16 couples, with π the ARP interleaver of the QPP
address unit section. La is then the three values of the couple.

=============  ============================  ============================  ================
constituent    LA, LB                        La(01), La(10), La(11)        LY, LW
=============  ============================  ============================  ================
1              couple j                      Le2(j), 0 in iter 1           Y1(j), W1(j)
2              couple π(j), exchanged when   Le1(π(j)), 01 and 10          Y2(j), W2(j)
               π(j) is odd                   exchanged when π(j) is odd
=============  ============================  ============================  ================

Constituent 2 exchanges Le(01) and Le(10) and the decisions A and B back
before it writes them for couple π(j). This is the level-1 interleave of the
standard. It is applied between the networks and the engines. On the read
side a swap bit is taken from the read address unit's ``couple_odd`` in stage
1 of the read pipeline and travels with the step to stage 4, where it
exchanges LA with LB and La(01) with La(10) on their way into the engines. On
the write side the address unit that replays each window backwards gives its
``couple_odd`` one stage before the write selects, and the bit then exchanges
Le(01) with Le(10) and A with B before the write networks. One bit a cycle
serves every lane, because all lanes share the row R(j) and the parity of
π(bM + j) is the low bit of R(j). The parities are never exchanged, because
they belong to position j.

**Boundaries.** Alpha runs forward through a whole lane. Beta runs backward
through each window from its end value. The start and end values are:

==========================================  ==========================================
value                                       source
==========================================  ==========================================
alpha at step 0 (lane 0)                    known state 0
alpha at step bM, b > 0                     alpha that lane b-1 reached at step bM in
                                            the previous iteration of this constituent
beta at step K (end of lane P-1)            tail betas of this constituent
beta at any other window end e              beta at step e from the previous iteration
                                            of this constituent (computed by the
                                            window that starts at e)
==========================================  ==========================================

In the first iteration every value that comes from a previous iteration is
the unknown state (all zero). Lane-boundary alphas and betas are latched at
the start of every half-iteration, so each lane sees previous-iteration values
whatever its pass and window order. Grouping lanes into passes therefore
changes timing and never results.

A duo-binary block is tail-biting, with no known state and no tail, so the
two ends of the trellis take each other's values instead:

==========================================  ==========================================
value                                       source
==========================================  ==========================================
alpha at couple 0 (lane 0)                  alpha that lane P-1 reached at couple N in
                                            the previous iteration of this constituent
beta at couple N (end of lane P-1)          beta that lane 0 reached at couple 0 in
                                            the previous iteration of this constituent
==========================================  ==========================================

Both are zero in the first iteration, as the other boundary values are. With
P = 1 the single lane wraps onto itself.

**Stopping.** After half-iteration 2 of iteration i the hard decisions h(i)
are complete. The CRC passes when the selected polynomial divides h(i) (see
below). h(i) is stable when i is at least 2 and h(i) equals h(i-1). The block
stops after iteration i when i reaches it_max, or when i is at least it_min
and the stop rule holds: stop=crc needs a passing CRC, stop=stability needs
stable decisions, stop=either needs one of the two, and stop=none never stops
early. The verdict on h(i) is ready only during the next constituent-1
half-iteration, which the array starts speculatively. A stop discards that
half-iteration at its next window end. Its extrinsic writes may have reached
the memory, which is harmless because they are never read: the next block's
first half-iteration reads no extrinsic. Constituent 2 waits for the verdict.

**Stop check.** The hard-decision store has two buffers, and constituent 2
of iteration i writes h(i) into the one that iteration i-1 did not write, so
the other still holds h(i-1). When a verdict is owed, iteration control posts
a check job to the CRC and output unit once the array has drained. The reader
walks every chunk of every sub-block and gets the same word of both buffers
in one read. The CRC runs over h(i), and in the same pass each chunk is
compared with its chunk of h(i-1). Bits past the end of a sub-block are
masked, because they still hold whatever an earlier block left there.

A verdict is owed after iteration i when i is at least it_min and below
it_max, and the rule needs a CRC (stop=crc or stop=either, with a polynomial
selected) or a compare (stop=stability or stop=either, from iteration 2 on).
The check runs the CRC whenever a polynomial is selected, and a block stopped
for stability reports that result as crc_pass. At it_max no check is posted,
and the final job reads h(i) for the CRC and the output. h(i-1) cannot be
overwritten during the read, because the next constituent-2 half-iteration
waits for the verdict and a compare holds both buffers until its read ends.
For K = 6,144 and P = 16 the read takes 192 cycles plus about 14 to start and
finish, which is less than the constituent-1 half-iteration that runs
meanwhile. The bound checker ``mct_iter_ctrl_checker`` repeats the compare on
the write side and asserts that every live verdict agrees with it.

**Sequencing.** An issued step reaches the engines four cycles later. The
first step of a half-iteration is issued at least 4 + SisoOutLat + n - 1
cycles after the last step of the one before (n is the length of its last
window), so its first read follows the last write. Window-0 betas and lane-end
alphas wait in pending registers until the last window of the half-iteration
has produced its beta, which has the same effect as latching every boundary
value at the half-iteration start. Once i is at least it_min under a stop
rule other than none, the array drains after every constituent-2
half-iteration, so that the rule sees every decision. It also drains before
any half-iteration while a fence change is waiting. A new fence mask applies
only with the array drained, or at once when it is idle. A constituent-2
half-iteration writes the hard-decision buffer that the previous one did not,
and waits while a check or output job still reads it. A block is done with
its code block region when it retires, or at commit for a skipped block, and
regions are released in commit order (see Packed iteration control).
Iteration control sizes the region as the context unit does, from M/2 rows a
sub-block for the LTE code and M rows for the duo-binary code, and from the
group size of the block. The completion reports i,
whether a CRC was selected, whether it passed for h(i), and the output is
h(i).

**CRC.** A polynomial register holds the 24 coefficients below x^24, bit 23
for x^23. The check runs a 24-bit register r from 0 over the K decisions in
bit order: with f = r[23] xor bit, r becomes (r shifted left by one, 24 bits)
xor (f ? poly : 0). The CRC passes when r is 0 at the end, which holds for an
LTE code block with its CRC24B attached (poly 0x800063).

**Output.** The K decisions are written as K/8 bytes, decision 8j + t in
bit t of byte j.

For a duo-binary block iteration control hands the check and output jobs
2N decisions in sub-blocks of 2M. Decisions A_j and B_j sit at offsets 2r and
2r + 1 of their sub-block in the hard-decision store (the even and odd
halves), which is where steps 2j and 2j + 1 of a block of 2N steps would be.
The CRC, the stability compare and the output therefore run unchanged over
A_0, B_0, A_1 and so on, and the output is N/4 bytes.

Memory layout
-------------

Every store that lanes access in parallel uses one layout. Step x of the
block lies in sub-block b = floor(x/M) at offset o = x - bM. Even offsets
live in the even half and odd offsets in the odd half, at row r = floor(o/2).
The value then sits in bank (r + b) mod S at word floor(r/S)·P + b. All
lanes use the same row in a cycle. In natural order that is trivial, and in
interleaved order it holds because π(x + tM) = π(x) mod M for a QPP. So every
lane hits its own bank. Any S consecutive rows of one sub-block also hit
distinct banks, for every P, so fills are conflict-free except where they
cross a sub-block boundary.

In the large build the largest word index is reached at K = 6,104 (P = 14,
M = 436, 218 rows): floor(217/16)·14 + 13 = 195. Extrinsic banks therefore
have 196 words, and so does the largest code block region. The small build
has a quarter of the banks, each almost four times deeper. The package computes
every size from the engine count by walking all legal K:

====================================  =========  =========
store, words per bank                 large      small
====================================  =========  =========
code block region, extrinsic bank     196        768
code block pool (two regions + 1/8)   416        1,632
hard-decision chunks of 32 bits       196        192
boundary words per constituent        12         48
====================================  =========  =========

The hard-decision store is indexed by (chunk of 32 offsets in a sub-block,
sub-block). The boundary store packs its windows more tightly, because the
P lanes together have at most K/32 windows. Window w of lane b has the index
n = w·P + b and sits in bank n mod S at word floor(n/S). The P windows with
one index lie in P consecutive banks, so every lane of a pass still hits its
own bank.
The hard-decision store has one bit write port for each half and bank and a
single read port, which returns the word of both buffers at one address. It
is built from eight planes (``mct_iter_hd_plane``), one for each buffer, half
and half of the banks. A plane holds every word of its buffer for the write
ports of its banks, and a bank port writes there only while its bank writes
that buffer. The store module itself only wires the planes, so each plane is
a layout unit of about 10,700 cells.

Because f1 is odd and f2 even, π(x) has the parity of x, so in interleaved
order the even step of a radix-4 pair still reads the even half. Each half has
its own row.

A duo-binary couple takes the place of an LTE step pair. Couple j of a block
of N couples lies in sub-block b = floor(j/M) at row r = j - bM, with M = N/P
couples, and its two values of each stream share that row: A, Y1 and Y2 in the
even half, B, W1 and W2 in the odd half. This is where the rule above puts
steps 2j and 2j + 1 of a block of 2N steps with sub-blocks of 2M steps, because
those steps have offsets 2r and 2r + 1. The couple therefore sits in bank
(r + b) mod S at word floor(r/S)·P + b, and the stores, networks and conflict
arguments of the LTE code carry over. Only the choice of P differs: the
duo-binary code takes the largest p not above S with 4p dividing N and N/p at
least 16, so N = 2,400 gets P = 15 in the large build where a block of 4,800
steps would get 16. For example, N = 752 has P = 4 and M = 188 in both builds,
and couple 400 is row 24 of sub-block 2. It sits in bank 10 at word 6 in the
large build and in bank 2 at word 26 in the small one.

The extrinsic banks are 12 bits wide, so the three 8-bit extrinsics of a
couple fit in its row. Le(01), Le(10) and Le(11) are packed from bit 0 of the
even half up, so Le(10) takes bits 11:8 of the even half and 3:0 of the odd
one. The LTE code uses bits 7:0 of each half.

Code block buffer
-----------------

``mct_cb_buffer`` holds the channel LLRs of every block from its deinterleave
pass until the decoder releases it. It is one pool of ``cb_pool_words`` words
a bank (416 in the large build, 1,632 in the small one) in three streams
(systematic, parity 1 and parity 2), two halves and S banks, so 6S banks of
6 bits in all. Regions are handed out from a ring in allocation order and
freed oldest first. The ports carry the region base plus the word index, and
the buffer wraps that with one compare and subtract. The tails of each job
slot are kept in a small flop store.

**Accesses.** Rate recovery fills the region of the next block while the
decoder reads the regions of the running blocks, and every region spans all
S banks, so a bank can be read and written in the same cycle. Inside a group
of G banks, row r of sub-block b lies in bank g·G + (r + b) mod G at word
floor(r/G)·P + b (see Packed blocks). Per bank and cycle the two sides need:

=============  ===========  ==================================================================
side           stream       access
=============  ===========  ==================================================================
decoder        systematic   one read in each half, each at its own word, because interleaved
                            order gives the even and odd halves their own rows
decoder        parity       one read at one word for both halves, parity 1 in constituent 1
                            and parity 2 in constituent 2, in natural order only
rate recovery  all three    one write at one word for every stream and both halves, taking
                            one row of a chunk of G rows of one sub-block
=============  ===========  ==================================================================

In a read cycle the banks of a group serve different sub-blocks at different
words, and in a write cycle they take consecutive rows of one sub-block. A
macro word that spanned several banks would therefore have to be read at
several words in one cycle, and every bank needs a read and a write port of
its own.

**Organization.** Every bank is one ``mct_ram_1r1w``, as in simulation. For
synthesis the wrapper puts eight consecutive words of a bank side by side in
one 64-bit register file word and writes a word under the macro's bit mask
(see RAM wrappers). A bank of 416 × 6 bits in the large build becomes 52
words of 48 bits and fits one fakeregfile_64x64. A bank of 1,632 words in the
small build becomes 204 words in two fakeregfile_128x64. For example word 203
of a bank is in macro word 25 (203 = 8·25 + 3), slot 3, bits 23:18. The read
takes the whole macro word, and the slot, registered with the read, selects
the 6 bits in the next cycle. A write of one slot and a read of another slot
of the same macro word in one cycle do not disturb each other, because the
mask keeps the other slots. The ports, their timing and the decoder's cycles
are the same as with flops.

We compared these organizations by the LEF area of their macros:

====================================  ================================  ================================
organization                          large build (S = 16)              small build (S = 4)
====================================  ================================  ================================
flops                                 none, 182,108 µm² estimated       not offered (over 4,096 bits)
register files, unfolded              384 fakeregfile_128x64,           312 fakeregfile_128x64,
                                      107,864 µm²                       87,640 µm²
one-port fakeram7                     672 fakeram7_64x21, 41,471 µm²    624 fakeram7_64x21, 38,508 µm²
register files, folded (built)        96 fakeregfile_64x64,             48 fakeregfile_128x64,
                                      22,472 µm²                        13,483 µm²
folded, parity of a row in one word   32 fakeregfile_64x64 and          44 fakeregfile_128x64,
                                      32 fakeregfile_128x64,            12,359 µm²
                                      16,479 µm²
====================================  ================================  ================================

The second row is what the wrapper offered before folding. It takes more
than half the area of flops in the large build, so those banks stayed flops,
and in the small build it was the buffer. The
one-port shapes have no write mask and cannot take a write in a cycle in
which the decoder reads the bank. For K = 6,144 the decoder reads every bank
in 192 of the 222 cycles of a half-iteration, and a region of the next
block shares tiles with the running ones wherever regions meet and wherever
short blocks are packed, so rate recovery would have to stall, which the
throughput figures do not allow.

The systematic stream needs a read of its own in each half and bank, so one
macro a bank is the least it can take. Parity is different. Both halves and
both parity streams of a bank are read at one word, and rate recovery writes
them together. The even and odd values of a stream could therefore share a
12-bit word with four words in a fakeregfile_128x64, or all four parity
values could share a 24-bit word with two. That is the last row. Either word
saves 5,992 µm² and 32 macros in the large build, and the 24-bit word saves
1,124 µm² and 4 macros in the small one. We have not built it, because it
ties the parity ports to the access pattern above, while the unit bench
drives every bank independently and would have to change with it.

**Results.** Both builds were synthesized with ``make synth BUILD=large`` and
``make synth BUILD=small`` (ASAP7 slow corner, 3,125 ps, before placement),
on the RTL before folding and after. Areas take the macros at their Liberty
area (229.3 µm² for fakeregfile_64x64 and 275.2 µm² for fakeregfile_128x64).

=======================================  ===========  ===========  ===========  ===========
figure                                   large        large        small        small
                                         before       after        before       after
=======================================  ===========  ===========  ===========  ===========
code block buffer, cells                 1,399,915    20,683       10,800       11,408
code block buffer, area (µm²)            193,872.1    24,259.8     87,028.6     14,437.7
code block buffer, macros                0            96           312          48
whole design, cells                      3,815,288    2,438,649    1,191,200    1,190,836
whole design, area (µm²)                 560,527.7    391,233.3    302,144.8    229,452.9
whole design, macros                     401          497          600          336
worst slack inside units (ps)            +1,049.5     +1,049.5     +1,087.9     +1,087.9
worst slack between units (ps)           +689.0       +689.0       +1,026.1     +1,025.3
=======================================  ===========  ===========  ===========  ===========

The buffer's own worst path is in the ring allocator (+2,356.8 ps in the
large build, +2,314.3 ps in the small one). The worst paths of the whole
design stay where they were, in the encoder and between iteration control and
the decoder's units, and none of the paths between units that the report
lists passes through the buffer. The RTL of the other units is the same in
both runs, yet their counts differ by up to 1,923 cells (the decoder of the
large build), which we have not traced.

The ``cb_buffer`` unit bench also runs on the macro models of the netlist
test. The small build's synthesized buffer, put in place of its RTL by
``GLS_UNITS=mct_cb_buffer GLS_RESET=0 make gls-top``, passes the top-level
``decode_harq`` and ``encode`` tests in the RTL's cycles (15,449 and 5,814).
That run leaves out the reset check from X on the whole netlist, and the large
build's netlist has no such test.

Boundary store
--------------

``mct_bnd_store`` keeps the window-end betas of both constituents in S banks
of ``mct_ram_1r1w`` (2 × 12 words of 80 bits in the large build, 2 × 48 in the
small one), and the lane-end alphas in registers. A running block uses only
the banks of its own group. On context j, with group size G and base bank
B = j·E, the beta that window w of lane b leaves at its start is index
n = w·P + b of its constituent and is placed in bank B + n mod G at word
floor(n/G). Constituent 2 uses the upper half of every bank. For example, a
block with P = 3 and G = 4 on context 2 of the large build keeps index 5
(window 1 of lane 2) in bank 8 + 5 mod 4 = 9 at word 1. A whole-array block
has G = S and B = 0, which gives bank n mod S at word floor(n/S).

Every context has its own read pipeline. A window start is announced in
stage 1 (``rd_valid[j]``, ``rd_issue[j]``), and each bank takes its address in
stage 2 from the context that owns its segment. The banks are read in stage 3
and their output register feeds the gather network combinationally, so the
start values reach the engines in stage 4 with the other engine inputs.
Results are scattered and written in the cycle the engines give them.
Because the engines of a group give their results in lockstep, any valid
among them pops the context's window FIFO (betas) or lane FIFO (alphas), which hold the
window, pass and half of every window and lane in flight.

Window-0 betas and lane-end alphas are lane-boundary values. They wait in
pending registers, one a bank, until the context's commit two cycles after
the last beta of its half-iteration. The commit copies the pending alphas of
the group's banks into that constituent's committed alphas and writes the
pending betas of the group's first P banks to word 0, so every lane reads the
previous iteration's values in whatever pass it runs. Contexts commit
independently, because no two running blocks share a bank.

For a duo-binary block the context keeps two wrap registers a constituent,
which take the place of the known state and the tail betas. At the commit
they copy lane P-1's end alpha from pending bank B + P mod G and lane 0's
first beta from pending bank B. The alpha scatter puts the end alpha of lane
b in bank B + (b + 1) mod G, where lane b + 1 starts, which is why the alpha
comes from bank B + P mod G. In the next iteration of that constituent lane 0
starts from the first register and lane P-1's last window ends on the second.
A first iteration still takes zero, as for every other boundary value.

Engine e works on lane pass_base + rank(e), where rank(e) counts the unfenced
engines below e in its group under the block's effective fence mask. All four
networks between banks and engines (beta and alpha, gather and scatter) are
therefore a compaction over the mask followed by a rotation inside the group.
Blocks in different groups stand at different passes and windows and can have
different masks, so ``mct_lane_net`` takes a group size code and a shift per
segment, both from the segment's owner. A segment without a block is treated
as a group of E engines with shift 0. Because the compaction counts fenced
engines from the first engine of the group, no value moves past a group edge.
The
rotation stage of 2^i takes the entry 2^i away, and where that would cross
the edge of the group a wrap select takes the entry G - 2^i back instead.
Stages with 2^i at least G leave the group alone, which takes the shift
modulo G. Each network keeps 2·log2(S) stages of two-way selects plus the wrap
selects and stays combinational. A whole-array block sees the network it had
before groups existed, with the same values on the same cycles. The wrap
selects cost area. In generic cells (Yosys ``synth`` of one network of the
large build, 80 bits) a gather grows from 9,438 to 13,911 cells and a scatter
from 13,084 to 18,563.

The store's ports are per context, except where the table says otherwise.

========================================  =========  =============================================================
port                                      direction  meaning
========================================  =========  =============================================================
``ctx_cfg[j]``                            in         block of context j (code, p and group_log are used)
``seg_ctx[s]``, ``seg_owned[s]``          in         context that owns segment s, and whether a block owns it, per segment
``fence_mask[e]``                         in         effective fence mask, per engine
``engine_rank[e]``                        in         rank of engine e in its group, per engine
``rd_valid[j]``, ``rd_issue[j]``          in         window start of context j in read stage 1
``tail_beta[j][half]``                    in         LTE trellis-end betas of context j
``init_alpha[e]``, ``init_beta[e]``       out        start values in stage 4, per engine
``out_beta_valid[e]``, ``out_beta[e]``    in         window-start betas from the engines, per engine
``out_alpha_valid[e]``, ``out_alpha[e]``  in         lane-end alphas from the engines, per engine
``idle[j]``                               out        nothing of context j in the store's pipeline, FIFOs or commit
========================================  =========  =============================================================

The bound checker asserts, for every context, that no scattered value is
lost or leaves its group and that the window and lane FIFOs neither overflow
nor underflow. It also asserts that every owned segment lies in the aligned
group of its block, that no scatter writes a bank without a block, and that
every stored beta an engine takes comes from a bank that was read for its
block. The network itself is proved against a reference of rank and rotation
within the group (see the verification plan).

The figures below are from the store as it was before groups were added.
The store used to take about 500,000 ASAP7 cells (508,640 in the
whole-design synthesis) for 51,200 bits of banks.
Two things were structural. The old layout (bank (w + b) mod S at word
floor(w/S)·P + b) needed 2 × 20 words a bank in the large build, although
at most 2 × 12 are ever used, and the 3,200 bits of a bank were below the
macro threshold of the wrapper, so every bank was a flop array with a 40-way
read multiplexer. And the four networks were registered ``mct_perm_net``
crossbars, a full S-way select per port of 80 bits, whose gather registers
repeated the RAM output register one stage later. The denser layout, the
rotator networks and the removed registers keep the start values and the idle
flag on their old cycles, so the decoder is cycle-exact. The decoder bench
reports the same cycle counts for every case, and the top-level throughput
and reconfiguration figures are unchanged.

The table gives the large build (S = 16) before and after, from Yosys on the
unit alone. Generic counts are from ``synth`` with the hierarchy kept and the
banks in flops. ASAP7 counts are from the synthesis script of ``make synth``
(``syn/mct_top/synth.tcl``) on the unit alone, with the banks in flops (as
under the old wrapper rule) and, in the last column, as macros under the rule
of the RAM wrappers section below.

====================================  ==========  ==========  ===================  ===================  ==================
part                                  generic     generic     ASAP7 before         ASAP7 after, flops   ASAP7 after,
                                      before      after       (cells, µm²)         (cells, µm²)         macros
====================================  ==========  ==========  ===================  ===================  ==================
banks (16)                            142,239     95,270      285,959 / 40,803     169,040 / 24,486     64 / 2,639
networks (4)                          153,436     45,030      181,706 / 20,003     92,336 / 9,062       92,336 / 9,062
pending, alpha_q, selects, pipeline   16,119      14,712      33,926 / 4,484       30,792 / 4,089       30,792 / 4,089
FIFOs                                 179         178         418 / 61             419 / 61             419 / 61
whole unit                            311,973     155,190     502,009 / 65,352     292,587 / 37,698     123,611 / 15,851
====================================  ==========  ==========  ===================  ===================  ==================

The banks in the last column are 32 fakeregfile_32x46 macros, two a bank.
The registers that remain are the 2 × 16 committed alphas (``alpha_q``), the
16 pending alphas and the 16 pending betas, 64 values of 80 bits or 5,120
flops, which the lane boundaries need. The two gathers (21,909 cells each)
and the two scatters (24,259) are now most of the unit. In the small build the
banks were macros already, and the unit goes from 21,719 cells (5,065 µm²) to
20,649 (4,514 µm²).

Packed iteration control
------------------------

Iteration control runs up to Q blocks at once, one on each context, with
Q = 4 in the large build and 2 in the small one. A block on context j owns the
aligned group of segments that starts at segment j, so the context index is
also the lead segment of its group, and the engines and banks of the group
serve only that block. Each context has its own controller,
``mct_iter_block``, which holds everything the single controller held before:
the block state, the window sequencer, the iteration count, the stop rule and
pending verdict, the abort bit, the hard-decision buffer select, the
effective fence mask and the final job of the retiring block. The contexts
share the commit logic, the hard-decision store, one CRC and output unit and
the release of code block regions, which all stay in ``mct_iter_ctrl``. A
block of G = S always lands on context 0 and runs exactly as a block did
before packing, cycle for cycle.

**Commit.** We commit only the head shadow slot, in order. A skipped block
(``skip`` set, or its abort bit seen at commit) takes no group, and its report
is posted at once, in order with the other posts. Any other block takes a free
aligned group of its size, G = (S/Q) << group_log, that has at least one
unfenced engine under the applied fence mask. Of those we take the one with
the most unfenced engines, and the lowest lead on a tie. For example, with
engines 0 and 1 fenced in the large build, a K = 128 block (G = 4) on an idle
array goes to context 1, and a block of G = 8 goes to context 2. A segment is
free when no running block covers it. A block frees its segments once it has
drained after its last half-iteration and posted its final job, because the
CRC and output read only the hard-decision store. A whole-array block
therefore waits until every segment is free, and the slots behind it wait
with it.

``dec_ctx_commit`` pulses to the context unit in the cycle of the choice, as
before. ``ctx_commit[j]`` follows one cycle later, when ``ctx_cfg[j]``,
``seg_ctx`` and ``seg_owned`` already show the new block, and the block's
tails are read in that cycle (``tail_valid[j]``). One block commits a cycle,
so only one context reads tails at a time.

**Sequencing and fences.** Each context runs the schedule of the decoding
schedule section on its own group, with its own ``pipe_idle[j]`` for the
drains. Its sequencer makes passes over the unfenced engines of its group
under the block's effective mask. A fence write reaches each running block at
its next half-iteration boundary with its group drained, as it reached the
whole array before. The block then takes the applied mask restricted to its
group, unless that would fence every engine of its group. In that case it
keeps the mask it has until it ends, and the engines it had already given up
stay fenced. ``fence_mask`` shows, for every engine, the effective mask of the
block that owns its segment, or the applied mask one cycle late where no block
does, as the idle array did. An abort stops only the block of its slot, at its
next window end, and the other contexts run on.

The acknowledge of engine e is set when the applied mask has e fenced, engine
e is idle and, where a running block owns e's segment, that block's effective
mask has e fenced too. So after FENCE_SET 5 and its acknowledge, a FENCE_SET
of 4, 6 and 7 while a K = 128 block runs on engines 4 to 7 leaves that block
with engine 5 fenced alone, and 4, 6 and 7 are acknowledged only when it ends.

**Hard-decision store with groups.** The store keeps its words of
[half][bank][16/S] columns, and a group owns the columns of its own banks in
every word of both buffers. A chunk of a group-G block therefore holds
16·G/S rows of one sub-block, or 32·G/S decisions. Row r of chunk c of
sub-block b is in word c·P + b, at bank B + (r + b) mod G and column
floor(r/G) of the half, with B = j·S/Q the first bank of the group. G = S gives
the layout of a whole-array block. Two running blocks never share a column,
so their decisions never meet, and a bank's write port still writes only its
own columns. Setup keeps ceil(Mdec/(32·G/S))·P within the store's depth when
it picks G (K = 128 on G = 4 takes 16 of 196 words).

=========================================  ========  ==========  ====  ===================
block                                      decision  sub-block,  word  half, bank, column
                                                     row
=========================================  ========  ==========  ====  ===================
large, K = 128, P = 4, G = 4, context 1    70        2, 3        2     even, 5, 0
small, K = 64, P = 2, G = 2, context 1     45        1, 6        1     odd, 3, 3
=========================================  ========  ==========  ====  ===================

The datapath gives each bank port its word and column (``hd_wr_word``,
``hd_wr_index``), and the store writes the bit into the buffer of the block
that owns the bank's segment. The reader walks the chunks of a job as before.
It takes the columns of the job's group, rotates them by the sub-block and
hands narrower chunks to the funnel, which already took a partial chunk at
the end of each sub-block. A check of a small group therefore takes more
reads, and a block that stops runs a little further into its speculative
constituent-1 half-iteration before the verdict arrives. For example, N = 212
on G = 4 reads 53 chunks, where a whole-array block would read 14.

Buffer holds are kept per segment and buffer. A check or final job holds its
buffer, or both for a compare, in every segment of its group until it has read
them. A constituent-2 half-iteration waits while any segment of its group
holds the buffer it is about to write. This also keeps a new block off the
columns that the final job of the previous block on those segments still
reads. A new block first writes the buffer that its segments hold less, and
when they hold both alike, the one that the lead segment did not write last.
For a whole-array block that is the alternation of the single controller.

**Shared CRC and output unit.** Check jobs, final jobs and reports of every
context go into one FIFO in posting order. A job carries its context and
group_log, so the reader finds the group's columns and the verdict returns to
the context that posted it. A context that aborts while a verdict is owed
counts it as stale and drops it when it arrives, as before. Posts of the
contexts win over the report of a skipped head slot, the lowest context first.
Once the last output beat of a final job is taken, the block waits in a result
queue for its write response, and the unit goes on with the next job. We do
this because four K = 128 blocks retire about every 140 cycles, while a write
response takes about 100 cycles behind the memory. Responses come back in
request order, and the queue reports a block in the cycle after its response,
so a lone block reports on the same cycle as before. Results carry their job
slot, and their order across blocks is free.

**Region release.** Regions are released in commit order, one a cycle. A table
of JobSlots entries holds each commit's region size and a done bit. The entry
of a block is done when the block posts its final job or abort report, and the
entry of a skipped block at its commit. The oldest entry is released
(``dec_cb_release_valid`` and ``dec_cb_release_words``) once it is done, so a
block that ends early waits for every block committed before it. Such a block
can report, and its job slot can be reused, before its entry leaves the table,
so the head slot waits while the table is full. The region
takes (floor((rows - 1)/G) + 1)·P words a bank, with rows = M/2 for the LTE
code and M for the duo-binary code. G = S gives the size of a whole-array
block, and K = 128 on G = 4 gives 16 words.

The ports between iteration control and the datapath are below. Signals
indexed by j belong to context j, and every other signal keeps its meaning
from the single controller.

================================  ==========  =============================================
signal                            direction   meaning
================================  ==========  =============================================
ctx_cfg[j]                        out         block of context j, valid from ctx_commit[j]
                                              until the next commit onto j
ctx_commit[j]                     out         pulse: a block starts on context j
seg_ctx[s], seg_owned[s]          out         context that owns segment s, and whether one does
fence_mask[S]                     out         effective fence mask of every engine
issue_valid[j], issue[j]          out         radix-4 step of context j into its read pipeline
agu_init[j], agu_forward[j]       out         address unit commands of context j
half[j]                           out         constituent of context j
tail_valid[j]                     out         tail read for ctx_cfg[j].slot, one context at
                                              a time
pipe_idle[j]                      in          nothing of context j in flight in the datapath
engine_idle[S], engine_busy[S]    in          engine idle, and engine with a step this cycle
hd_wr_en, hd_wr_bit [2][S]        in          decision write of each half and bank port
hd_wr_word, hd_wr_index [2][S]    in          word and column of each port's write
================================  ==========  =============================================

The performance outputs to the register file keep their meaning for
whole-array blocks. Each is a level or a pulse for the cycle.

================================  =================================================================
output                            counts
================================  =================================================================
dec_regs_perf_busy                any context busy
dec_regs_perf_block               a block retired without abort
dec_regs_perf_idle_ready          head slot ready, not skipped, and a free group of its size
                                  exists (the commit cycle counts)
dec_regs_perf_idle_not_ready      head slot not ready, a job pending, and a segment free
dec_regs_perf_drain_wait          head slot ready and not skipped, but no free group of its size
dec_regs_perf_blocks              number of running blocks
dec_regs_perf_engines             number of engines with a step this cycle
================================  =================================================================

The bound checker ``mct_iter_ctrl_checker`` asserts that a block commits only
into the group the rule picks, that no two running blocks own one segment,
that decisions are written only in owned segments and never into a held
buffer, that regions are released in commit order with the size of the
block's group, that every committed block reports exactly once, and that no
context issues a step to an engine of its group after that engine's fence
acknowledge. It also repeats the stability compare on the write side for each
context.

Packed decoder datapath
-----------------------

The datapath of ``mct_decoder`` is cut into Q segments of E = S/Q engines
and the E banks of the same indices in every store (four segments of four
in the large build, two of two in the small one). A block on context j uses the
segments of its group, j to j + G/E - 1, and its first bank is B = j·E. The
read and write pipelines, the networks and the memories are shared, and
everything that depends on a block is kept per context, per segment, or per
engine and bank port under the owner of its segment. A block of G = S runs on
context 0 through the same stages on the same cycles as before packing.

**Address units.** Every segment has its own read, parity and write address
unit, each with E lanes. A segment takes the configuration and the commands
of the context that owns it (``agu_init``, ``agu_forward``, ``half`` and the
replay commands of the write side), and its units get the lane base
(s - j)·E, so unit lane l serves lane (s - j)·E + l of the block. All lanes
of a block share the remainder R(t), so the segments of one group step
together and give the same row. Lane l of the block on context j is therefore
slot j·E + l of the S-wide vectors of sub-block indices that the units of all
segments form side by side. For example, a K = 512 block (P = 16, G = 16) in
the large build has segment 2 serve lanes 8 to 11, and a K = 256 block
(P = 8, G = 8) on context 2 has segment 3 serve lanes 4 to 7 in slots 12
to 15.

**Pipelines.** The read pipeline (stages s1 to s4) and the write side
(``mct_dec_write``, with the window FIFO, load delay, replay and stages w1 to
w3) are kept per context. Each
context has its own valid bits, step fields (``issue_t``) and level-1 swap
bit in every stage, so blocks start, drain and stop on their own. The rows of
a segment and the selects and addresses of an engine or bank port load
under the valid of their owner.

=========================================  ===============================================
state                                      kept per
=========================================  ===============================================
valid, step fields, swap (s1 to s4,        context
w1 to w3), window FIFO, load delay,
replay count, write pass base and half
rows from the address units (s1, w1)       segment
sub-block indices (s1, w1)                 lane slot
network selects, lane, active flag         engine
bank enables and words, decision word      bank port
and column
tail betas (one ``mct_tail_beta`` pair)    context
=========================================  ===============================================

The window FIFO of a context holds the read state of every lane of the group
(the common remainder and step, and the quotients of all its segments), and
each write unit loads its own slice of it when the window replays.

**Bank addressing.** Every bank takes its address from the row of its own
segment's unit and from the configuration of its segment's owner (P,
``group_log`` and ``cb_base``). With G = E << group_log, bank B + k of a
group serves sub-block b = (k - row) mod G in a cycle, which is simply
(bank - row) mod G because B is a multiple of G. The bank is read when b is
below P, at word floor(row/G)·P + b (plus ``cb_base`` in the code block
buffer). An engine of the group works on lane pass_base + rank, where rank
counts the unfenced engines of the group below it, and selects bank
B + (row + b) mod G for the sub-block b of its lane. Parity reads use the
natural row and b equal to the lane. The selects of all engines go into the
same S-port networks, and two groups never have a bank in common, so reads
and writes of different blocks never meet.

For example, in the large build step 70 of a K = 128 block (P = 4, M = 32,
G = 4) on context 1 is sub-block 2, row 3 of the even half. In constituent 1
it sits in bank 4 + (3 + 2) mod 4 = 5 at word 0·4 + 2 = 2 of the block's
region, and the engine of lane 2 selects bank 5.

The hard-decision write of a bank port gives its word and column. A chunk of
a group-G block holds 16·G/S rows, so row r of sub-block b goes to word
floor(r/(16·G/S))·P + b and column floor(r/G) mod (16/S) of the bank. For the
step above that is word 2 and column 0. G = S gives every address of the
memory layout section.

**Engines and tails.** At ``ctx_commit[j]`` every engine of the group takes
the context, algorithm, scale and code of the block into its own registers.
The engine takes its step fields and pass base from its own context in stage
4, and ``engine_busy`` shows an engine with a step in that cycle. The tails
of a block are read while its ``tail_valid[j]`` is high, with the slot of that
context on ``dec_cb_tail_rd_slot``, and each context has its own pair of tail
beta units, so a commit never disturbs the tails of a running block.
``pipe_idle[j]`` is high when nothing of context j is in flight in its read
stages, its write side, its part of the boundary store and the engines of
its segments.

The bound checker ``mct_decoder_checker`` asserts, for every cycle and every
running block, that no two engines read or write one bank of a half or
store, that every engine reads and writes only banks of its own block's
group, that every bank read belongs to a block that owns the bank's segment,
and that an engine works only for the block that owns its segment and
changes block only while idle. Per context it keeps the pass coverage, lane
uniqueness, window spacing and swap checks of the single-block decoder.

QPP address unit
----------------

The unit keeps π(bM + t) = Q(b, t)·M + R(t) in quotient and remainder form.
R(t) is common to all lanes, and Q(b, t) is the sub-block index of lane b.
The forward increment δ(x) = (f1 + f2·(2x + 1)) mod K satisfies
δ(bM + t) = (δ(t) + M·c(b)) mod K with c(b) = (2·f2·b) mod P, and it grows by
2·f2 mod K every step. Setup prepares, with iterative units and no divider:

* lane_q0(b) = π(bM)/M and lane_c(b) = c(b) for every lane,
* delta_q0, delta_r0 with δ(0) = (f1 + f2) mod K = delta_q0·M + delta_r0,
* second_q, second_r with 2·f2 mod K = second_q·M + second_r.

One step adds the remainders with one conditional subtract of M and adds the
quotients modulo P. The backward pass runs the same recurrence in reverse
from the state that the forward pass had at the window end. Natural order is
the same unit with π the identity (lane_q0(b) = b and all increments 1).

**Lane base.** A unit can serve a slice of a larger block's lanes. With
``cfg_lane_base`` = a, unit lane l is lane a + l of the block, so it seeds
from lane_q0(a + l) and lane_c(a + l), or from a + l in natural order. The
ARP mode takes lane_q0(a + l) of its seed in the same way. The packed decoder
gives the units of each segment the lane base of that segment in its block,
and the encoder keeps the default of 0.

**ARP mode.** For the duo-binary code the unit steps one couple per command
on a small datapath of its own beside the QPP one, and the code select picks
which of the two drives the outputs. Interleaved position j holds the natural
couple π(j) = (P0·j + Q(j mod 4) + 1) mod N, with Q = 0, N/2 + P1, P2 and
N/2 + P3 for j mod 4 = 0, 1, 2 and 3. Because 4 divides M, couple bM + j of
lane b has the same class mod 4 as j, so π(bM + j) = (π(j) + b·P0·M) mod N.
Every lane therefore shares the remainder R(j) = π(j) mod M, and lane b holds
the quotient (π(j)/M + b·P0) mod P. Going from j to j + 1 adds
d(c) = (P0 + Q((c + 1) mod 4) - Q(c)) mod N with c = j mod 4, so a forward
command adds d(j mod 4) and a backward command takes away d((j - 1) mod 4),
with one conditional correction by M on the remainder and by P on the
quotients. Since π(0) = 1 for every block and M is at least 16, lane b starts
at remainder 1 and quotient b·P0 mod P.

Setup fills an ``arp_seed_t`` for the job:

===================  ============================================================
field                value
===================  ============================================================
lane_q0(b)           b·P0 mod P for every lane b below P, 0 for the other lanes
increment_q(c)       d(c) div M, for c = 0 to 3 (always below P)
increment_r(c)       d(c) mod M, for c = 0 to 3
===================  ============================================================

Each d(c) takes two additions and a subtraction modulo N from the descriptor
values, and dividing it by M needs at most P - 1 subtractions, so setup can
reuse the iterative units of the QPP seeds. For example N = 64, P = 4
(M = 16), P0 = 19, P1 = 34, P2 = 12 and P3 = 14 give d = 21, 29, 53 and 37,
so increment_q = 1, 1, 3, 2, increment_r = 5, 13, 5, 5 and
lane_q0 = 0, 3, 2, 1. The encoder needs a seed of its own prepared with P = 1
and M = N, where increment_q is 0, increment_r(c) is d(c) and lane_q0 is 0.
In natural order (``cfg_interleave`` low) the seed is ignored and the unit
walks the identity from remainder 0 with quotient b in lane b.

The row of a couple is R(j) itself, because a couple fills one row across
both halves, so ``row_even`` and ``row_odd`` are equal and so are
``sub_even`` and ``sub_odd``. The parity of the natural couple index π(bM + j)
is the low bit of R(j) (M is even) and is the same in every lane. The unit
gives this parity on ``couple_odd`` rather than a swap flag, and the units
that apply the level-1 swap of A and B decide which parity is swapped. For
N = 48, P0 = 13, P1 = 24, P2 = 0 and P3 = 24 the first four positions hold
couples 1, 14, 27 and 40, so ``couple_odd`` reads 1, 0, 1, 0.

In encoder mode ``cmd_init`` loads π(0) to π(3) into the first four encoder
positions (1, then each previous one plus d(c) modulo N) and gives all four
the step 4·P0 mod N, the sum of the four increments. Each ``cmd_forward``
adds that step, because π(4j + 4 + c) - π(4j + c) = 4·P0 mod N, so the
positions run through π(4j) to π(4j + 3). The other encoder positions stay 0.
``enc_couple_odd`` gives the parity of each of the four.

Packed blocks
-------------

A block of K = 128 has P = 4 and would leave 12 of the 16 engines idle, so
we let several small blocks decode at once, each on its own group of engines
and banks. The engines fall into Q segments of E = S/Q engines (Q = 4 and
E = 4 in the large build, Q = 2 and E = 2 in the small one). A block takes an
aligned group of G = E << group_log engines, that is segments j to
j + G/E - 1 with j a multiple of G/E, and the banks of the same indices in
every store that the lanes address. The block's state lives in context j,
named after its first segment, so two running blocks never share a context,
an engine or a bank. A block of G = S is a whole-array block and runs exactly
as before packing.

Setup chooses G per block. It takes the smallest G that is at least P and
for which, with G < S, the region (floor((rows - 1)/G) + 1)·P stays within a
(Q + 2)-th of the pool, the P·windows boundary values fit the boundary banks
of the group and the decisions fit the group's columns of the hard-decision
store. G = S always qualifies, and the region of the block is sized from the
chosen G. In practice the region cap decides: K = 128 gets G = 4 with a
16-word region, while K = 1,544 (P = 4) would need 196 words at G = 4 and
100 at G = 8 and so runs on the whole array.

Inside a group, row r of sub-block b sits in bank B + (r + b) mod G at word
floor(r/G)·P + b, with B = j·E the group's first bank, and the boundary
store keeps window index n in bank B + n mod G at word floor(n/G). Rate
recovery does not know the group, which is chosen only at commit, so it
writes the block in this layout into every one of the S/G groups of its
region. The deinterleave of a small block then writes G positions of a
stream and half a cycle instead of S.

The hard-decision store departs from the first plan, which gave each group a
range of words. A word of the store is a set of columns, one per half, bank
and row group, and each column has exactly one write port. We let a group own
the columns of its own banks in every word of both buffers instead. A chunk of
a block on G engines then holds 32·G/S decisions, chunk c of sub-block b is
word c·P + b as before, and row r of the chunk is in the column of bank
B + (r + b) mod G, row group floor(r/G). The write ports stay as they are,
two blocks never meet in a column, and the reader simply takes narrower
chunks for small groups (8 decisions a read for G = 4 in the large build).
The first plan would have needed several write ports per column.

Each context has its own sequencer state, address units, pipeline valid
bits, boundary latches, tails or wrap values, abort bit, stop rule state and
retiring job. The address units come in segments of E lanes, and a block
drives the units of all its segments with lane offsets (s - j)·E. The read,
parity and write networks, the banks and the CRC and output unit are shared.
Check and final jobs of every context queue for the CRC and output unit in
posting order, and each verdict returns to its context. Regions are released
in the order they were allocated, so a block that ends early waits with its
release until the blocks committed before it have released theirs.

Blocks commit from the head shadow slot in order, onto the free aligned group
of their size with the most unfenced engines. A skipped block takes no group
and is reported at once. A fence reaches each running block at its next
half-iteration boundary, with that block's pipeline drained. A block whose
group would be left with no unfenced engine keeps its previous mask until it
ends, which is the only way a fenced engine can still work after the fence
write, and its acknowledge waits for that.

Rate recovery layout
--------------------

The rate-recovery buffer holds one circular buffer of Kw soft values in three
arrays (v0, v1, v2) of 32 banks. Element (column c, row r) of an array sits at
a = c·R' + r, with R' the odd one of R and R+1, in bank a mod 32 at word
floor(a/32). A write of up to 32 consecutive positions within one column and a
read of one row across 32 columns are both conflict-free. Because of the v2
offset, row r of v2 holds y2 positions 32r+1 to 32r+31 and 32r+32, so the
deinterleave pass keeps column 31's value of the previous row read and uses it
as position 32r of the current row. Position 0 of y2 is always null.

Rate recovery keeps up to three jobs in flight, in a back, a front and a next
stage. The back job deinterleaves the buffer into its code block region. The
front job builds its column tables, four columns a cycle, fetches its LLR and
HARQ-in streams, and starts its combine pass once the deinterleave has read
the last row and every earlier HARQ-out write has its response. When the front
job starts its combine pass, the next job is taken and issues its LLR reads
right behind those of the front job. It comes to the front when the front job
moves to the back stage, usually with its LLRs already in the prefetch FIFO.
HARQ-in reads are still issued by the front job only, because they must wait
for the HARQ-out responses of every earlier job.

When a job needs only one pass over the circular buffer (E at most
Ncb - 3·ND - 2·F), HARQ-out streams from that pass: the beats from the one
holding k0 to the end go first, then those from 0 up to k0. When k0 is not the
first byte of its beat, that beat is written twice with complementary byte
strobes. Jobs with more passes write HARQ-out in a pass of their own. After a
DMA error or an abort, the beats that HARQ-out requests already issued still
owe the DMA master go out with every strobe off; beats already handed over
keep their strobes.

The DMA read buffer gives 16 beats each to the descriptor and encoder input
clients and 96 beats each to the LLR and HARQ-in streams, which is what the
two streams need to run at full rate behind a memory with 100 cycles of mean
latency.

The LLR prefetch FIFO holds the beats of the front and the next job in order,
each tagged with its job. We count the beats still owed to each job, and a
beat belongs to the front job while the front job is owed any, because the
next job starts its requests only once the front job has issued all of its
own. The walk takes only beats of the front job. A halted job drops its beats
as they arrive and pops those already in the FIFO, and it hands over only
when it is owed nothing and has no beat left, so the next job finds the FIFO
holding its own beats alone. An abort or a DMA error of the next job is kept
in the next stage and takes the job through the drain state once it is in
front.

**Pace.** In a stream of short jobs each job spends a cycle in the prepare
state, nine building its tables, a few waiting for the deinterleave of the job
before it to read the last row, and then its combine pass. For K = 128 with
E = 396 in the large build that is 1 + 9 + 6 + 85 cycles, plus a cycle in the
pass state, so 102 cycles a job when the next job's LLRs are back in time. The
next job issues its reads when the front job starts to combine, so behind the
top-level memory they often arrive after those 102 cycles. The rate recovery
bench measures a stream of 40 such jobs behind the 100-cycle memory with
25 % stalls, after the first eight, and fails above 140 cycles a job in the
large build, where four groups of K = 128 blocks need one every 140 cycles.
In the small build it fails above 355.6 cycles, the time a K = 64 block may
take at 0.18 information bits a clock.

=====  =====  =====  ======================  =====================
build  K      E      cycles a job (bench)    limit
=====  =====  =====  ======================  =====================
large  128    396    127.0                   140
small  64     204    116.1                   355.6
=====  =====  =====  ======================  =====================

**Code block writes.** The deinterleave pass writes each block in the layout
of its engine group. The job carries ``group_log``, and the block runs on
G = (S/Q) << group_log engines (Q = 4 in the large build, 2 in the small
one). Row r of sub-block b goes to bank g·G + (r + b) mod G at word
cb_base + floor(r/G)·P + b. The group itself is only chosen when the decoder
commits the block, so rate recovery writes the same words into every group
g = 0 to S/G - 1 of the region. The chunk writer cuts each row into chunks of
up to 2G steps inside one sub-block, and a chunk writes G positions of each
stream and half into every group in one cycle. A block of G = S is written
exactly as before, with the same chunks and cycles. For example K = 128 in the
large build has P = 4, M = 32 and G = 4. Step 71 is the odd half of row 3 of
sub-block 2, so it is written at word cb_base + 2 of banks 1, 5, 9 and 13.
The tails do not depend on the group.

Duo-binary rate recovery
------------------------

A duo-binary job has no circular buffer, HARQ or sub-block interleaver. Rate
recovery stores the job's LLR stream in the rate-recovery buffer, and the
deinterleave pass expands it into the code block buffer with 0 at every
punctured Y and W and sat6 on every value, as for the LTE code. The front job
skips the column tables and goes from its setup cycle straight to waiting for
the buffer. Otherwise it takes the same states as an LTE job without HARQ, so
the overlap of jobs in the three stages, the LLR reads, aborts and DMA errors
work as they do there. Jobs of the two codes may follow each other in any order.

**Stream store.** ``mct_rr_db_fill`` takes the LLR beats in place of the
combine pass. The stream has three sections, in the order of the interface
specification (Duo-binary code, Puncturing and the coded stream): the
systematic pairs from byte 0, the kept Y pairs from byte 2N and the kept W
pairs from byte 2N + 2·n_Y up to E. Each section goes to its own array (v0, v1
and v2) from its first byte rounded down to a multiple of 32. Stream byte s of
a section that begins at byte t is therefore placed in bank s mod 32 at word
floor(s/32) - floor(t/32), and a beat is written without any rotation. A beat
that holds a section boundary writes two arrays, or three when very few Y are
kept. A section fills at most 4,830 positions (2N plus an offset of up to 30)
of the 6,176 in an array.

For example, N = 24 at rate 2/5 has E = 120, with the Y section from byte 48
and the W section from byte 96. Y1_0 (byte 48) goes to bank 16 of v1 at word
0, and W1_0 (byte 96) to bank 0 of v2 at word 0.

**Rows.** ``mct_rr_db_rows`` gives the deinterleave one row per read in place
of the column permutation. Row r holds couples 16r to 16r + 15 in the shape of
an LTE row of 32 steps: columns 2i and 2i + 1 hold A and B of couple 16r + i
in stream 0, Y1 and W1 in stream 1, and Y2 and W2 in stream 2. Row r of v0 is
word r. The kept Y pairs of a row are consecutive in v1, so one read of the 32
positions from the row's first pair covers all of them. Couple i takes the
pair 2c positions on, where c counts the kept couples before it in the row, or
0 when its own Y is punctured. The keep bits of a row are y_pattern at
(16r + i) mod period for i = 0 to 15. We read them from a copy of the pattern
repeated to 31 bits, starting at the row's phase. The phase moves on by 16 mod
period every row and the first pair by twice the row's kept count. The
repeated pattern and 16 mod period are loaded at the start of the pass from
tables indexed by the period. W works the same way from v2.

**Writes.** The chunk writer of the LTE code does the rest. It is given the
job as a block of 2N steps in sub-blocks of 2M steps, ceil(N/16) rows, no
filler and ND = 0, and it writes no tails. Its chunks of up to 2G steps carry
G couples of all three streams a cycle into each group, which is the rate of
an LTE block of the same group.

**Job fields.** The context unit hands a duo-binary job over in the same
``rr_job_t`` as an LTE job. The fields below must hold the values given, and
filler, rv, rows, ncb, k0, colperm and both HARQ addresses are ignored. For an
LTE job the new fields are ignored and the context unit drives them with
code = LTE and zeros. Rate recovery derives nothing by iteration for the mode.
It forms ceil(N/16), the section offsets and the pattern tables itself.

=============  ============================================================
field          duo-binary job (code = 1)
=============  ============================================================
code           ``CODE_DB``
k              N, the number of couples
e              E, the number of LLRs in the stream
p              P, the largest p not above S with 4p dividing N and N/p at
               least 16
m              M = N/P, couples in a sub-block
harq           ``HARQ_NONE``
y_pattern      the descriptor's y_pattern (bit i covers couples j with
               j mod period = i)
w_pattern      the descriptor's w_pattern
y_period       the descriptor's y_period, the period minus one
w_period       the descriptor's w_period
y_kept         n_Y, the number of couples j from 0 to N-1 whose Y is kept,
               which setup has from the check of E
slot, cb_base  as for an LTE job
llr_addr       the descriptor's in address
=============  ============================================================

Nothing in rate recovery derives n_Y again, and the Y and W sections are split
by ``y_kept`` alone. The bound checker ``mct_rate_recovery_checker`` therefore
compares it with the Y pairs that the rows have consumed when the last row is
read, leaving out the couples of that row at or past N.

**Throughput.** The rate recovery bench runs eight jobs back to back behind
the 100-cycle memory with 25 % stalls on the read data, and checks each size
against three iterations of the array at the half-iteration target of
M + L + 14 cycles. The LLR reads set the pace. The next job's reads go out
while the current job stores its stream, but the next store still waits for
the deinterleave of the job before it, so the largest jobs gain little from
this.

=======  ====  =====================  =====================  ====================
N        rate  large, cycles per job  small, cycles per job  half-iteration
                                                             target, large/small
=======  ====  =====================  =====================  ====================
2,400    1/3   938                    2,226                  190 / 638
2,400    1/2   648                    1,661                  190 / 638
2,400    6/7   409                    1,159                  190 / 638
752      1/3   277                    658                    230 / 230
212      1/3   129                    196                    246 / 246
=======  ====  =====================  =====================  ====================

A job of N = 2,400 at rate 1/3 takes 4.9 half-iterations of the large array and
3.5 of the small one, so rate recovery keeps up from three iterations on. The
LTE code at K = 6,144 with HARQ combining needs 7.7 half-iterations in the
large build.

Turbo encoder
-------------

``mct_encoder`` takes encode jobs from the context unit and moves each one
through five stages in job order. The input stage reads the K information
bits into the job's bit store. The trellis stage runs both constituent
encoders at eight bits a cycle and writes d0, d1 and d2 row by row into a
staging RAM. A copy moves the rows into the sub-block interleaver matrices
once they are free. Bit selection walks the circular buffer from k0 and packs
E bits into output beats, and the output stage writes them. While one job
selects and writes, the next one reads its input and encodes into the
staging RAM. Two jobs can be in the unit at once (EncSlots).

=======================  ==========  ==========================================================
port                     direction   meaning
=======================  ==========  ==========================================================
ctx_enc_job_valid/ready  in/out      job handshake, ``ctx_enc_job`` (``enc_job_t``)
enc_ctx_done_valid       out         pulse: the oldest job is finished, ``enc_ctx_done``
                                     (``enc_result_t``)
ctx_enc_abort[EncSlots]  in          abort level per encoder slot
enc_dma_in_*             out/in      read client (request, data, last, resp)
enc_dma_out_*            out/in      write client (request, data, strobes, last, response)
=======================  ==========  ==========================================================

The parameter ``AxiDataW`` is the data bus width (256 in the large build and
128 in the small one).

**Setup.** When a job is accepted a small sequencer derives its values in
about 25 cycles, without a divider. R = (K + 35)/32 is a shift, Kπ = 32R,
ND = Kπ - K - 4, Kw = 96R, and Ncb is the descriptor value or Kw. The factor
ceil(Ncb/8R) is counted by adding 8R until the sum reaches Ncb, which takes at
most 12 steps. k0 = R·(2·ceil(Ncb/8R)·rv + 2) is then one small product, and
one subtraction of Ncb brings it below Ncb. A five-step restoring division by
R turns k0 into the column slot and row where the walk starts. For the QPP
we step π(x + 1) = π(x) + δ(x) with δ(x + 1) = δ(x) + 2·f2, all modulo K,
for sixteen cycles. That gives π(0) to π(7) and the steps of eight
δ8(t) = π(t + 8) - π(t). In the same cycles 2·f2 is doubled six times to
128·f2 mod K, the amount by which every δ8 grows per step of eight.

**Input and bit stores.** The input is K/8 bytes, read in requests of eight
beats with at most 16 beats outstanding, which is the client's share of the
DMA read buffer. Each of the two job table entries has a flop store of 768
bytes. Byte j goes to word j of the entry's store, so bank t of the store
(bit t of every word) holds the bits x with x mod 8 = t. Beats past K/8 bytes
land in unused words. With a store per entry the next job's input read never
waits for the encoding of the job before it. The filler is applied when the
store is read, so the first F bits enter the encoder as 0 whatever memory
holds.

**Encoding.** Every cycle the trellis stage reads word j for constituent 1
and the eight bits at π(8j) to π(8j+7) for constituent 2. Because f1 is odd,
f2 is even and 8 divides K, π(8j + t) mod 8 does not depend on j, and the
eight lanes use eight distinct banks in every cycle of a job. The
interleaved positions come from ``mct_qpp_agu`` in encoder mode (parameter
``EncoderMode``). There ``cmd_init`` loads π(0..7), δ8(0..7) and 128·f2 mod K,
each ``cmd_forward`` adds δ8 to every position and 128·f2 to every δ8, one
modular add per register, and ``state`` carries the eight positions. The
decoder part of the unit runs beside it in natural order with P = 1 and
M = K and is not used. The next cycle applies eight steps of both trellises
(the chain is eight XOR stages deep) and writes eight values of each stream
to the staging. One more write after the last word places the twelve tail
bits at k = K to K+3 as in the placement table. A K = 6,144 block takes 768
cycles plus about five of pipeline.

**Staging and interleaver matrices.** Each stream has a flop matrix of
RowsMax rows of 32 columns, 18,528 flops in all. Value d(k) of streams 0 and
1 belongs at position k + ND, row (k + ND)/32 and column (k + ND) mod 32, from
a base position that moves by eight per cycle and may run into the next row.
Stream 2 goes one position lower, at (k + ND - 1) mod Kπ, so that column C of
its matrix holds exactly the values that v2 takes with the one-position
offset. With ND = 0 its first value lands in the last position of the matrix.

The trellis does not write the matrices directly. A row buffer per stream
collects the eight values of each write, and when a row of stream 2 closes,
the row of all three streams goes into a staging RAM (``mct_ram_1r1w``,
RowsMax words of 96 bits). Stream 2 closes its rows at most one write after
streams 0 and 1, so their rows wait in a holding register for it. With
ND = 0 the first value of stream 2 belongs in the last row, and that bit is
held back and merged into the last row at the end of the job, because the
RAM has no bit enables and the previous job's copy may still have to read
that row. The copy starts when bit selection of the previous job is done. It
reads one row a cycle and writes it whole into the matrices, waiting for rows
the trellis has not closed yet, so a copy that starts while its job still
encodes ends a few cycles after the encoding. The next job may start writing
the staging RAM as soon as the copy has started, because the copy reads a row
a cycle and the trellis needs four cycles to close one.

Nulls are never stored. Bit selection recognises them from the position
alone: in streams 0 and 1 a position below ND + F is null, and in stream 2 a
position below ND - 1, or the last position when ND is not 0.

**Bit selection.** The walk moves in windows of 64 positions. In the v0 part
of the circular buffer a window covers up to 64 rows of stream 0, and in the
interleaved v1 and v2 part up to 32 rows of streams 1 and 2. A window runs on
across column ends, so for small R it covers several columns. Its first
column is read whole from the starting row r0. Sixteen low column ports read
the first rows of the next sixteen column slots, and port p starts
p·R - r0 rows into the window. The column after port 16 also ends a window,
which limits only R = 2 and 3 in v0. The offsets p·R - r0 are kept in
registers, and the next window's offsets come from the products p·R, taken
once per job, so no division is needed. A window never passes the end of v0
or Ncb. At Ncb the walk wraps to position 0, and a window that starts at an
odd position of the v1 and v2 part skips its first value.

**Low port rows.** A low port only needs the rows that some walk can bring
into a window, and only those rows are wired out of the matrices and into the
window slots. Port p starts at least (p - 1)·R + 1 rows into a window of W
rows, so it can never take more than min(R, W - 1 - (p - 1)·R) rows. The
walk also fixes where windows start. We call a stretch of the walk a pass. A
pass starts at k0, at 0 after a wrap or at the start of v1 and v2 when v0
ends, and moves on by whole windows. So for R of 4 or more a window of v0
starts 64·j rows after its pass began, and a window of v1 and v2 starts 32·j
rows after. For R of 6 or more k0 is a multiple of R, because it never wraps.
Five of the 32 bounds are smaller than the first rule gives because of this.
For example,
port 2 could take 31 rows of v0 only with R = 32 and a window starting at row
31, or with R = 31 and a window starting at row 29 or 30. With R = 32 every
window of v0 starts at row 0. With R = 31 the start rows step by two, and the
window that starts at row 30 is the 16th of its pass, by which time port 2
would lie past the last column.

The rows per port come from ``dv/model/low_reach.cpp``, which walks the
windows of every job that validation admits (every K, every Ncb from K to Kw
and every rv) from the rules above, independently of the RTL, and writes the
table as the package ``mct_enc_low_pkg``. ``make -C dv/model low-rows``
regenerates it, and the model test fails when the committed package differs.
Every bound in the table is reached by some job, and the formal proof
``enc_low_bound`` shows that no walk takes a row past it.

====  ==========  ================
port  v0 rows     v1 and v2 rows
====  ==========  ================
1     63          31
2     30          15
3     20          10
4     15          7
5     12          6
6     10          5
7     8           4
8     7           3
9     6           3
10    6           3
11    5           2
12    5           2
13    4           2
14    4           2
15    4           2
16    3           0
====  ==========  ================

A row beyond the bound reads as zero, and selection masks it with a constant,
so it adds no multiplexer input. Port 16 never reaches v1 and v2, because it
would need R = 2 and a window starting at row 1, and with R = 2 those windows
always start at row 0.

Each window gives 64 slots with a keep mask that drops nulls and positions
outside the window. For a low port the null rows of column c in streams 0
and 1 are the first floor(N/32) rows, plus one when c is below N mod 32, with
N = ND + F. The next stage compacts each half of 32 slots on its own, each
slot counting the kept slots below it, and then moves the upper half down to
follow the lower one. The packer appends up to 64 values to the beat under
construction, pushes a beat into the output buffer whenever it is full, and
stops after exactly E values. The last beat is padded with zero bits, and its
strobes cover ceil(E/8) bytes of the output in total. Every stage holds while
the output buffer is full. For K = 6,144 a pass over the whole buffer of
18,528 positions takes about 290 cycles, well under the encoding.

**Output writes.** The output buffer is a ``mct_ram_1r1w`` of 32 beats with a
three-entry prefetch queue in front of the write client. A request of up to
16 beats is issued only when all its beats are in the buffer and the data of
the previous request has gone, so that every request boundary is a point
where the job can stop. The write response of each request is counted
against its job, and the job is reported once all of them are in.

**Abort and errors.** An abort during the input read stops the issue of
requests, takes and drops the beats already requested, and the job skips the
later stages. An abort seen at a request boundary of the output stops the
writes. The output stage then drops the job's remaining beats, and bit
selection ends the job at once with one last beat so that the dropped beats
end where the job does. A job whose last request was issued completes
normally. An error response on the input read stops the job like an abort and
reports reason 5, and one on an output write stops its further writes and
reports reason 6, both plus 128 for DECERR. A job reports either aborted or
dma_error, never both.

**Throughput.** The ``encoder`` entry of ``make test`` runs the unit bench
with a memory of 100 cycles of latency and no backpressure. There a
K = 6,144, E = 18,444 job takes 1,407 cycles from acceptance to its report in
the large build and 1,533 in the small one, and a stream of such jobs
completes one every 773 cycles in both builds, which is the encoding. Bit
selection has to run at about twice the encoding rate for this, because only
two jobs can be in the unit. The third job is accepted when the first
reports, so two periods must cover one job's input read, encoding, bit
selection and last write response.

Nulls use up some of the positions of a window, so for E = 3(K + 4) small
blocks select fewer values a cycle than large ones. The same entry of
``make test`` measures 32.4 values a cycle for K = 40 (R = 2, ND = 20) in the
large build and 32.6 in the small one, the slowest block size it tries, and
between 38 and 64 for the others.

======================================  ==============================================
storage                                 implementation
======================================  ==============================================
bit stores, 2 × 6,144 bits              flops, one word and eight bank reads
staging, 193 rows × 96 bits             ``mct_ram_1r1w``, one row write and one row
                                        read a cycle
interleaver matrices, 3 × 193 × 32      flops, one whole column and the first
                                        rows of sixteen more columns a cycle
output buffer, 32 beats                 ``mct_ram_1r1w`` and a prefetch queue
======================================  ==============================================

**Duo-binary jobs.** A job with code = 1 takes the same stages and job table
entries as an LTE job, and jobs of the two codes follow each other in any
order. The setup sequencer still runs, but only its row count is replaced,
by ceil(N/16). The input stage reads N/4 bytes, so byte m of the store holds
couples 4m to 4m + 3.

The trellis stage takes four couples a cycle in two passes over the N/4
words. Constituent 1 reads word j. Constituent 2 reads couples π(4j) to
π(4j + 3), which the address unit gives in its ARP encoder mode, as bit
positions 2π and 2π + 1 of the store. Four consecutive positions fall in
the four classes mod 4 and their couples in four distinct classes, so the
eight bits of a cycle come from eight distinct banks, as for the LTE code.
Constituent 2 exchanges A and B of every couple whose natural index π is
odd (``enc_couple_odd``). The first pass runs both constituents from state
0 and writes nothing. Once its last word has left the trellis, the two final
states index the circulation state table in row N mod 7, the address unit
is loaded again, and the second pass starts from the circulation states.
The checker asserts that each constituent ends the second pass in the state
it started from.

The second pass writes three streams of 2N bits into the staging, four
couples a cycle from row 0 and column 0, with no ND offset and no tail
write. Bits 2j and 2j + 1 hold A_j and B_j in stream 0, Y1_j and Y2_j in
stream 1, and W1_j and W2_j in stream 2. Y2_j and W2_j are the parities of
constituent 2 at interleaved step j. The copy into the matrices is the same
as for an LTE job.

Bit selection does not walk a circular buffer for the mode. It reads one
whole row of one stream a cycle through a row port of the matrices, all
rows of stream 0, then of stream 1 and then of stream 2, and hands 32 slots
to the compaction stage. Every systematic bit is kept. In streams 1 and 2
both bits of couple j are kept when bit (j mod period) of the Y or W pattern
is set. At the start of the job each pattern is repeated over 32 couples, so
the keep bits of a row of 16 couples are a slice of it at a phase below the
period, and the phase moves by 16 mod period from row to row. The packer
stops after exactly E values, which drops the punctured tail of stream 2,
and the output stage writes the stream as for an LTE job.

Two passes of N/4 cycles set the rate. Behind a memory of 100 cycles of
latency without stalls, the encoder bench measures, at rate 1/3:

=====  ==========================  ==========================  =================
N      one job, large build        one job, small build        a job in a stream
=====  ==========================  ==========================  =================
2,400  1,995 cycles                2,115 cycles                1,207 cycles
752    754 cycles                  762 cycles                  383 cycles
=====  ==========================  ==========================  =================

A single job is measured from acceptance to its report, and a job in a
stream as the distance between reports of back-to-back jobs, which is the
same in both builds.

At the half-iteration target of M + L + 14 cycles, N = 2,400 in the large
build (P = 15, M = 160, L = 16) takes at most 190 cycles a half-iteration,
so the encoder keeps up with the array when blocks take four iterations or
more. N = 752 (P = 4, M = 188, L = 28) takes at most 230 cycles a
half-iteration, and the encoder keeps up from one iteration.

A synthesis of the trellis stage alone with the block flow, at the slow
corner and 3,125 ps, puts its worst path in the address unit's ARP start,
which adds the four seed increments in a chain when ``cmd_init`` loads
π(0) to π(3) and the common step. That path has +428.9 ps of slack. The
same run of the selection stage (46,586 cells) gives +744.0 ps, still on
the LTE packer's strobes, with +1,629.3 ps from the row data of the matrices
to the run stage. The row port inside the matrices has not been timed, and
the layout figures of these stages are older than the mode.

Register file
-------------

``mct_regs_queues`` only wires the register file's units together.
``mct_regs_apb`` holds the APB decode, the read multiplexer, the registered
response, the global status, error and interrupt registers and the
eligibility flops, while the tables, counters, rings, commands, arbiter,
statistics, completion writes and coalescing each have their own unit
(``mct_regs_tables``, ``mct_regs_perf``, ``mct_regs_ring``,
``mct_regs_flush``, ``mct_regs_wrr``, ``mct_regs_stats``, ``mct_regs_cpl``
and ``mct_regs_irq``).

The per-queue statistics (QSTAT registers of the interface specification)
live in ``mct_regs_stats``. Every queue has its own live counters and its own
snapshot, both in flops, but the adders are shared by all queues, because at
most one completion record retires per cycle. A record goes through two
stages.

=======  ==================================  ==================================================
stage    cycle                               work
=======  ==================================  ==================================================
fetch    the registered B response of the    the status picks one of the seven status
         record's write                      counters, and that counter and the three sums of
                                             the record's queue are read into flops
update   the next one                        a 32-bit increment, the 48-bit bit sum and two
                                             32-bit sums are formed and written back to the
                                             queue's live counters
=======  ==================================  ==================================================

When two records of one queue come in consecutive cycles, the counters that
the second one fetches do not hold the first yet. The fetch stage then takes
the sums that the update stage is writing, and the status count too when
both records pick the same counter. A QSTAT_CTRL clear zeroes the operand in
whichever stage it meets a record. A record whose update falls in the cycle
of a clear is therefore the first one counted after it, and a snapshot taken
in that cycle does not hold it. This is the cycle behaviour of the earlier
design with one set of adders per queue, so software sees no difference.

A decode record with status OK adds its K to the bit sum, or 2N for a
duo-binary job, whose record holds N in the k field. The record has no room
for the code, so the context unit gives it beside the record
(``ctx_regs_cpl_code``), and the completion writer keeps it with the counted
fields in its list of outstanding writes until the B response. The fetch
stage doubles k for a duo-binary record.

Each adder runs from the update flops to the live counters, with only the
clear gating in front and the write select behind, so no path holds two adds
in a row. The queue multiplexer of the fetch stage ends in flops. A generic
Yosys synthesis of the module with eight queues, run outside the make
targets, gives 15,726 cells, against 20,010 with an adder set per queue. Most
of the rest is the 5,376 flops of the live counters and snapshots and the two
read multiplexers.

The bound checker ``mct_regs_stats_checker`` asserts that the operand of
every update equals the live counters of its queue, that every record of a
defined status raises the sum of its queue's status counters by exactly one,
and that the bit sum rises by K or 2N exactly when a decode record with
status OK is counted.

Unit interfaces
---------------

All handshakes are valid/ready: a transfer happens in a cycle where both are
high, valid never drops before its transfer, and the payload holds still
while valid waits. Pulses are one cycle wide. Widths and structs come from
``mct_pkg``. Signal names follow source_destination_meaning, so the same wire
has the same name in both units and in ``mct_top``.

**Queue manager and context unit.** Per queue (index q):

==============================  =========  ============================================================
signal                          direction  meaning
==============================  =========  ============================================================
regs_ctx_enable[q]              to ctx     queue enabled
regs_ctx_sq_base[q]             to ctx     descriptor ring base (AddrW bits, 64-byte aligned)
regs_ctx_sq_size_log2[q]        to ctx     log2 of the ring size in entries (0 to 12)
regs_ctx_sq_tail[q]             to ctx     producer index with wrap bit (13 bits)
regs_ctx_sq_clear[q]            to ctx     pulse: the ring was moved or resized, restart SQ_HEAD at 0
ctx_regs_sq_head[q]             to regs    consumer index with wrap bit, advanced at acceptance
ctx_regs_head_valid[q]          to regs    a validated head descriptor is held
ctx_regs_head_class[q]          to regs    ``head_class_e`` of the held head
ctx_regs_fetch_busy[q]          to regs    a descriptor read of this queue is outstanding, or its
                                           refused head waits because two refused descriptors of
                                           the queue are still to complete
ctx_regs_room_decode            to regs    the job table can take a decode job
ctx_regs_room_encode            to regs    the encoder can take a job
regs_ctx_accept_valid           to ctx     pulse: accept the head of regs_ctx_accept_queue
regs_ctx_accept_queue           to ctx     queue index (QueueIdW bits)
ctx_regs_cpl_valid/ready        to regs    completion handshake
ctx_regs_cpl_queue              to regs    queue of the completion
ctx_regs_cpl                    to regs    ``cpl_t`` record
ctx_regs_cpl_code               to regs    ``code_e`` of the record's job, CODE_LTE for a refused,
                                           unreadable or flushed head. It is not part of the
                                           record and is not written to memory
ctx_regs_idle                   to regs    no job in the context unit, rate recovery, decoder or
                                           encoder
==============================  =========  ============================================================

Abort, flush and encode add these signals:

==============================  =========  ============================================================
signal                          direction  meaning
==============================  =========  ============================================================
regs_ctx_abort[q]               to ctx     pulse: abort every job of queue q accepted up to and
                                           including this cycle
regs_ctx_flush[q]               to ctx     level: queue q is flushing, so no new descriptor fetch
                                           starts for it
regs_ctx_accept_flush           to ctx     with accept: a flush acceptance. The context unit drops a
                                           held head, advances SQ_HEAD and queues a FLUSHED record
                                           behind the queue's earlier completions
==============================  =========  ============================================================

The queue manager raises accept only for a queue whose head is valid, whose
class has room, and which has a free completion slot. During a flush the
queue manager issues flush acceptances instead, one per descriptor between
SQ_HEAD and SQ_TAIL, each with a free completion slot, and only when
``ctx_regs_fetch_busy[q]`` is low and ``regs_ctx_flush[q]`` was already high
in the previous cycle, so a descriptor read that started before the flush has
finished. The context unit keeps head_valid and room stable until an accept,
so the queue manager may arbitrate on registered copies. SQ_TAIL and CQ_HEAD
only move forward, so the free completion slots that the arbiter sampled two
cycles before an acceptance are still free when it comes. The live global
tables reach the context unit as ``regs_ctx_crc_poly1``,
``regs_ctx_crc_poly2`` and ``regs_ctx_colperm``.

**Context unit, rate recovery and code block buffer.** The context unit
allocates a code block region (``ctx_cb_alloc_valid/ready``,
``ctx_cb_alloc_words``, answered by ``cb_ctx_alloc_base`` in the same cycle),
then hands the job over as ``ctx_rr_job`` (``rr_job_t``, valid/ready). Rate
recovery answers each job, in order, with ``rr_ctx_done_valid`` and
``rr_ctx_done`` (``rr_result_t``) after its last code block buffer write and
after the B responses of its HARQ-out writes. Regions are freed in allocation
order when the decoder pulses ``dec_cb_release_valid`` with
``dec_cb_release_words``.

**Aborts downstream.** The context unit keeps one abort bit per job table
slot and per encoder slot, set by ``regs_ctx_abort`` for every job of the
queue whose completion is not yet written, and cleared when the slot is
freed. It drives them as levels: ``ctx_rr_abort[JobSlots]``,
``ctx_dec_abort[JobSlots]`` and ``ctx_enc_abort[EncSlots]``. Each unit looks
at the bit of the job it works on and stops that job at its defined point
(interface specification, Abort and flush). Rate recovery lets the read
bursts it issued finish, drops their data, waits for the B responses of
HARQ-out writes already issued, and reports the job in order with
``aborted`` set in ``rr_result_t``. The decoder treats a committed block
whose bit is set as skipped, stops an active block at its next window
end, and reports either in order with ``aborted`` set in ``dec_result_t``.
Stopping at a window end is clean for the same reason as an early stop: the
next block's first half-iteration reads no extrinsic and starts from zero
boundary values. The decoder registers the abort bits, so it sees them one
cycle late. A block already in the retiring context completes
normally. The encoder behaves like rate recovery and reports with
``aborted`` set in ``enc_result_t``.

The context unit writes an aborted job's completion without waiting for a
unit that has not started on it. A decode job aborted before it asks for a
code block region is never allocated one, never handed over and needs
nothing downstream. Because a request that is up cannot be withdrawn, a job
aborted after asking for a region, or while it waits in ``ctx_rr_job``,
still goes to rate recovery and through the decoder as a skipped block, with
its bit set from the start. Rate recovery and the decoder must then move no
data for it. The ABORTED record of such a job, and of a job aborted after its
rate recovery report but before its commit, is written at once, and the
table slot and region are freed in order when the decoder reports the block.
Encode jobs follow the same rule: a job not yet offered on
``ctx_enc_job_valid`` is dropped, and one offered but not yet taken
completes at once and reaches the encoder with its bit set.

**Context unit and encoder.** Encode jobs go to the encoder in acceptance
order as ``ctx_enc_job_valid`` and ``enc_ctx_job_ready`` with
``ctx_enc_job`` (``enc_job_t``), and the encoder answers each in order with
``enc_ctx_done_valid`` and ``enc_ctx_done`` (``enc_result_t``) after the B
responses of its output writes. The encoder has two slots, so
``ctx_regs_room_encode`` is high while fewer than two encode jobs are accepted
and not yet retired.

A duo-binary encode job carries N in ``k``, P0 and P1 in ``f1`` and ``f2``,
and the fields below at the top of ``enc_job_t``, so a zero value is an LTE
job. The encoder reads all of them except ``y_kept``.

==============================  ==============================================
field                           value
==============================  ==============================================
code                            0 LTE, 1 duo-binary (``code_e``)
arp                             ARP seed prepared with P = 1 and M = N, so
                                ``increment_r(c)`` is d(c) and the rest is 0
n_mod7                          N mod 7, the row of the circulation table
y_pattern, w_pattern            the descriptor's puncturing patterns
y_period, w_period              the pattern periods minus one
y_kept                          couples whose Y is kept
==============================  ==============================================

**Context unit and decoder.** The first shadow slot is offered as
``ctx_dec_cfg_valid`` and ``ctx_dec_cfg`` (``dec_cfg_t``). The decoder pulses
``dec_ctx_commit`` in the cycle that it copies the slot into its active
registers, at a block boundary. A slot is offered only after rate recovery has
finished its job. ``ctx_dec_pending`` is high while a decode job is accepted
and not yet offered, which lets the decoder count idle cycles with the next
block ready and not ready separately. In ``dec_cfg_t``, ``windows`` is W and
``last_window_r4`` the number of radix-4 steps in the last window (16 to
31). For a duo-binary block both count couples. The decoder reports each block, in order, with ``dec_ctx_result_valid``
and ``dec_ctx_result`` (``dec_result_t``) after the B responses of its output
writes.

**Code block buffer ports.** There are three streams (0 systematic, 1 parity
1, 2 parity 2), two halves and S banks. Addresses on the ports are the region
base plus the word index, not yet wrapped. The buffer wraps them modulo the
code block pool of the build (``cb_pool_words`` in the store table above).

==============================  =========  ============================================================
signal                          direction  meaning
==============================  =========  ============================================================
rr_cb_wr_en[3][2][S]            to cb      bank write enable
rr_cb_wr_addr[3][2][S]          to cb      CbAddrW+1 bits
rr_cb_wr_data[3][2][S]          to cb      ChW bits
rr_cb_tail_wr_en                to cb      write the tails of one job slot
rr_cb_tail_wr_slot              to cb      JobSlotW bits
rr_cb_tail_wr_data              to cb      ``tail_llr_t``
dec_cb_rd_en[3][2][S]           to cb      bank read enable
dec_cb_rd_addr[3][2][S]         to cb      CbAddrW+1 bits
cb_dec_rd_data[3][2][S]         to dec     ChW bits, one cycle after the read enable
dec_cb_tail_rd_slot             to cb      JobSlotW bits
cb_dec_tail_rd_data             to dec     ``tail_llr_t``, combinational from flops
==============================  =========  ============================================================

**DMA clients.** Read clients are indexed by the ``RdClient*`` constants and
write clients by the ``WrClient*`` constants. Addresses are aligned to the data
bus width and lengths are in beats.

==============================  =========  ============================================================
signal                          direction  meaning
==============================  =========  ============================================================
X_dma_rd_req_valid/ready        to DMA     read request handshake
X_dma_rd_req_addr               to DMA     AddrW bits, bus aligned
X_dma_rd_req_beats              to DMA     DmaBeatsW bits, at least 1
dma_X_rd_valid/ready            to client  read data handshake, in request order
dma_X_rd_data                   to client  one beat
dma_X_rd_last                   to client  last beat of the request
dma_X_rd_resp                   to client  RRESP of the beat
X_dma_wr_req_valid/ready        to DMA     write request handshake
X_dma_wr_req_addr               to DMA     AddrW bits, bus aligned
X_dma_wr_req_beats              to DMA     DmaBeatsW bits, at least 1
X_dma_wr_valid/ready            to DMA     write data handshake, in request order
X_dma_wr_data, X_dma_wr_strb    to DMA     one beat and its byte strobes
X_dma_wr_last                   to DMA     last beat of the request
dma_X_wr_rsp_valid              to client  pulse: every burst of the oldest request has its B response
dma_X_wr_rsp_resp               to client  worst BRESP over the request's bursts
==============================  =========  ============================================================

At the DMA the client signals are packed arrays indexed by client
(``clients_dma_rd_req_valid[RdClientLlr]`` and so on). The DMA splits a
request into bursts of at most 16 beats that never cross a 4 KB boundary. It
issues a read burst only when the client's share of the read data buffer can
take the whole burst, so RREADY stays high outside reset. At most 32 read
bursts are outstanding. Reads use ID = client index. Writes use ID 0, so B
responses return in issue order.

**SISO engine.** One engine (``mct_siso``) processes one lane's windows. It
takes one radix-4 step (two trellis steps) per cycle, ascending, and gives the
outputs of each window in descending order during the next window.

================================  =========  ============================================================
signal                            direction  meaning
================================  =========  ============================================================
cfg_algo, cfg_scale, cfg_code     in         job algorithm, scale and code, stable during a block
in_valid                          in         one radix-4 step of input
in_first, in_last                 in         first and last radix-4 step of a window
in_lane_first, in_lane_last       in         the window is the first, the last of its lane (sampled
                                             with in_first and with in_last)
in_sys[2], in_apr[2], in_par[2]   in         LTE: even step [0] and odd step [1]: Ls (ChW), La (bits 7:0
                                             of ExtHalfW), Lp (ChW). Duo-binary: LA and LB, La(01),
                                             La(10) and La(11) from bit 0 up across both halves, LY
                                             and LW
in_alpha_init[8]                  in         alpha at the lane start, sampled with in_first of a
                                             lane-first window
in_beta_init[8]                   in         beta at the window end, sampled with in_first
out_valid, out_last               out        one radix-4 step of output; out_last marks the window's
                                             first step, which comes out last
out_ext[2], out_hd[2]             out        LTE: scaled extrinsics (bits 7:0) and hard decisions, even [0]
                                             and odd [1]. Duo-binary: Le(01), Le(10) and Le(11) from
                                             bit 0 up across both halves, decisions A [0] and B [1]
out_beta_valid, out_beta[8]       out        beta at the window start, once per window
out_alpha_valid, out_alpha[8]     out        alpha at the lane end, once per lane
idle                              out        every radix-4 step taken in has given its output
================================  =========  ============================================================

Window inputs arrive on consecutive cycles. The output of radix-4 step j of a
window of n steps appears exactly SisoOutLat + n - 1 - j cycles after the
cycle of that window's in_last, with SisoOutLat = 11. The beta at the window
start follows n + 4 cycles after in_last, and the alpha at the lane end 3
cycles after the in_last of a lane-last window. Both are valid only in their
valid cycle. The in_last of window i must come at least n(i-1) cycles after
the in_last of window i-1, so the backward passes and output windows run back
to back without overlap. Lanes of one pass have equal window lengths, so the
sequencer only inserts idle cycles between passes when the last window is
longer than the first. ``cfg_algo``, ``cfg_scale`` and ``cfg_code`` must not
change while the engine is busy. The array gives each engine a registered copy
of the code select of its own, because the select reaches most of an engine's
datapath and the shared path from iteration control came out at +11.4 ps in
the first whole-design synthesis with the mode. The engines are idle at every
commit and get a block's first step several cycles later, which the decoder
checker's assertion on the code select relies on.

A duo-binary job runs one couple per radix-4 step with the arithmetic of the
interface specification (Duo-binary decoder arithmetic), and the windows keep
their limits of 16 to 31 steps. Each unit selects its code statically: the
branch metric unit forms the 16 clipped duo-binary gammas beside the LTE ones,
the state metric engine switches its neighbour and label tables, and the LLR
unit turns the four symbol metrics into three extrinsics and the decisions of
the winning symbol. The window input buffer holds 48 bits a step (two 6-bit
systematic, two 6-bit parity and three 8-bit a-priori values), so an LTE step
leaves 8 of them unused. The output timing is the same for both codes.

``mct_tail_beta`` takes the three systematic and parity tail LLRs of one
constituent (index t for step K+t) with ``in_valid`` and gives ``out_beta``
with ``out_valid`` two cycles later, held until the next result.

**QPP address unit.** ``mct_qpp_agu`` holds a ``qpp_state_t`` for step pair
(t, t+1) and offers, from that registered state, the row of each half
(``row_even``, ``row_odd``) and the sub-block index of every lane in each half
(``sub_even[S]``, ``sub_odd[S]``). Commands are ``cmd_init`` (state of t = 0),
``cmd_load`` with ``load_state``, ``cmd_forward`` (t + 2) and
``cmd_backward`` (t - 2), one per cycle. The configuration is ``cfg_k``,
``cfg_p``, ``cfg_m``, ``cfg_seed`` and ``cfg_interleave``. Each command moves
two steps. Besides δ(t) the unit holds δ(t+2), δ(t+1), δ(t-1) and δ(t-2), each
moving by 4·f2 mod K per command, so every register takes one modular add a
cycle and forward and backward commands may follow each other in any order
without a load. The odd step t+1 is held in registers of its own next to the
even state, so every output comes from a flop. A forward command moves it by
δ(t+1) + δ(t+2), and a backward command sets it to the even state minus
δ(t-1). Without a command the odd registers reload one step past the held
state, so they follow a configuration change one cycle late. The unit
registers its block constants (4·f2 mod K, the multiples of P once per group
of four lanes, c(b) and 2·c(b)) from the configuration, so a forward, backward
or load command must not come in the first cycle of a new configuration.
``cmd_init`` may, and the outputs are valid from the cycle after it.

``cfg_code`` (``code_e``) and ``cfg_arp`` (``arp_seed_t``) select and seed
the ARP mode, under the same rule for a new configuration, because the four
increments are block constants too. In that mode each command moves one
couple (``cmd_forward`` j + 1, ``cmd_backward`` j - 1), the LTE registers
hold still, and ``state`` carries the couple index in ``step``, R(j) in
``rem`` and the lane quotients in ``lane_q``, with the δ fields 0, so the
window reload works as for the LTE code. ``couple_odd`` is the parity of the
natural couple index and ``enc_couple_odd[4]`` that of the four encoder
positions. The decoder and the encoder take both from their job.

**Networks and RAM wrappers.** ``mct_perm_net`` is a registered N-by-N
crossbar with a select width parameter ``SelW``. In gather mode output i takes
input sel[i] when sel_valid[i] is set, and in scatter mode input j goes to
output sel[j] when in_valid[j] is set. Output data holds while its valid is
low. ``mct_lane_net`` is the combinational network of the boundary store
between engines and lane-ordered slots, with ``fence_mask`` and a
``group_log`` and ``shift`` per segment as its only controls (see Boundary
store). The RAM wrappers ``mct_ram_1r1w`` and
``mct_ram_1p`` have one cycle of read latency, and read data is defined only
in the cycle after a read. A read and a write of one address in one cycle
return the old word. How an array is built for synthesis is described under
RAM wrappers below.

A job whose rate recovery failed with a DMA error still passes through the
decoder in order, with ``skip`` set in its ``dec_cfg_t``. The decoder then
releases its region and reports it at once, without decoding or writing output,
so regions and results stay in order.

RAM wrappers
------------

Simulation always uses the flop model of ``mct_ram_1r1w`` and ``mct_ram_1p``.
With ``SYNTHESIS`` defined the wrappers tile an array from the platform
macros instead, fakeregfile shapes (32x46, 64x64, 128x64) for one read and one
write port and fakeram7 shapes for one port. An array that fits a shape
exactly takes that macro. Otherwise we take the shape whose tiling has the
least LEF area and use it when the array is over 4,096 bits, because the flow
refuses larger flop arrays, or when the tiling takes at most half the area of
the same array in flops. Every other array stays flops.

A user of ``mct_ram_1r1w`` may also let the wrapper fold up to ``FoldMax``
consecutive words (a power of two, 1 by default) into one register file word.
The wrapper then also weighs every fold that fits the width of one macro,
writes a word into its slot under the bit mask of the register file and
selects the slot of a read with the low address bits, registered with the
read. The fakeram7 shapes have no bit mask, so ``mct_ram_1p`` does not fold.
Only the code block buffer folds (``FoldMax`` = 8), and every other array
keeps the tiling it had.

The flop estimate is 0.76 µm² a bit. It is the flop that the synthesis picks
(DFFHQx4, 0.3645 µm² in the Liberty file), the AO21x1 that holds it between
writes (0.0875 µm²) and 0.31 µm² of read multiplexer and address decode, which
is what the NAND2x1, NOR2x1, OA21x2, OAI21x1 and AOI21x1 cells of a 196 × 8
flop bank come to per bit. Buffers are left out, and that bank measures
0.79 µm² a bit with them. For example an extrinsic bank of 196 × 12 bits takes
two fakeregfile_128x64 (561.8 µm²) against 1,788 µm² in flops and is tiled.
A code block bank of 416 × 6 bits would take four of them (1,123.6 µm²)
against 1,897 µm² and stayed flops until it could fold. With eight words a
macro word it takes one fakeregfile_64x64 (234.1 µm²).

Users of a tiled array must read data only in the cycle after its read
enable, because the macros do not hold their output. Every array in the
table below meets that, and none relies on a read and a write of one address
in one cycle returning the new word. The arrays that became macros when the
rule changed from the 4,096-bit threshold are:

=====  =====================  ===============================  ======  ============  ==================  =====
build  module                 instance in the module           arrays  words × bits  shape               tiles
=====  =====================  ===============================  ======  ============  ==================  =====
large  ``mct_siso``           ``u_input_buffer``               16      64 × 40       fakeregfile_32x46   32
large  ``mct_bnd_store``      ``g_bank[*].u_ram``              16      24 × 80       fakeregfile_32x46   32
large  ``mct_ext_mem``        ``g_half[*].g_bank[*].u_ram``    32      196 × 12      fakeregfile_128x64  64
large  ``mct_rr_buffer``      ``g_array[*].g_bank[*].u_ram``   96      193 × 8       fakeregfile_128x64  192
small  ``mct_dma_rd_buffer``  ``u_ram`` (clients 0 and 3)      2       16 × 131      fakeregfile_32x46   6
small  ``mct_siso``           ``u_input_buffer``               4       64 × 40       fakeregfile_32x46   8
small  ``mct_rr_buffer``      ``g_array[*].g_bank[*].u_ram``   96      193 × 8       fakeregfile_128x64  192
=====  =====================  ===============================  ======  ============  ==================  =====

Every array takes two tiles, except the DMA buffers, which take three side
by side. The large build went from 97 to 417 macros and the small one from
398 to 604. The code block banks of the large build (416 × 6) stayed flops
then. With folding they take 96 fakeregfile_64x64, and the 24 banks of the
small build go from 312 fakeregfile_128x64 to 48 (see Code block buffer).
The synthesis and layout configurations list all three register file shapes.

Each module that holds such an array was synthesized alone with the script of
``make synth`` (``syn/mct_top/synth.tcl``, ASAP7, macros as black boxes at
their Liberty area), before and after the rule change. ``mct_bnd_store`` also
contains the changes described under Boundary store, so its figures before
are of the old store. The ``mct_ext_mem`` figures are of its 8-bit banks,
before the duo-binary code widened them to 12 bits, and have not been taken
again. Counts include the macros, and areas take them at their Liberty
area (82.4 µm² for fakeregfile_32x46 and 275.2 µm² for fakeregfile_128x64),
which is a little below the LEF footprint that the rule compares.

======================================  =====  ========================  ========================
module                                  build  before (cells, µm²)       after (cells, µm²)
======================================  =====  ========================  ========================
``mct_bnd_store`` (S = 16)              large  502,009 / 65,352          123,611 / 15,851
``mct_ext_mem`` (S = 16)                large  277,344 / 39,722          1,280 / 17,767
``mct_rr_buffer``                       both   819,840 / 118,600         3,840 / 53,301
``mct_siso``, one engine                both   60,697 / 7,409            46,545 / 5,585
``mct_dma_rd_buffer``, 16 × 131         small  14,896 / 2,066            2,250 / 567
======================================  =====  ========================  ========================

These runs map the logic without timing it. A fakeregfile gives its read data
218 ps after the clock at the slow corner, later than a flop. ``make synth``
times the whole design with them, and Code block buffer gives its figures
for both builds.

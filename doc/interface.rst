Microcline-TDEC interface specification
=======================================

Software drives the block through descriptor rings in memory and a small
register file. It writes 64-byte descriptors into a queue's submission ring,
rings the doorbell by writing the producer index over APB, and later finds a
16-byte completion record in the queue's completion ring. Each descriptor
selects the LTE turbo code or the duo-binary turbo code of DVB-RCS. All data
(LLRs, HARQ buffers, decoded bits, rings) moves over the AXI4 master. This
document gives everything that is seen at the ports, precisely enough to
verify from.

Ports
-----

``mct_top`` has one clock, one reset, an APB4 slave, an AXI4 master and an
interrupt. Parameters select the build.

=================  =====  ========  =========================================================
port               dir    width     meaning
=================  =====  ========  =========================================================
clk                in     1         clock, 320 MHz target
rst_n              in     1         asynchronous active-low reset, also the AXI ARESETn
paddr              in     12        APB byte address, word aligned
psel, penable      in     1         APB select and enable
pwrite             in     1         APB write
pwdata             in     32        APB write data
pstrb              in     4         APB write strobes
pprot              in     3         ignored
pready             out    1         APB ready
prdata             out    32        APB read data
pslverr            out    1         APB error
m_axi_aw*          out    AXI4      awid (2), awaddr (40), awlen (8), awsize (3), awburst (2),
                                    awcache (4), awprot (3), awvalid, awready (in)
m_axi_w*           out    AXI4      wdata (D), wstrb (D/8), wlast, wvalid, wready (in)
m_axi_b*           in     AXI4      bid (2), bresp (2), bvalid, bready (out)
m_axi_ar*          out    AXI4      arid (2), araddr (40), arlen (8), arsize (3), arburst (2),
                                    arcache (4), arprot (3), arvalid, arready (in)
m_axi_r*           in     AXI4      rid (2), rdata (D), rresp (2), rlast, rvalid, rready (out)
irq                out    1         level interrupt
=================  =====  ========  =========================================================

==========  =============  ==========  ==================  =====
parameter   meaning        large       small               range
==========  =============  ==========  ==================  =====
NumSiso     engines (S)    16          4                   4, 8, 16
NumQueues   queues         8           4                   1..8
AxiDataW    data bits (D)  256         128                 128, 256
==========  =============  ==========  ==================  =====

Every burst is INCR with the full bus size, awcache and arcache are 4'b0011
and awprot and arprot are 0. Reads use ID 0 for descriptors, 1 for LLRs, 2 for
HARQ input and 3 for encoder input. Writes use ID 0.

Reset
-----

``rst_n`` is asynchronous on assertion and is released through a synchronizer
inside the block, so the block leaves reset two clock edges after ``rst_n``
rises. A reset returns every register to its reset value, abandons every job
and every AXI transaction, and forgets every ring index. While the block is in
reset, PREADY, ARVALID, AWVALID, WVALID, RREADY, BREADY and irq are low.
Because ``rst_n`` is also the AXI port's ARESETn, the memory side must be reset
together with the block, as the AXI protocol requires. Software that wants no
transfer cut in half waits for STATUS.quiescent before a planned reset. An APB
access in the first cycle after reset is served normally.

Data formats
------------

LLRs and HARQ values are 8-bit two's complement bytes, positive for bit 0. A
HARQ input byte of -128 is read as -127, so every soft value stays within -127
to 127. The LLR buffer of a decode job holds E bytes in the order of bit
selection. A HARQ buffer holds Kw = 96·ceil((K+4)/32) bytes in circular-buffer
order, nulls included (written as 0). The decoded output holds the K hard
decisions as K/8 bytes, decision 8j + t in bit t of byte j. For an encode job
the input holds the K information bits in the same packing, and the output
holds the E rate-matched bits in the same packing, padded with zero bits to a
whole byte. The encoder writes exactly ceil(E/8) output bytes and reads the
K/8 input bytes in whole bus beats, as every read of the block does. It
encodes the first F input bits as 0, whatever the input buffer holds there.
The buffers of a duo-binary job are given under Duo-binary code. Every buffer
address must be 64-byte aligned.

Descriptor
----------

A descriptor is 64 bytes, read as sixteen little-endian 32-bit words.

=====  =======  =========  =======================================================
word   bits     field      meaning
=====  =======  =========  =======================================================
0      3:0      op         0 decode, 1 encode, others reserved
0      4        algo       0 Max-Log-MAP, 1 Log-MAP
0      6:5      crc        0 none, 1 polynomial 1, 2 polynomial 2, 3 reserved
0      8:7      stop       0 none, 1 CRC, 2 stability, 3 CRC or stability
0      10:9     harq       0 none, 1 store, 2 combine, 3 reserved
0      12:11    rv         redundancy version 0..3
0      13       code       0 LTE turbo code, 1 duo-binary code
0      31:16    tag        software tag, copied to the completion
1      12:0     k          block size K, or N couples for code = 1
1      28:16    filler     filler bits F at the start of the block
2      12:0     f1         QPP coefficient f1, or ARP parameter P0 for code = 1
2      28:16    f2         QPP coefficient f2, or ARP parameter P1 for code = 1
3      19:0     e          number of rate-matched values E
4      14:0     ncb        circular buffer size Ncb, 0 for Kw
4      20:16    scale      extrinsic scale in sixteenths, 0..16
4      27:24    it_min     minimum iterations before an early stop
4      31:28    it_max     maximum iterations, 1..15
5      12:0     p2         ARP parameter P2 (code = 1)
5      28:16    p3         ARP parameter P3 (code = 1)
6-7    39:0     in         LLR input (decode) or bit input (encode)
8-9    39:0     harq_in    HARQ input buffer
10-11  39:0     harq_out   HARQ output buffer
12-13  39:0     out        decoded bits (decode) or rate-matched bits (encode)
14     15:0     y_pattern  Y puncturing pattern (code = 1)
14     31:16    w_pattern  W puncturing pattern (code = 1)
15     3:0      y_period   Y pattern period minus 1 (code = 1)
15     7:4      w_period   W pattern period minus 1 (code = 1)
=====  =======  =========  =======================================================

Every other bit, and bits 63:40 of the addresses, is reserved and must be 0.
Words 5, 14 and 15 are also reserved in an LTE job (code = 0). harq_in is read
only for harq=combine, and harq_out is written for harq=store and
harq=combine, and may equal harq_in. Encode jobs of either code ignore algo,
crc, stop, harq, scale, it_min, it_max and the HARQ addresses, although rule 8
of validation still applies to their reserved codes and bits.

Validation
----------

Every descriptor is checked when it is fetched, before it is accepted. A
descriptor that breaks a rule is still accepted in its turn, moves no data,
and completes with status INVALID and the reason code of the first failing
rule in this order:

======  ================  =========================================================
reason  name              rule broken
======  ================  =========================================================
1       OP                op is 0 or 1
2       K_RANGE           K is a multiple of 8 from 40 to 6,144
3       F1_EVEN           f1 is odd
4       F2_ODD            f2 is even
5       F_RANGE           f1 and f2 are below K
6       QPP_NOT_PERM      gcd(f1, K) = 1 and every prime factor of K divides f2
7       E_BELOW_K         E is at least K
8       RESERVED          every reserved bit is 0, crc and harq are not 3
9       FILLER            F is below K
10      NCB               Ncb is 0, or between K and Kw
11      ITER              it_max is at least 1 and at least it_min (decode only)
12      SCALE             scale is at most 16 (decode only)
13      ALIGN             every address that the job uses is 64-byte aligned
14      DB_N              N is a multiple of 4 from 24 to 2,400 and not a multiple
                          of 7
15      DB_P_RANGE        P0, P1, P2 and P3 are below N
16      ARP_NOT_PERM      gcd(P0, N/4) = 1 and the class values r_0 to r_3
                          differ
17      DB_PATTERN        every pattern bit at or above its period is 0
18      DB_E              E = 2N + 2·n_Y + 2·n_W
19      DB_MODE           harq is none (decode only), rv, F and Ncb are 0
======  ================  =========================================================

An LTE job (code = 0) is checked against rules 1 to 13 in the order of the
table. A duo-binary job (code = 1) is checked against rules 1, 14, 15, 16, 17,
18, 8, 19, 11, 12 and 13, in that order, and rules 2 to 7, 9 and 10 do not
apply to it. Rules 16 and 18 are defined under Duo-binary code.

Rule 6 is the exact condition for f1·x + f2·x² to permute 0..K-1 when 4
divides K. For example K = 6,136 with f1 = 1 and f2 = 2 passes rules 3 to 5 but
breaks rule 6, because 13 and 59 divide 6,136 and not 2.

Completion record
-----------------

A completion record is 16 bytes, four little-endian words.

=====  =======  ============  ==================================================
word   bits     field         meaning
=====  =======  ============  ==================================================
0      7:0      status        0 OK, 1 INVALID, 2 ABORTED, 3 FLUSHED, 4 DMA_ERROR,
                              5 FETCH_ERROR
0      15:8     reason        validation reason, or DMA channel for DMA_ERROR
0      31:16    tag           descriptor tag (0 for FETCH_ERROR)
1      15:0     sq_index      ring slot of the descriptor, without the wrap bit
1      19:16    iterations    full iterations run (decode)
1      20       crc_pass      the CRC passed on the output (0 when crc is none)
1      21       crc_checked   a CRC polynomial was selected
1      22       harq_partial  HARQ-out writing began, and it did not finish or
                              the record is a DMA_ERROR of channel 1, 2 or 3.
                              It may begin during the combine pass, so it can
                              go with such a DMA_ERROR or with ABORTED.
1      23       early_stop    the decode job stopped before it_max
1      24       encode        the record belongs to an encode descriptor
2      12:0     k             K (or N) of the descriptor (0 for FETCH_ERROR and
                              FLUSHED)
=====  =======  ============  ==================================================

Bits not listed are 0. An ABORTED record carries the tag, ring slot and K of
its descriptor, the encode bit and harq_partial, and has iterations, crc_pass,
crc_checked and early_stop at 0. A FLUSHED record stands for a descriptor that
was never accepted, so it carries only its ring slot (tag, K and every flag
0). INVALID records of a validly coded encode op carry the encode bit.

For DMA_ERROR the reason is the channel (1 LLR read, 2 HARQ-in read, 3
HARQ-out write, 4 output write, 5 encoder input read, 6 encoder output write),
plus 128 when the response was DECERR rather than SLVERR. A DMA_ERROR record
carries the tag, ring slot and K of its descriptor, the encode bit and
harq_partial. When the output write (channel 4) failed, the decoder has
already finished, and iterations, crc_pass, crc_checked and early_stop hold
its result as in an OK record. For every other channel they are 0. A decode
job whose CRC fails after it_max completes with status OK, crc_checked set and
crc_pass clear.

Duo-binary code
---------------

A descriptor with code = 1 selects the 8-state duo-binary circular recursive
systematic turbo code of the DVB-RCS return link, which is also the
convolutional turbo code of IEEE 802.16. Its encoder, circulation states,
permutation, puncturing and order of transmission are those of the turbo code
in ETSI EN 301 790, Digital Video Broadcasting (DVB); Interaction channel for
satellite distribution systems, in the return link's channel coding clause. A
block is N couples (A_j, B_j) for j = 0 to N-1, so it carries 2N information
bits. Both constituent codes are tail-biting and there are no tail bits. Jobs
of either code mix freely in every queue, and fence, abort, flush, the defined
points and the completion order apply to duo-binary jobs unchanged.

Buffers
~~~~~~~

Couple j holds information bits 2j (A_j) and 2j + 1 (B_j), packed as for an
LTE job with bit 8m + t in bit t of byte m. Byte m therefore holds couples 4m
to 4m + 3, with A_4m in bit 0 and B_4m+3 in bit 7. A duo-binary job never
uses the HARQ buffers.

======  ===  ===================================================  =========
op      buf  contents                                             bytes
======  ===  ===================================================  =========
decode  in   LLRs in stream order, positive for bit 0             E
decode  out  the 2N decisions                                     N/4
encode  in   the 2N information bits                              N/4
encode  out  the coded bits in stream order, padded with zero     ceil(E/8)
             bits to a whole byte
======  ===  ===================================================  =========

Constituent code
~~~~~~~~~~~~~~~~

Both constituents are the same 8-state recursive code, with feedback
1 + D + D³, parity Y from 1 + D² + D³ and parity W from 1 + D³, and with B
also entering the second and third delay stages. With state bits s1, s2 and s3
(state number 4·s1 + 2·s2 + s3) and the input symbol AB, one step is

   u = A ⊕ B ⊕ s1 ⊕ s3,   Y = u ⊕ s2 ⊕ s3,   W = u ⊕ s3,

   next (s1, s2, s3) = (u, s1 ⊕ B, s2 ⊕ B).

Each entry of the trellis below gives the next state and the parity bits YW.
Note that Y and W depend only on the state and A ⊕ B.

=====  =======  =======  =======  =======
state  AB = 00  AB = 01  AB = 10  AB = 11
=====  =======  =======  =======  =======
0      0, 00    7, 11    4, 11    3, 00
1      4, 00    3, 11    0, 11    7, 00
2      1, 10    6, 01    5, 01    2, 10
3      5, 10    2, 01    1, 01    6, 10
4      6, 11    1, 00    2, 00    5, 11
5      2, 11    5, 00    6, 00    1, 11
6      7, 01    0, 10    3, 10    4, 01
7      3, 01    4, 10    7, 10    0, 01
=====  =======  =======  =======  =======

Circulation state
~~~~~~~~~~~~~~~~~

Each constituent starts and ends its block in the same state, its circulation
state Sc. The encoder finds it in two passes. The first pass runs from state 0
without output and ends in state S_N. Sc is then read from the table below
(the circulation state table of EN 301 790) in row N mod 7 and column S_N. The
second pass starts from Sc, emits the parity bits and ends in Sc. Both
constituents do this, each over its own input sequence, so their circulation
states usually differ.

=======  =======  ==  ==  ==  ==  ==  ==  ==
N mod 7  S_N = 0  1   2   3   4   5   6   7
=======  =======  ==  ==  ==  ==  ==  ==  ==
1        0        6   4   2   7   1   3   5
2        0        3   7   4   5   6   2   1
3        0        5   3   6   2   7   1   4
4        0        4   1   5   6   2   7   3
5        0        2   5   7   1   3   4   6
6        0        7   6   1   3   4   5   2
=======  =======  ==  ==  ==  ==  ==  ==  ==

The table solves (I + G^N)·Sc = S_N, with G the zero-input state map. The
feedback polynomial is primitive, so G has order 7 and I + G^N can be
inverted exactly when 7 does not divide N. A block with N a multiple of 7 has
no circulation state, which is why rule 14 rejects it. For example, N = 24 is
3 mod 7, so a first pass that ends in state 5 gives Sc = 7.

Interleaver
~~~~~~~~~~~

Constituent 2 encodes the couples in interleaved order. Interleaved position j
carries natural couple

   π(j) = (P0·j + Q(j mod 4) + 1) mod N,   Q = 0, N/2 + P1, P2, N/2 + P3

for j mod 4 = 0, 1, 2, 3 (level 2 of the standard's permutation), with A and
B exchanged when π(j) is odd (level 1). At step j constituent 2 therefore
reads the symbol (B, A) of couple π(j) when π(j) is odd and (A, B) otherwise.
Software supplies P0 to P3 as it supplies f1 and f2 for the LTE code. For
example, N = 48 with P0 = 13, P1 = 24, P2 = 0 and P3 = 24 gives π(0) to π(3) =
1, 14, 27, 40, so positions 0 and 2 carry couples 1 and 27 exchanged, and
positions 1 and 3 carry couples 14 and 40 as they are.

EN 301 790 states the exchange for even j. In every parameter set of its table
P0 is odd and N/2 + P1, P2 and N/2 + P3 are even, so π(j) is odd exactly when
j is even and both forms exchange the same couples. IEEE 802.16 states it as
we do, for odd natural couples, which keeps the exchange a property of the
couple for any parameters that software supplies.

Writing j = 4t + c, class c of positions maps into the natural couples that
are congruent to r_c = (P0·c + Q(c) + 1) mod 4, and reaches all of them
exactly when gcd(P0, N/4) = 1. π is therefore a permutation exactly when
gcd(P0, N/4) = 1 and the four class values r_0 to r_3 differ, which is rule 16.
The parity of π(j), and with it the exchange, depends on j mod 4 alone. For
example, N = 36 with P0 = 2 and (P1, P2, P3) = (1, 2, 3) gives r_c = 1, 2, 3,
0 and gcd(2, 9) = 1, so it is a permutation although gcd(P0, N) = 2.

Puncturing and the coded stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Constituent 1 emits Y1_j and W1_j at natural step j, and constituent 2 emits
Y2_j and W2_j at interleaved step j, where it reads couple π(j). The systematic
bits are never punctured. One periodic pattern punctures Y and another W, the
same in both constituents. Y1_j and Y2_j are kept when bit (j mod Y period) of
y_pattern is 1, and W1_j and W2_j when bit (j mod W period) of w_pattern is 1.
Each period is 1 to 16 couples, and the pattern bits at or above it must be 0
(rule 17).

The stream holds, in the standard's order of transmission:

1. A_0, B_0, A_1, B_1 and so on up to A_N-1, B_N-1,
2. Y1_j, Y2_j for every j whose Y is kept, in ascending j,
3. W1_j, W2_j for every j whose W is kept, in ascending j.

Its length is E = 2N + 2·n_Y + 2·n_W, where n_Y and n_W count the couples j
from 0 to N-1 whose Y and W are kept. Rule 18 requires the descriptor's E to
equal this count. The LLR buffer of a decode job holds one byte for each value
of the stream, and an encode job writes the stream's bits in the same order.

The code rates of the standard use the patterns below. Y and W are written as
in the standard's puncturing table, the leftmost digit for the first couple of
a period, and the pattern fields take the first couple in bit 0.

====  ======  ====  ==========  =======  ===========
rate  Y       W     word 14     word 15  E, N = 752
====  ======  ====  ==========  =======  ===========
1/3   1       1     0x00010001  0x00     4,512
2/5   1       10    0x00010001  0x10     3,760
1/2   1       0     0x00000001  0x00     3,008
2/3   10      0     0x00000001  0x01     2,256
3/4   100     0     0x00000001  0x02     2,006
4/5   1000    0     0x00000001  0x03     1,880
6/7   100000  0     0x00000001  0x05     1,756
====  ======  ====  ==========  =======  ===========

For example, N = 24 at rate 2/5 keeps Y at every couple and W at the even
ones, so n_Y = 24, n_W = 12 and E = 120:

=========  ===============================================================
positions  values
=========  ===============================================================
0 to 47    A_0, B_0, A_1, B_1, A_2, B_2, ..., A_23, B_23
48 to 95   Y1_0, Y2_0, Y1_1, Y2_1, Y1_2, Y2_2, ..., Y1_23, Y2_23
96 to 119  W1_0, W2_0, W1_2, W2_2, W1_4, W2_4, ..., W1_22, W2_22
=========  ===============================================================

Byte 97 of such a job's LLR buffer therefore holds the LLR of W2_0, the W
parity of constituent 2 at its first step, where it reads couple π(0).

Completion and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

A duo-binary job completes as an LTE job of the same op does. Its record
carries N in the k field and, for an encode job, the encode bit. A decode
record has iterations, early_stop, crc_checked and crc_pass as for the LTE
code, with the CRC taken over the 2N decisions in output order (A_0, B_0, A_1
and so on) as over the K decisions of an LTE block, and the CRC and stability
stops work on the same 2N decisions. QSTAT_BITS adds 2N for each duo-binary
decode record with status OK, and every other statistic counts the record as
it counts an LTE one.

Registers
---------

Registers are 32 bits wide at word-aligned addresses. Reads of write-only
fields return 0. An access to an unmapped address, a write to a read-only
register, and every disallowed write listed below complete with PSLVERR and
change nothing. Every access completes in one wait state (PREADY rises in the
second cycle of the access phase). Byte strobes are honoured on every
writable register, W1C and write-only ones included.

Global registers:

======  ===================  ======  ============  ===============================================
offset  name                 access  reset         fields
======  ===================  ======  ============  ===============================================
0x000   ID                   RO      0x4D435444    "MCTD"
0x004   VERSION              RO      0x00010000    major 31:16, minor 15:0
0x008   BUILD                RO      build         7:0 engines, 15:8 queues, 31:16 AXI data bits
0x00C   STATUS               RO      0x1           0 quiescent (no accepted job in the block, no
                                                   completion write and no AXI transaction open),
                                                   1 error (reads ERROR bit 0)
0x010   ERROR                W1C     0             0 completion write error, 15:8 queue of the error
                                                   (cleared with bit 0)
0x014   IRQ_STATUS           W1C     0             queue q in bit q, 16 error
0x018   IRQ_ENABLE           RW      0             queue q in bit q, 16 error
0x020   CRC_POLY1            RW      0x864CFB      23:0 staged polynomial 1 (CRC24A)
0x024   CRC_POLY2            RW      0x800063      23:0 staged polynomial 2 (CRC24B)
0x028   APPLY                WO      -             0 write 1 to make the staged tables live
0x040   COLPERM0..7          RW      LTE pattern   4 entries each: C(4n+i) in bits 8i+4:8i
0x060   LIVE_CRC_POLY1       RO      0x864CFB      live polynomial 1
0x064   LIVE_CRC_POLY2       RO      0x800063      live polynomial 2
0x080   LIVE_COLPERM0..7     RO      LTE pattern   live column permutation
0x0A0   FENCE_SET            WO      -             S-1:0 engines to fence
0x0A4   FENCE_CLEAR          WO      -             S-1:0 engines to unfence
0x0A8   FENCE_MASK           RO      0             fenced engines, as written (FENCE_ACK shows the
                                                   effect)
0x0AC   FENCE_ACK            RO      0             fenced engines that have gone idle
0x0C0   PERF_CTRL            WO      -             0 write 1 to clear every performance counter
0x0C4   PERF_CYCLES          RO      0             cycles since the last clear
0x0C8   PERF_BUSY            RO      0             cycles with at least one block decoding
0x0CC   PERF_BLOCKS          RO      0             decoded blocks
0x0D0   PERF_IDLE_READY      RO      0             cycles with the next block ready and a free
                                                   group of its size
0x0D4   PERF_IDLE_NOT_READY  RO      0             cycles with a free segment and a block
                                                   accepted and not yet ready
0x0D8   PERF_IDLE_MAX        RO      0             longest single run of PERF_IDLE_READY cycles
0x0DC   PERF_ENGINE_BUSY     RO      0             engine cycles with a lane at work
0x0E0   PERF_RUNNING_MAX     RO      0             most blocks decoding at once
0x0E4   PERF_DRAIN_WAIT      RO      0             cycles with the next block ready and no free
                                                   group of its size
======  ===================  ======  ============  ===============================================

Performance counters saturate at 0xFFFFFFFF, and a PERF_CTRL clear sets every
one of them to 0, PERF_IDLE_MAX and PERF_RUNNING_MAX included. The idle and
drain counters follow the head shadow slot, which holds the next block to
commit. That block is ready once rate recovery has filled it, and a skipped
block (aborted, flushed or failed in rate recovery) never counts as ready. A
group is free when no running block owns any of its segments. In a cycle in
which the head block is ready, PERF_IDLE_READY counts if a free group of its
size exists (the commit cycle included) and PERF_DRAIN_WAIT counts if none
does. A whole-array block behind packed ones therefore shows up as drain wait
and not as idle time. PERF_IDLE_NOT_READY counts cycles with at least one free
segment and an accepted decode block that is not yet ready. PERF_IDLE_MAX
holds the largest number of consecutive cycles counted by PERF_IDLE_READY
since the last clear, so it bounds the idle time of every block boundary at
which the next block was ready and had a group to go to.

PERF_ENGINE_BUSY adds, every cycle, the number of engines that run a step of
a lane in that cycle. Divided by S times PERF_CYCLES it gives the share of the
array at work (a K = 128 block on its own keeps at most 4 of 16 engines
busy). PERF_RUNNING_MAX is the largest number of blocks that decoded in one
cycle since the last clear, at most 4 in the large build and 2 in the small
one. A whole-array block counts as one.

The APPLY write is refused with PSLVERR when the staged column
permutation is not a permutation of 0..31. IRQ_STATUS and IRQ_ENABLE bits of
queues that the build does not have read as 0 and ignore writes.

Queue registers sit at 0x100 + 0x40·q for q below NumQueues:

======  ===============  ======  =====  ====================================================
offset  name             access  reset  fields
======  ===============  ======  =====  ====================================================
0x00    Q_CTRL           RW      0x100  0 enable, 1 pause, 11:8 weight (1 to 15, 0 reads as 1)
0x04    Q_CMD            WO      -      0 flush, 1 abort
0x08    Q_STATUS         RO      0x1    0 drained, 1 flush busy, 2 head held (a fetched head
                                        descriptor waits for its acceptance), 3 resume
                                        pending, 15:8 jobs in flight, saturating at 255
0x0C    SQ_BASE_LO       RW      0      31:6 ring base, 64-byte aligned
0x10    SQ_BASE_HI       RW      0      7:0 ring base bits 39:32
0x14    SQ_SIZE          RW      0      3:0 log2 of the ring size in entries, 0 to 12
0x18    SQ_TAIL          RW      0      12:0 producer index with wrap bit (doorbell,
                                        forward only)
0x1C    SQ_HEAD          RO      0      12:0 consumer index with wrap bit
0x20    CQ_BASE_LO       RW      0      31:4 completion ring base, 16-byte aligned
0x24    CQ_BASE_HI       RW      0      7:0 completion ring base bits 39:32
0x28    CQ_SIZE          RW      0      3:0 log2 of the completion ring size, 0 to 12
0x2C    CQ_TAIL          RO      0      12:0 producer index with wrap bit
0x30    CQ_HEAD          RW      0      12:0 consumer index with wrap bit (doorbell,
                                        forward only)
0x34    IRQ_COALESCE     RW      0x1    7:0 count threshold (0 reads as 1), 31:16 timer in
                                        units of 16 cycles (0 for none)
0x38    STAT_DONE        RO      0      completions written with an OKAY response
0x3C    STAT_ERROR       RO      0      of those, completions with a status other than OK
======  ===============  ======  =====  ====================================================

Per-queue statistics sit at 0x400 + 0x40·q for q below NumQueues. They count
completion records written with an OKAY response, like STAT_DONE. Reads
return a snapshot, so a driver writes QSTAT_CTRL.snapshot and then reads a
consistent set. The 32-bit counters wrap at 2^32 and the information bit
count at 2^48.

======  =================  ======  =====  ====================================================
offset  name               access  reset  fields
======  =================  ======  =====  ====================================================
0x00    QSTAT_CTRL         WO      -      0 snapshot, 1 clear (with both set the snapshot is
                                          taken first and the live counters then restart
                                          from 0)
0x04    QSTAT_OK           RO      0      status OK, CRC passed or not checked
0x08    QSTAT_CRC_FAIL     RO      0      status OK with crc_checked set and crc_pass clear
0x0C    QSTAT_INVALID      RO      0      status INVALID
0x10    QSTAT_FETCH_ERROR  RO      0      status FETCH_ERROR
0x14    QSTAT_DMA_ERROR    RO      0      status DMA_ERROR
0x18    QSTAT_ABORTED      RO      0      status ABORTED
0x1C    QSTAT_FLUSHED      RO      0      status FLUSHED
0x20    QSTAT_BITS_LO      RO      0      31:0 of the sum of K (2N for code = 1) over
                                          decode records with status OK
0x24    QSTAT_BITS_HI      RO      0      15:0 bits 47:32 of that sum
0x28    QSTAT_ITERATIONS   RO      0      sum of the iterations field over decode records
0x2C    QSTAT_EARLY_STOP   RO      0      decode records with early_stop set
======  =================  ======  =====  ====================================================

Jobs in flight in Q_STATUS counts the completion slots reserved and not yet
written, which includes FLUSHED records in progress.

A ring of 2^n entries uses indices with n+1 bits, the top one the wrap bit.
The ring is empty when head equals tail and full when they differ in the wrap
bit alone. Slot (index mod 2^n) of the submission ring is at base + 64·slot,
and slot of the completion ring at base + 16·slot.

Queue operation
---------------

A queue is eligible when it is enabled, not paused, not flushing, holds a
validated head descriptor, and has a completion slot that no accepted job has
reserved, and when the pipeline that its head needs (decode, encode, or none
for an INVALID completion) has room. Among eligible queues the block picks by
weighted round-robin: queue q is granted up to weight(q) acceptances in a row
before the turn passes to the next eligible queue in index order. Acceptance
advances SQ_HEAD and reserves one completion slot. Completions of one queue
are written in acceptance order, each to the next completion slot, and CQ_TAIL
advances only after the record's B response. The order of completions across
queues is free, and a completion never waits for a job of another queue. An
INVALID, FETCH_ERROR, ABORTED, FLUSHED or encode completion of one queue is
written while a decode of another queue runs.

Descriptors are fetched ahead of acceptance, one head per queue. A fetch
error (SLVERR or DECERR on the descriptor read) makes the slot's head an
error head, which completes with FETCH_ERROR in its turn.

Commands and defined points
---------------------------

Every write takes effect at a defined point. No job ever sees a value written
after it was accepted, because a job captures its descriptor and the live
tables when it is accepted.

=================================  ==============================================================
write                              takes effect
=================================  ==============================================================
CRC_POLY1/2, COLPERM               staging only; APPLY makes them live for jobs accepted later
weight                             at the next arbitration round
pause (Q_CTRL.pause = 1)           no acceptance from the queue later than one cycle after the
                                   write; accepted jobs run on
disable (Q_CTRL.enable = 0)        as pause
resume (Q_CTRL.pause = 0)          at once, or after the flush ends while flush busy is set
abort (Q_CMD.abort)                every job of the queue accepted before the write or up to one
                                   cycle after it stops at its defined point (see Abort and
                                   flush) and completes with ABORTED
flush (Q_CMD.flush)                pause plus abort; every descriptor between SQ_HEAD and
                                   SQ_TAIL completes with FLUSHED in ring order, each when a
                                   completion slot is free; flush busy is set until the last one
                                   has its B response
FENCE_SET, FENCE_CLEAR             at the next half-iteration boundary of each running block, or
                                   at once on engines that no block runs on; FENCE_ACK bit e rises
                                   when engine e has finished its last work (see Packed blocks)
SQ/CQ base and size                only while the queue is drained, otherwise PSLVERR
SQ_TAIL                            at once, if the write moves it forward (see Doorbells)
CQ_HEAD                            at once, if the write moves it forward (see Doorbells)
IRQ_COALESCE                       the count threshold from the queue's next completion, the
                                   timer from its next start
=================================  ==============================================================

An accepted write to SQ_BASE or SQ_SIZE clears SQ_HEAD and SQ_TAIL, and one
to CQ_BASE or CQ_SIZE clears CQ_HEAD, CQ_TAIL and the completion slot
reservations. A size above 12 is refused with PSLVERR.

Doorbells
---------

SQ_TAIL and CQ_HEAD only ever move forward. A write of SQ_TAIL is accepted
when the new index lies between the current SQ_TAIL and SQ_HEAD + size, both
included, which in index arithmetic (modulo 2·size) is

   0 ≤ new − SQ_TAIL ≤ size − (SQ_TAIL − SQ_HEAD).

A write of CQ_HEAD is accepted when the new index lies between the current
CQ_HEAD and CQ_TAIL, both included:

   0 ≤ new − CQ_HEAD ≤ CQ_TAIL − CQ_HEAD.

In either case the new index must also be below 2·size. Writing the current
value is accepted and changes nothing. Any other write completes with PSLVERR
and leaves the register as it was. SQ_HEAD is taken as it stands after an
acceptance of the queue in the same cycle. CQ_TAIL is taken before a
completion of the queue in the same cycle.

For example, with a ring of four entries, SQ_HEAD 6 and SQ_TAIL 7, the
accepted values of SQ_TAIL are 7, 0, 1 and 2. Writing 6 or 3 gets PSLVERR.

Because both indices only move forward, the descriptors posted and the free
completion slots that the block sees can only grow through a doorbell. The
block decides an acceptance on queue state sampled a few cycles earlier, and
this rule keeps that sample valid until the acceptance.

Abort and flush
---------------

An abort reaches each accepted job of the queue at the defined point of the
stage it is in. The job then completes with ABORTED, in acceptance order with
the other jobs of its queue. An abort or flush reaches every unit within 8
cycles of its write, and rate recovery stops requesting one cycle after the
write.

+------------------------------------+------------------------------------------------------------------+
| stage of the job                   | defined point                                                    |
+====================================+==================================================================+
| waiting for setup, a code block    | at once; the job moves no data                                   |
| region or rate recovery (rate      |                                                                  |
| recovery has not begun to request  |                                                                  |
| its data)                          |                                                                  |
+------------------------------------+------------------------------------------------------------------+
| rate recovery                      | its next request to the DMA master; requests already passed to   |
|                                    | the DMA master, at most 64 beats of each stream, are still       |
|                                    | issued on the bus before any later request of the stream, their  |
|                                    | read data is dropped, and HARQ-out writes get their B responses  |
|                                    | before the completion is written                                 |
+------------------------------------+------------------------------------------------------------------+
| shadow slot                        | removed at once; the other slot and the active block go on       |
+------------------------------------+------------------------------------------------------------------+
| active on the array                | the next window end of that block; no output is written, the     |
|                                    | other running blocks go on bit-exact, and the next ready block   |
|                                    | is committed as after any block                                  |
+------------------------------------+------------------------------------------------------------------+
| retiring (final CRC, output write) | none; the job completes normally with its full output. A decode  |
|                                    | job is retiring from the end of its last half-iteration, or from |
|                                    | the verdict of the stop check that ends it early. Either comes   |
|                                    | before its first output write request. A final CRC reads the     |
|                                    | decisions 32 a cycle on the whole array and 32·G/S a cycle on a  |
|                                    | group of G engines.                                              |
+------------------------------------+------------------------------------------------------------------+
| encode job                         | its next request to the DMA master of its input read or output   |
|                                    | write; requests already passed are still issued as for rate      |
|                                    | recovery, and a job whose last output request was passed         |
|                                    | completes normally with its full output                          |
+------------------------------------+------------------------------------------------------------------+

A response error decides the record only if it reached the job's unit before
the abort did, and the job then completes with DMA_ERROR rather than ABORTED.
Read data reaches the unit only when the unit takes that beat from the DMA
master's read buffer, which holds up to 96 beats of an LLR or HARQ-in stream
and 16 of encoder input. An accepted descriptor that failed validation or
could not be read keeps its INVALID or FETCH_ERROR record, because it moves no
data. The harq_partial flag of an aborted job is set when at least one
HARQ-out write burst was issued and the HARQ-out stream did not finish. The
buffer can be unchanged while the flag is set. The job's code block region and
every other resource it held are freed. Jobs accepted later are not affected,
and an abort of a queue with no job in the block changes nothing. The output
and HARQ-out buffers of an aborted job are undefined, except that bytes that
were never written keep their old values.

A flush pauses the queue, aborts its accepted jobs and sets flush busy. It
drops the held head, and a descriptor read of the queue that is in flight
completes on the bus and is dropped too. Every descriptor between SQ_HEAD and
SQ_TAIL is then completed with FLUSHED in ring order, each taking a
completion slot only when one is free. A full completion ring therefore makes
the flush wait for CQ_HEAD writes while other queues run on. The FLUSHED
records follow the completions of the queue's accepted jobs. Flush busy clears
when SQ_HEAD equals SQ_TAIL and every completion of the queue has its B
response, and the queue then stays paused.

Writes that arrive while flush busy is set take effect as follows:

==================================  ==============================================================
write during a flush                effect
==================================  ==============================================================
SQ_TAIL (doorbell)                  accepted under the usual rules; the new descriptors are
                                    flushed too, and the flush ends only when SQ_HEAD reaches
                                    SQ_TAIL
Q_CMD.abort or Q_CMD.flush          no further effect, because the running flush covers both
Q_CTRL.pause = 0 (resume)           sets Q_STATUS.resume_pending, and the pause clears when the
                                    flush ends; Q_CTRL.pause reads 1 until then, and a write of
                                    pause = 1 cancels the pending resume
Q_CTRL.enable = 0 (disable)         accepted; the flush runs to its end
SQ/CQ base or size                  PSLVERR, because the queue is not drained
CQ_HEAD                             at once, as outside a flush
==================================  ==============================================================

A queue is drained when it is disabled, no job of it is in the block, no
flush is running, no completion write is outstanding, SQ_HEAD equals SQ_TAIL,
no head descriptor is held and no descriptor read is outstanding. The last
three conditions keep a prefetched descriptor from surviving a ring move.

A FENCE_SET that would leave no engine unfenced is refused with PSLVERR. A
decode job's results never depend on fencing, because the number of lanes P
depends only on the block size (K, or N for a duo-binary job) and the build,
and lanes are run in passes over the unfenced engines.

The queue manager accepts at most one descriptor every six cycles, across all
queues. STAT_DONE counts completions whose write response was OKAY, and
STAT_ERROR those among them with a status other than OK. Both wrap at 2^32.
A completion write that fails still advances CQ_TAIL, and ERROR keeps the
first failing queue until software clears it.

Where two requests meet on one resource, the outcome is as follows:

* An APB write to SQ_TAIL in the same cycle as an acceptance of that queue is
  checked against SQ_HEAD as the acceptance leaves it. New descriptors are
  fetched afterwards.
* A CQ_HEAD write and a completion write of the same queue can overlap; the
  completion uses the slot reserved at acceptance, so the order is free.
* APPLY in the same cycle as an acceptance: the accepted job keeps the old
  tables.
* Q_CMD.abort or Q_CMD.flush in the same cycle as an acceptance of that
  queue: the accepted job is aborted too. A pause, disable or abort also
  covers an acceptance one cycle after the write. The pause or disable lets
  that acceptance through, and the abort aborts its job. A flush lets no
  acceptance through after its write. A Q_CMD write with both bits set is a
  flush.
* A fence change and an abort of the job that owns the array: the block
  stops at its next window end, and the fence applies from the next block on.
* HARQ-in reads of a job wait until every HARQ-out write of every earlier
  accepted decode job, in any queue, has its B response. So a job whose
  harq_in is an earlier job's harq_out reads the new values.
* The block never reads a job's output or HARQ-out buffer, so software may
  reuse an input buffer as soon as the job's completion is seen.

Packed blocks
-------------

A decode block needs P engines, and P depends only on K (or N) and the
build. A block whose P is small decodes on a group of engines, and other
blocks decode on the other groups at the same time. A group is an aligned
set of G engines (e to e + G - 1 with e a multiple of G), with G from the
table below, and its own banks in every decoder store. Packing changes only
when a block runs. Its output, iteration count and completion are those of
the same block decoded alone.

======  ==============  ====================  ====================================
build   engines (S)     blocks at once (Q)    group sizes (G)
======  ==============  ====================  ====================================
large   16              4                     4, 8, 16
small   4               2                     2, 4
======  ==============  ====================  ====================================

G is the smallest size of the table that is at least P and whose layout
fits every decoder store, with the block's code block region taking at most
a (Q + 2)-th of the pool (69 words a bank in the large build, 408 in the small
one). G = S always fits. For example, K = 128 (P = 4) takes G = 4 in the large
build, and K = 6,144, K = 1,544 and N = 752 take the whole array. The region
size is (floor((rows - 1)/G) + 1)·P words a bank, with M/2 rows a sub-block
for an LTE block and M for a duo-binary block.

Blocks are taken in the order in which their jobs were accepted. The next
block starts as soon as an aligned group of its size has no running block
and at least one unfenced engine, on the group with the most unfenced
engines. A block of G = S therefore waits until every running block has
ended, and the blocks behind it wait too. A job that was aborted, flushed or
failed before it reached the array takes no group and completes at once.
Blocks end in any order, and completions stay in acceptance order within each
queue.

A fence write applies to each running block at that block's next
half-iteration boundary. The block then runs on the unfenced engines of its
group. If the new mask would leave the block's group without an unfenced
engine, the block keeps the mask it had before the write until it ends, so
engines that it had already given up stay fenced and the engines it keeps are
acknowledged when it ends. Engines that no block runs on take the mask at
once. FENCE_ACK bit e is set while bit e of the mask is set and engine e has
no work and will get none. For example, in the large build with a block of
K = 128 on engines 4 to 7, FENCE_SET of engine 5 is acknowledged after the
block's next half-iteration boundary. A later FENCE_SET of engines 4, 6 and 7
would leave the group empty, so the block ends on engines 4, 6 and 7, and
those three bits of FENCE_ACK rise when it has ended. A later block of G = 4
cannot start on engines 4 to 7 while all four are fenced.

An abort or flush reaches each running block of its queue at that block's
next window end, and the other running blocks go on bit-exact.

Interrupt
---------

Queue q raises IRQ_STATUS bit q when its count of completions written with an
OKAY response since its bit was last raised (not since software cleared it)
reaches the count threshold, or when the timer expires with at least one such
completion. With a timer field of t, the timer starts at the first such
completion after the bit was last raised and expires 16·t cycles after that
completion, so the bit rises 16·t cycles later than a count threshold of 1
would raise it. A completion write error raises bit 16, sets STATUS.error,
records the queue in ERROR and pauses that queue (its Q_CTRL.pause reads 1).
irq is high while any IRQ_STATUS bit is set whose IRQ_ENABLE bit is set. It
is registered, so it follows both registers one cycle later. IRQ_STATUS bit q
is set five cycles after the B handshake of the record that raises it, and
irq follows one cycle later. An event in the same cycle as the write that
clears its bit wins, so its IRQ_STATUS bit stays set, and ERROR then holds the
queue of the new error.

Text commands
-------------

The top-level testbench accepts one command per line:

.. code-block:: text

   submit q=2 op=dec k=6144 f1=263 f2=480 e=18444 rv=2 harq=combine algo=logmap scale=0.75 it_min=1 it_max=8 stop=crc crc=poly2 llr=0x100000 harq_in=0x200000 harq_out=0x200000 out=0x300000
   submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=0 in=0x400000 out=0x500000
   submit q=1 op=dec code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/5 crc=poly1 stop=crc it_max=8
   submit q=1 op=enc code=db n=212 p0=13 p1=106 p2=108 p3=2 y_pattern=1 y_period=2 w_pattern=0
   queue 3 pause
   queue 3 weight=4
   queue 3 flush
   queue 3 resume
   fence siso=12-15
   unfence siso=12-15

Each submit writes one descriptor into the queue's ring and rings its
doorbell. Omitted fields take the descriptor's zero value, except scale (16),
it_max (8) and algo (logmap). With code=db, n and p0 to p3 give N and the ARP
parameters, and rate sets the patterns of one of the standard's code rates.
y_pattern, y_period, w_pattern and w_period set them one by one, with the
periods counted from 1. An omitted rate means 1/3, and an omitted e the count
of the patterns.

Duo-binary decoder arithmetic
-----------------------------

A duo-binary job is decoded one couple per radix-4 step of an engine, with the
same 10-bit modulo state metrics, the same max* correction table and the same
extrinsic rounding as the LTE code (microarchitecture, Decoder arithmetic).
This section fixes what differs. Everything in it is exact integer
arithmetic, and the reference model follows it bit for bit.

**Symbols and sign.** Couple j carries the symbol z = 2·A + B, written AB, so
symbol 01 has A = 0 and B = 1. Channel LLRs are positive for bit 0, as for the
LTE code. Symbol values are log-ratios against symbol 00 and are positive when
z is more likely than 00. Symbol 00 has the value 0 everywhere and is never
stored.

**Inputs.** A step of constituent c has these inputs:

======  =====  ==========================================================
value   bits   meaning
======  =====  ==========================================================
LA      6      systematic LLR of A, -31..31
LB      6      systematic LLR of B, -31..31
LY      6      parity LLR of Y of constituent c, -31..31
LW      6      parity LLR of W of constituent c, -31..31
La(z)   8      a-priori value of symbol z = 01, 10, 11, -127..127
======  =====  ==========================================================

La is the other constituent's extrinsic of the couple, and 0 in the first
half-iteration.

**Symbol sums.** The systematic part of symbol z is Ls(z) = -(A·LA + B·LB),
so Ls(00) = 0, Ls(01) = -LB, Ls(10) = -LA and Ls(11) = -LA - LB. It is
combined with the a-priori value once, like A(k) of the LTE code:

  S(z) = sat(La(z) + Ls(z), -127, 127) for z = 01, 10, 11, and S(00) = 0

The same S(z) is used in the gammas and subtracted again to form the
extrinsic.

**Gammas.** The parity part of a branch with parity bits y and w is

  P(y, w) = (y = 0 ? LY : 0) + (w = 0 ? LW : 0)

and the branch of symbol z with parity yw has the raw gamma
g(z, y, w) = S(z) + P(y, w), with index 4·z + 2·y + w among the 16 gammas of
the step. The gammas are then clipped in their spread, not each on its own.
With gmax the largest of the 16 raw gammas (equal to max S(z) + max P(y, w)),
every gamma becomes

  γ(z, y, w) = max(g(z, y, w), gmax - 160)

so the 16 gammas of a step span at most 160. Note that channel LLRs alone
span at most 124 (62 in S and 62 in P), so the clip acts only when the
a-priori values are large. For example LA = LB = LY = LW = 31 with no a-priori
information gives S = 0, -31, -31, -62 and gammas from -62 to 62, which are
left as they are. With La(01) = 127 instead, S(01) = 96, gmax = 158, and every
gamma below -2 is raised to -2. The clipped γ is used everywhere below, in the
alpha and beta recursions and in the symbol metrics.

**Trellis neighbours.** The branch from state s with symbol z leads to the
state next(s, z) given by the constituent encoder and carries its parity bits
y and w. For every z, next(s, z) is a permutation of the states, so each state
has exactly one predecessor and one successor per symbol. The alpha
predecessors, as (predecessor, yw) for z = 00, 01, 10, 11, are:

=====  =========  =========  =========  =========
state  z = 00     z = 01     z = 10     z = 11
=====  =========  =========  =========  =========
0      0, 00      6, 10      1, 11      7, 01
1      2, 10      4, 00      3, 01      5, 11
2      5, 11      3, 01      4, 00      2, 10
3      7, 01      1, 11      6, 10      0, 00
4      1, 00      7, 10      0, 11      6, 01
5      3, 10      5, 00      2, 01      4, 11
6      4, 11      2, 01      5, 00      3, 10
7      6, 01      0, 11      7, 10      1, 00
=====  =========  =========  =========  =========

Any two states are connected by paths of two steps.

**Recursions.** Alphas and betas are 10-bit values modulo 1024, compared and
combined with max* (Log-MAP) or max (Max-Log-MAP) exactly as for the LTE
code. The alpha entering couple j + 1 is, for every state s,

  α(j+1, s) = max*(max*(c(00), c(01)), max*(c(10), c(11)))

with c(z) = (α(j, p) + γ(z, y, w)) mod 1024, where p is the predecessor of s
for symbol z and yw the parity of that branch. The beta entering couple j
from the right is the same tree over c(z) = (β(j+1, n) + γ(z, y, w)) mod
1024, where n = next(s, z) and yw is the parity of the branch from s. The
candidates are ordered by symbol in both directions, and the tree shape is
part of the definition.

**Starting values.** The equiprobable start is 0 for every state. There is no
known state and no tail step. Lane 0's first alpha of a half-iteration is the
tail-biting wrap of the final alpha of lane P-1 in the previous iteration of
the same constituent, the last beta of lane P-1 is the wrap of the first beta
of lane 0, and every other lane and window boundary takes the value that the
iteration schedule gives it. In the first iteration all of them are
equiprobable.

**Spread bound.** Let D be the largest spread of the gammas of a step, at most
160 after the clip. Each ACS step adds at most 6 to the best candidate (two
corrections of 3). Because two steps connect every state to every other, the
alphas after any two steps span at most 2·D + 12, whatever they started from,
and a state metric vector that has seen fewer steps since the equiprobable
start spans less. The betas obey the same bound. A first-level compare then
sees a true difference of at most 3·D + 12, and the second-level compare at
most 3·D + 15, because each of its inputs may carry a correction of 3. The
compare is correct while this stays within 511, which holds for D up to 165.
With the clip at 160 the worst case is 3·160 + 15 = 495. The alphas and betas
that the symbol metrics below make relative to state 0 span at most
2·160 + 12 = 332, also within 511.
Without the clip, S alone can span 254 and the gammas 316.

**Symbol metrics.** For couple j the LLR unit takes α = α(j) and β = β(j+1)
and makes them relative to state 0 as for the LTE code: α'(s) = (α(s) -
α(0)) mod 1024 read as signed 10 bits, and β' likewise. From here on the
arithmetic is ordinary signed arithmetic, and 13 bits are enough. For each
symbol z the term of start state s is

  t(z, s) = α'(s) + γ(z, y, w) + β'(next(s, z))

with yw the parity of that branch. The symbol metric m(z) is the LTE tree
over the eight terms in start-state order: max* of the pairs (0, 1), (2, 3),
(4, 5) and (6, 7), then of pairs of those, then of the last pair. Here
max*(a, b) = max(a, b) + T(\|a - b\|) for Log-MAP and max(a, b) for
Max-Log-MAP, with the LTE table T. Because max* with corrections is not
associative, this order is part of the definition.

**Extrinsics.** For z = 01, 10, 11 the a-posteriori value is
L(z) = m(z) - m(00), the raw extrinsic is X(z) = L(z) - S(z), and the stored
extrinsic is

  Le(z) = sat(floor((X(z)·scale + 8) / 16), -127, 127)

with the job's scale in sixteenths (0 to 16), as for the LTE code.

**Hard decisions.** The winning symbol is the z with the largest m(z), and
among equal metrics the smallest z. A is bit 1 of the winning symbol and B is
bit 0. So equal metrics decide 00, as an LTE LLR of 0 decides bit 0.

**Constituent 2.** Where the swap rule of the duo-binary code applies to an
interleaved position, constituent 2 sees the couple with A and B exchanged.
Its step then takes LA and LB exchanged and the a-priori values La(01) and
La(10) exchanged (La(11) stays), and before the extrinsic is written Le(01)
and Le(10) are exchanged back, as are the hard decisions A and B. The
arithmetic of the step itself does not change. Constituent 1 never swaps.

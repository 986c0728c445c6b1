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
                                                               values for every K, error paths, table capture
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

Coverage, formal proofs and the gate-level test join once every unit runs at
the top level, and none of them has been run. Only the state metric engine
and the QPP address unit have been synthesized and timed, each on its own.

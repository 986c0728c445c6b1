# Microcline-TDEC

Microcline-TDEC is a turbo decoder subsystem for LTE shared channels, written
in SystemVerilog. Software posts 64-byte descriptors in per-queue rings, rings
a doorbell over APB4, and finds a completion record in the queue's completion
ring. Decode jobs pass through rate recovery into a banked code block buffer
and run on up to 16 radix-4 SISO engines with QPP interleaving.

```
            APB4                                   AXI4 master (256 or 128 bits)
              |                                          |
   +----------v-----------+   heads, accepts   +---------v---------+
   | mct_regs_queues      |<------------------>| mct_axi_dma       |
   | registers, rings,    |   completions      | read clients with |
   | WRR, completions,    |<-------+           | own IDs, writes   |
   | interrupt, counters  |        |           +--+----+----+----+-+
   +----------+-----------+        |              |    |    |    |
              |              +-----+--------------v+   |    |    |
              |              | mct_desc_ctx        |   |    |    |
              |              | fetch, validation,  |   |    |    |
              |              | setup, job table,   |   |    |    |
              |              | shadow slots        |   |    |    |
              |              +--+--------------+---+   |    |    |
              |                 | jobs         | commit|    |    |
              |        +--------v---------+    |       |    |    |
              |        | mct_rate_recovery|<---+-------+    |    |
              |        | combine, HARQ,   |    |            |    |
              |        | deinterleave     |    |            |    |
              |        +--------+---------+    |            |    |
              |                 |              |            |    |
              |        +--------v---------+  +-v------------v-+  |
              |        | mct_cb_buffer    |->| mct_decoder     |  |
              |        | banked LLR pool  |  | SISO array, QPP,|  |
              |        +------------------+  | networks, CRC   |  |
              +--fence, counters------------>+-----------------+  |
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

The test command is:

```
make lint test elab
```

`make lint` runs Verible's format check, Verilator `-Wall` and slang on both
builds. `make test` runs the unit and top-level suites listed in
`dv/suites/`. `make elab` elaborates both builds with Yosys and fails on a
latch, a combinational loop, an undriven or a multiply driven net.

## Status

// Types shared by the parts of the descriptor and context unit
package mct_desc_ctx_pkg;

  import mct_pkg::*;

  localparam int unsigned HalfKW = KW - 1;
  localparam int unsigned RingSlotW = RingIdxW - 1;
  localparam int unsigned CbWordsW = CbAddrW;

  // Descriptor fields that outlive validation
  typedef struct packed {
    logic algo;
    logic [1:0] crc;
    logic [1:0] stop;
    logic [1:0] harq;
    logic [RvW-1:0] rv;
    logic [15:0] tag;
    logic [KW-1:0] k;
    logic [KW-1:0] filler;
    logic [KW-1:0] f1;
    logic [KW-1:0] f2;
    logic [EW-1:0] e;
    logic [NcbW-1:0] ncb;
    logic [ScaleW-1:0] scale;
    logic [IterW-1:0] it_min;
    logic [IterW-1:0] it_max;
    logic [AddrW-1:0] in_addr;
    logic [AddrW-1:0] harq_in_addr;
    logic [AddrW-1:0] harq_out_addr;
    logic [AddrW-1:0] out_addr;
  } ctx_desc_t;

  // Values derived from K, f1, f2, Ncb and rv during setup
  typedef struct packed {
    logic [LaneCountW-1:0] p;
    logic [KW-1:0] m;
    logic [WindowsW-1:0] windows;
    logic [4:0] last_window_r4;
    qpp_seed_t qpp;
    logic [RowsW-1:0] rows;
    logic [NcbW-1:0] ncb;
    logic [NcbW-1:0] k0;
    logic [CbWordsW-1:0] cb_words;
  } ctx_setup_t;

  // Reports of rate recovery and the decoder, as the completion needs them
  typedef struct packed {
    logic dma_error;
    logic [7:0] dma_reason;
    logic harq_partial;
  } ctx_rr_report_t;

  typedef struct packed {
    logic [IterW-1:0] iterations;
    logic crc_checked;
    logic crc_pass;
    logic dma_error;
    logic [7:0] dma_reason;
  } ctx_dec_report_t;

endpackage

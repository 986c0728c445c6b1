// Types shared by the parts of the descriptor and context unit
package mct_desc_ctx_pkg;

  import mct_pkg::*;

  localparam int unsigned HalfKW = KW - 1;
  localparam int unsigned RingSlotW = RingIdxW - 1;
  localparam int unsigned CbWordsW = CbAddrW;

  // Refused heads of one queue that may wait for their completion at one time
  localparam int unsigned ErrorPerQueue = 2;

  // Completions one queue can owe: every job table and encoder slot plus its refused heads
  localparam int unsigned OrderDepth = JobSlots + EncSlots + ErrorPerQueue;

  // Duo-binary values that validation derives on its way
  typedef struct packed {
    logic [2:0] n_mod7;
    logic [DbNW-1:0] y_kept;
    // d(c) mod N, the step from couple j to j + 1 for j mod 4 = c
    logic [3:0][DbNW-1:0] increment;
  } ctx_db_t;

  // Descriptor fields that outlive validation
  typedef struct packed {
    code_e code;
    logic [DbPeriodMax-1:0] y_pattern;
    logic [DbPeriodMax-1:0] w_pattern;
    logic [DbPeriodW-1:0] y_period;
    logic [DbPeriodW-1:0] w_period;
    ctx_db_t db;
    logic encode;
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

  // Values derived from K, f1, f2, Ncb and rv during setup, or from N, P0 and the ARP
  // increments for a duo-binary job
  typedef struct packed {
    arp_seed_t arp;
    logic [LaneCountW-1:0] p;
    logic [KW-1:0] m;
    logic [WindowsW-1:0] windows;
    logic [4:0] last_window_r4;
    qpp_seed_t qpp;
    logic [RowsW-1:0] rows;
    logic [NcbW-1:0] ncb;
    logic [NcbW-1:0] k0;
    logic [GroupLogW-1:0] group_log;
    logic [CbWordsW-1:0] cb_words;
  } ctx_setup_t;

  // What a queue's next completion belongs to
  typedef enum logic [1:0] {
    ENTRY_DECODE,
    ENTRY_ENCODE,
    ENTRY_ERROR
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    logic [JobSlotW-1:0] index;
  } order_entry_t;

  // Completion of a refused or unreadable head
  typedef struct packed {
    logic fetch_error;
    logic encode;
    logic [7:0] reason;
    logic [15:0] tag;
    logic [RingSlotW-1:0] sq_index;
    logic [KW-1:0] k;
  } ctx_error_t;

  // Reports of rate recovery and the decoder, as the completion needs them
  typedef struct packed {
    logic aborted;
    logic dma_error;
    logic [7:0] dma_reason;
    logic harq_partial;
  } ctx_rr_report_t;

  typedef struct packed {
    logic aborted;
    logic [IterW-1:0] iterations;
    logic crc_checked;
    logic crc_pass;
    logic dma_error;
    logic [7:0] dma_reason;
  } ctx_dec_report_t;

endpackage

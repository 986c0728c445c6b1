// Types shared by the decoder core and its iteration control
package mct_iter_pkg;
  import mct_pkg::*;

  localparam int unsigned WindowR4 = WindowSteps / 2;
  localparam int unsigned ChunkBits = 32;
  localparam int unsigned ChunkRows = ChunkBits / 2;
  localparam int unsigned PostDepth = 4;
  localparam int unsigned StaleW = $clog2(PostDepth + 1);

  // Cycles from an issued step to the engine input (address unit outputs, bank
  // addresses, RAM read and network)
  localparam int unsigned ReadLatency = 4;

  // One radix-4 step handed from the sequencer to the read pipeline
  typedef struct packed {
    logic first;
    logic last;
    logic lane_first;
    logic lane_last;
    logic final_window;
    logic [WindowsW-1:0] window;
    logic [LaneCountW-1:0] pass_base;
    logic half;
    logic no_apr;
    logic zero_bnd;
  } issue_t;

  typedef enum logic [1:0] {
    POST_CHECK  = 2'd0,
    POST_FINAL  = 2'd1,
    POST_REPORT = 2'd2
  } post_kind_e;

  // Work for the CRC and output unit, with the context of its block. The context index ctx is
  // also the lead segment of the block's group.
  typedef struct packed {
    post_kind_e kind;
    logic [SegmentW-1:0] ctx;
    logic [GroupLogW-1:0] group_log;
    logic aborted;
    logic buffer;
    logic [KW-1:0] k;
    logic [LaneCountW-1:0] p;
    logic [KW-1:0] m;
    logic [CrcW-1:0] poly;
    logic crc_checked;
    logic need_crc;
    logic compare;
    logic crc_pass;
    logic [IterW-1:0] iterations;
    logic [JobSlotW-1:0] slot;
    logic [AddrW-1:0] out_addr;
  } post_job_t;

  // State of the block on one context, for the shared control and its checker
  typedef struct packed {
    logic active;
    logic running;
    logic seq_busy;
    logic half;
    logic buffer;
    logic stop;
    logic aborting;
    logic verdict_pending;
    logic [StaleW-1:0] stale_verdicts;
    logic wait_done;
    logic [IterW-1:0] iterations;
  } block_status_t;

endpackage

// Widths and structs shared by the encoder's blocks
package mct_enc_pkg;
  import mct_pkg::*;

  // The package is read by every build, with or without the encoder in it
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned EncLanes = 8;
  localparam int unsigned StoreBytes = KMax / 8;
  localparam int unsigned StoreWordW = $clog2(StoreBytes);
  localparam int unsigned NdW = 5;
  localparam int unsigned ColW = 5;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [EncLanes-1:0][KW-1:0] enc_lanes_t;

  // Where bit selection starts: a run begins at circular buffer position n0,
  // in column slot col and row, and skips its first value when half is set
  typedef struct packed {
    logic region;
    logic [ColW-1:0] col;
    logic [RowsW-1:0] row;
    logic half;
    logic [NcbW-1:0] n0;
  } enc_walk_t;

  // Values that setup derives from the job
  typedef struct packed {
    logic [RowsW-1:0] rows;
    logic [KW-1:0] kpi;
    logic [NdW-1:0] nd;
    logic [NcbW-1:0] ncb;
    enc_walk_t walk;
    enc_lanes_t qpp_pos;
    enc_lanes_t qpp_step;
    logic [KW-1:0] qpp_grow;
  } enc_setup_t;

  // One write into the sub-block interleaver matrices: eight values of each
  // stream from a base position, index 0 for streams 0 and 1 and index 1 for
  // stream 2, whose positions sit one place lower
  typedef struct packed {
    logic valid;
    logic [1:0][RowsW-1:0] row;
    logic [1:0][RowsW-1:0] row_next;
    logic [1:0][ColW-1:0] col;
    logic [2:0][EncLanes-1:0] data;
    logic [EncLanes-1:0] mask;
  } enc_mat_wr_t;

endpackage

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
  localparam int unsigned LowPorts = 16;
  localparam int unsigned WindowRows = 64;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [EncLanes-1:0][KW-1:0] enc_lanes_t;

  // Rows that low column port p (1 to LowPorts) can reach in a selection
  // window of the given number of rows. The port's column starts at least
  // (p - 1)·R + 1 rows into the window, which bounds R and so its rows.
  function automatic int unsigned low_rows(int unsigned port, int unsigned window);
    int unsigned reach;
    if (port == 1) begin
      return window - 1;
    end
    reach = (window - 2) / (port - 1);
    return (reach >= 2) ? reach : 0;
  endfunction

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

  // Eight values of each stream from a base column, index 0 for streams 0
  // and 1 and index 1 for stream 2, whose positions sit one place lower. The
  // row is that of stream 2, whose row always closes last.
  typedef struct packed {
    logic valid;
    logic [RowsW-1:0] row;
    logic [1:0][ColW-1:0] col;
    logic [2:0][EncLanes-1:0] data;
    logic [EncLanes-1:0] mask;
  } enc_mat_wr_t;

endpackage

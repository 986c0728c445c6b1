// Types shared by the rate recovery walk and its bank side
package mct_rr_pkg;
  import mct_pkg::*;

  typedef enum logic [1:0] {
    MODE_FIRST = 2'd0,
    MODE_MORE  = 2'd1,
    MODE_HOUT  = 2'd2
  } walk_mode_e;

  // Fields of a group that ride along the lane stages
  typedef struct packed {
    walk_mode_e mode;
    logic region;
    logic beat_last;
    logic [KW-1:0] a_base;
  } walk_tag_t;

endpackage

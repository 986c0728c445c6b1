// Row table of the low column ports for the selection stage's reduced layout window
// (8 ports, 32 rows), from dv/model/low_reach.cpp with kPorts = 8 and kWindowPositions = 32
package mct_enc_low_pkg;

  // Rows of low column port p that a window can reach, region 0 for v0 and
  // region 1 for v1 and v2, over every job that validation admits
  localparam int unsigned ReachPorts = 8;
  localparam int unsigned ReachWindowRows = 32;
  localparam int unsigned ReachRows[2][9] = '{
      '{0, 31, 15, 10, 7, 6, 5, 4, 3},
      '{0, 15, 7, 5, 3, 3, 2, 2, 0}
  };

endpackage

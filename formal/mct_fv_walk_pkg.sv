// Job arithmetic shared by the encoder's proof harnesses
package mct_fv_walk_pkg;
  import mct_pkg::*;
  import mct_enc_pkg::*;

  localparam int unsigned IdxW = KW + 1;
  localparam int unsigned FactorW = 7;
  localparam int unsigned BlocksW = 4;

  typedef struct packed {
    logic [NcbW+FactorW-1:0] k0;
    logic [NcbW-1:0] position;
    logic region;
    logic [IdxW-1:0] index;
  } walk_start_t;

  function automatic logic [RowsW-1:0] rows_of(logic [KW-1:0] k);
    return RowsW'((k + KW'(35)) >> 5);
  endfunction

  function automatic logic k_legal(logic [KW-1:0] k);
    return (k[2:0] == '0) && (k >= KW'(KMin)) && (k <= KW'(KMax));
  endfunction

  // Blocks is ceil(Ncb/8R), given to the solvers as the value between two products
  function automatic logic blocks_match(logic [RowsW-1:0] rows, logic [NcbW-1:0] ncb,
                                        logic [BlocksW-1:0] blocks);
    return (blocks != '0) &&
        ((NcbW + 1)'(rows) * (NcbW + 1)'({blocks, 3'b000}) >= (NcbW + 1)'(ncb)) &&
        ((NcbW + 1)'(rows) * (NcbW + 1)'({blocks - BlocksW'(1), 3'b000}) < (NcbW + 1)'(ncb));
  endfunction

  // k0 = R·(2·blocks·rv + 2), wrapped once below Ncb, then split into region and index
  function automatic walk_start_t walk_start(logic [RowsW-1:0] rows, logic [NcbW-1:0] ncb,
                                             logic [BlocksW-1:0] blocks, logic [RvW-1:0] rv);
    walk_start_t start;
    start.k0 = (NcbW + FactorW)'(rows) *
        (NcbW + FactorW)'((FactorW'(blocks) * FactorW'(rv) + FactorW'(1)) << 1);
    start.position = (start.k0 >= (NcbW + FactorW)'(ncb)) ?
        NcbW'(start.k0 - (NcbW + FactorW)'(ncb)) : NcbW'(start.k0);
    start.region = (start.position >= (NcbW'(rows) << 5));
    start.index = start.region ? IdxW'((start.position - (NcbW'(rows) << 5)) >> 1) :
        IdxW'(start.position);
    return start;
  endfunction

  // A legal job straight from random bits, which only the simulation can afford
  function automatic logic [KW-1:0] sim_k(logic [12:0] bits);
    return KW'(KMin + 8 * (int'(bits) % ((KMax - KMin) / 8 + 1)));
  endfunction

  function automatic logic [NcbW-1:0] sim_ncb(logic [KW-1:0] k, logic [14:0] bits);
    int unsigned kw;
    kw = int'(rows_of(k)) * 96;
    return NcbW'(int'(k) + int'(bits) % (kw - int'(k) + 1));
  endfunction

  function automatic logic [BlocksW-1:0] sim_blocks(logic [RowsW-1:0] rows, logic [NcbW-1:0] ncb);
    return BlocksW'((int'(ncb) + 8 * int'(rows) - 1) / (8 * int'(rows)));
  endfunction
endpackage

// Proof and simulation harness for the row bound of bit selection's low ports
module mct_fv_enc_low_bound
  import mct_pkg::*;
  import mct_enc_pkg::*;
  import mct_fv_walk_pkg::*;
#(
    parameter int unsigned AxiDataW = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  localparam int unsigned Reach = LowPorts + 1;
  localparam int unsigned OffW = 9;
  localparam int unsigned OffMax = 2 ** OffW - 1;

  // Job drawn from stim
  logic [KW-1:0] job_k;
  logic [NcbW-1:0] job_ncb;
  logic [RvW-1:0] job_rv;
  logic [BlocksW-1:0] job_blocks;
  logic [RowsW-1:0] job_rows;
  logic [NcbW-1:0] job_kw;
  walk_start_t job_start;
  logic [ColW-1:0] job_col;
  logic [RowsW-1:0] job_row;

  assign job_rows = rows_of(job_k);
  assign job_kw = NcbW'(job_rows) * NcbW'(96);
  assign job_start = walk_start(job_rows, job_ncb, job_blocks, job_rv);

`ifdef FORMAL
  // Validation admits the job, and the blocks count, column and row are
  // the unique values that satisfy their assumptions below
  assign job_k = stim[12:0];
  assign job_ncb = stim[27:13];
  assign job_rv = stim[29:28];
  assign job_blocks = stim[33:30];
  assign job_col = stim[38:34];
  assign job_row = stim[46:39];
`else
  always_comb begin
    job_k = sim_k(stim[12:0]);
    job_ncb = (stim[46:44] == '0) ? job_kw : sim_ncb(job_k, stim[27:13]);
    job_rv = stim[29:28];
    job_blocks = sim_blocks(job_rows, job_ncb);
    job_col = ColW'(int'(job_start.index) / int'(job_rows));
    job_row = RowsW'(int'(job_start.index) % int'(job_rows));
  end
`endif

  // Selection, with free matrix data
  logic start;
  logic flush;
  logic push_ready;
  logic busy;
  logic done;
  enc_walk_t walk;
  logic [ColW-1:0] rd_col;
  logic [LowPorts:1][ColW-1:0] low_col;
  logic push_valid;
  logic [AxiDataW-1:0] push_data;
  logic [AxiDataW/8-1:0] push_strb;
  logic push_last;
  logic [SubblockCols-1:0][ColW-1:0] colperm;

  assign start = rst_n && !busy && stim[47] && stim[48];
  assign flush = &stim[58:49];
  assign push_ready = stim[54] || stim[55];
  assign walk.region = job_start.region;
  assign walk.col = job_col;
  assign walk.row = job_row;
  assign walk.half = job_start.region && job_start.position[0];
  assign walk.n0 = job_start.position - NcbW'(job_start.region && job_start.position[0]);

  always_comb begin
    for (int c = 0; c < SubblockCols; c++) colperm[c] = ColW'(c);
  end

  mct_enc_select #(
      .AxiDataW(AxiDataW)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .cfg_rows   (job_rows),
      .cfg_kpi    (KW'(job_rows) << 5),
      .cfg_nd     (stim[60:56]),
      .cfg_filler (KW'(stim[63:61])),
      .cfg_ncb    (job_ncb),
      .cfg_e      ({stim[19:10], 10'h3ff}),
      .cfg_walk   (walk),
      .cfg_colperm(colperm),
      .flush      (flush),
      .busy       (busy),
      .done       (done),
      .rd_col     (rd_col),
      .rd_data    ((3 * RowsMax)'({10{stim}})),
      .low_col    (low_col),
      .low_data   ({LowPorts * 3{stim}}),
      .push_ready (push_ready),
      .push_valid (push_valid),
      .push_data  (push_data),
      .push_strb  (push_strb),
      .push_last  (push_last)
  );

  // Job of the running walk, and whether the walk is still on its first pass
  // from k0. After a wrap or the end of v0 it starts again at index 0.
  logic [KW-1:0] run_k_q;
  logic [RvW-1:0] run_rv_q;
  logic [BlocksW-1:0] run_blocks_q;
  logic first_pass_q;
  logic go_step;

  assign go_step = push_ready && !u_select.stop_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_q <= 1'b0;
    end else if (start) begin
      first_pass_q <= 1'b1;
    end else if (u_select.walking_q && go_step && (u_select.wrap || u_select.region_end)) begin
      first_pass_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      run_k_q <= job_k;
      run_rv_q <= job_rv;
      run_blocks_q <= job_blocks;
    end
  end

  // Start of the running walk, from the held job
  logic [RowsW-1:0] rows;
  logic [NcbW-1:0] ncb;
  walk_start_t run_start;
  logic [IdxW-1:0] index;
  logic [IdxW-1:0] base;
  logic [IdxW-1:0] walked;

  assign rows = u_select.rows_q;
  assign ncb = u_select.ncb_q;
  assign run_start = walk_start(rows, ncb, run_blocks_q, run_rv_q);
  assign index = IdxW'(u_select.slot_q) * IdxW'(rows) + IdxW'(u_select.row_q);
  assign base = first_pass_q ? run_start.index : '0;
  assign walked = index - base;

  // Invariants of the walk. Port p starts p·R - row rows into the window,
  // the position n0 follows the column and row, and every window but the
  // last of a pass is 64 rows of v0 or 32 rows of v1 and v2. For R up to 3 a
  // window of v0 ends at the column after port 16, so the next starts at
  // row 0. A pass starts at k0 or at index 0.
  logic job_ok;
  logic walk_ok;

  always_comb begin
    job_ok = k_legal(run_k_q) && (rows == rows_of(run_k_q)) && (ncb >= NcbW'(run_k_q)) &&
        (ncb <= NcbW'(rows) * NcbW'(96)) && blocks_match(rows, ncb, run_blocks_q) &&
        (run_start.position < ncb);

    walk_ok = (u_select.row_q < rows);
    for (int port = 1; port <= Reach; port++) begin
      logic [OffW+ColW-1:0] product;
      logic [OffW-1:0] multiple;
      product = (OffW + ColW)'(rows) * (OffW + ColW)'(port);
      multiple = (product > (OffW + ColW)'(OffMax)) ? OffW'(OffMax) : OffW'(product);
      walk_ok = walk_ok && (u_select.multiple_q[port] == multiple) &&
          (u_select.offset_q[port] == multiple - OffW'(u_select.row_q));
    end
    for (int r = 0; r < WindowRows; r++) begin
      walk_ok = walk_ok && (u_select.row_mask_q[r] == (RowsW'(r) < rows));
    end
    walk_ok = walk_ok && (u_select.wide_q == !u_select.region_q) &&
        (u_select.n0_q == (u_select.region_q ?
            (NcbW'(rows) << 5) + (NcbW'(index) << 1) : NcbW'(index))) &&
        (u_select.n0_q < ncb);
    walk_ok = walk_ok && (index >= base) &&
        (!first_pass_q || (u_select.region_q == run_start.region));
    if (u_select.region_q) begin
      walk_ok = walk_ok && (walked[4:0] == '0);
    end else if (rows >= RowsW'(4)) begin
      walk_ok = walk_ok && (walked[5:0] == '0);
    end else begin
      walk_ok = walk_ok && ((walked == '0) || (u_select.row_q == '0));
    end
  end

  // Rows port p takes from the current window, against its bound
  logic [LowPorts:1][1:0] bound_ok;

  always_comb begin
    for (int port = 1; port <= LowPorts; port++) begin
      logic [OffW-1:0] taken;
      taken = u_select.span - u_select.offset_q[port];
      if (taken > OffW'(rows)) taken = OffW'(rows);
      for (int region = 0; region < 2; region++) begin
        bound_ok[port][region] = !u_select.walking_q ||
            (u_select.region_q != region[0]) ||
            (u_select.offset_q[port] >= u_select.span) ||
            (taken <= OffW'(low_rows(port, region)));
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  always_comb begin
    if (start) begin
      assume (k_legal(job_k));
      assume (job_ncb >= NcbW'(job_k) && job_ncb <= job_kw);
      assume (blocks_match(job_rows, job_ncb, job_blocks));
      assume (job_row < job_rows);
      assume (IdxW'(job_col) * IdxW'(job_rows) + IdxW'(job_row) == job_start.index);
    end
  end

  a_job :
  assert property (@(posedge clk) !rst_n || !u_select.walking_q || job_ok);
  a_walk :
  assert property (@(posedge clk) !rst_n || !u_select.walking_q || walk_ok);
  a_bound :
  assert property (@(posedge clk) !rst_n || bound_ok == '1);
`else
  a_job :
  assert property (@(posedge clk) disable iff (!rst_n) !u_select.walking_q || job_ok);
  a_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !u_select.walking_q || walk_ok);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok == '1);
`endif

endmodule

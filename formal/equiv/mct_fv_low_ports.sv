// Miter of the encoder's matrices and bit selection against a mutant of the
// low ports (M36 and M51)
module mct_fv_low_ports
  import mct_pkg::*;
  import mct_enc_pkg::*;
#(
    parameter int unsigned AxiDataW = 128
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           row_wr_valid,
    input logic      [       RowsW-1:0]                   row_wr_row,
    input logic      [             2:0][SubblockCols-1:0] row_wr_data,
    input logic                                           start,
    input logic      [       RowsW-1:0]                   cfg_rows,
    input logic      [          KW-1:0]                   cfg_kpi,
    input logic      [         NdW-1:0]                   cfg_nd,
    input logic      [          KW-1:0]                   cfg_filler,
    input logic      [        NcbW-1:0]                   cfg_ncb,
    input logic      [          EW-1:0]                   cfg_e,
    input enc_walk_t                                      cfg_walk,
    input logic      [SubblockCols-1:0][        ColW-1:0] cfg_colperm,
    input logic                                           flush,
    input logic                                           push_ready
);

  localparam int unsigned Reach = LowPorts + 1;
  localparam int unsigned OffW = 9;
  localparam int unsigned OffMax = 2 ** OffW - 1;

  typedef struct packed {
    logic busy;
    logic done;
    logic push_valid;
    logic [AxiDataW-1:0] push_data;
    logic [AxiDataW/8-1:0] push_strb;
    logic push_last;
  } side_t;

  side_t gold;
  side_t gate;

  // Product
  logic [ColW-1:0] gold_rd_col;
  logic [2:0][RowsMax-1:0] gold_rd_data;
  logic [LowPorts:1][ColW-1:0] gold_low_col;
  logic [LowPorts:1][2:0][WindowRows-1:0] gold_low_data;

  mct_enc_matrix u_gold_matrix (
      .clk         (clk),
      .row_wr_valid(row_wr_valid),
      .row_wr_row  (row_wr_row),
      .row_wr_data (row_wr_data),
      .rd_col      (gold_rd_col),
      .rd_data     (gold_rd_data),
      .low_col     (gold_low_col),
      .low_data    (gold_low_data)
  );

  mct_enc_select #(
      .AxiDataW(AxiDataW)
  ) u_gold_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .cfg_rows   (cfg_rows),
      .cfg_kpi    (cfg_kpi),
      .cfg_nd     (cfg_nd),
      .cfg_filler (cfg_filler),
      .cfg_ncb    (cfg_ncb),
      .cfg_e      (cfg_e),
      .cfg_walk   (cfg_walk),
      .cfg_colperm(cfg_colperm),
      .flush      (flush),
      .busy       (gold.busy),
      .done       (gold.done),
      .rd_col     (gold_rd_col),
      .rd_data    (gold_rd_data),
      .low_col    (gold_low_col),
      .low_data   (gold_low_data),
      .push_ready (push_ready),
      .push_valid (gold.push_valid),
      .push_data  (gold.push_data),
      .push_strb  (gold.push_strb),
      .push_last  (gold.push_last)
  );

  // Mutant
  logic [ColW-1:0] gate_rd_col;
  logic [2:0][RowsMax-1:0] gate_rd_data;
  logic [LowPorts:1][ColW-1:0] gate_low_col;
  logic [LowPorts:1][2:0][WindowRows-1:0] gate_low_data;

  mct_enc_matrix_gate u_gate_matrix (
      .clk         (clk),
      .row_wr_valid(row_wr_valid),
      .row_wr_row  (row_wr_row),
      .row_wr_data (row_wr_data),
      .rd_col      (gate_rd_col),
      .rd_data     (gate_rd_data),
      .low_col     (gate_low_col),
      .low_data    (gate_low_data)
  );

  mct_enc_select_gate #(
      .AxiDataW(AxiDataW)
  ) u_gate_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .cfg_rows   (cfg_rows),
      .cfg_kpi    (cfg_kpi),
      .cfg_nd     (cfg_nd),
      .cfg_filler (cfg_filler),
      .cfg_ncb    (cfg_ncb),
      .cfg_e      (cfg_e),
      .cfg_walk   (cfg_walk),
      .cfg_colperm(cfg_colperm),
      .flush      (flush),
      .busy       (gate.busy),
      .done       (gate.done),
      .rd_col     (gate_rd_col),
      .rd_data    (gate_rd_data),
      .low_col    (gate_low_col),
      .low_data   (gate_low_data),
      .push_ready (push_ready),
      .push_valid (gate.push_valid),
      .push_data  (gate.push_data),
      .push_strb  (gate.push_strb),
      .push_last  (gate.push_last)
  );

  // Both sides start from reset, which is held in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !rst_n);

  // A walk starts inside its column, as setup's division by R leaves a row below R
  always_comb assume (!start || (cfg_walk.row < cfg_rows));

  // Walk invariant: the row stays inside the column and port p starts
  // p·R - row rows into the window, saturated like the product
  logic walk_ok;

  always_comb begin
    walk_ok = (u_gold_select.row_q < u_gold_select.rows_q);
    for (int port = 1; port <= Reach; port++) begin
      logic [OffW+ColW-1:0] product;
      logic [OffW-1:0] multiple;
      product = (OffW + ColW)'(u_gold_select.rows_q) * (OffW + ColW)'(port);
      multiple = (product > (OffW + ColW)'(OffMax)) ? OffW'(OffMax) : OffW'(product);
      walk_ok = walk_ok && (u_gold_select.multiple_q[port] == multiple) &&
          (u_gold_select.offset_q[port] == multiple - OffW'(u_gold_select.row_q));
    end
    for (int r = 0; r < WindowRows; r++) begin
      walk_ok = walk_ok && (u_gold_select.row_mask_q[r] == (RowsW'(r) < u_gold_select.rows_q));
    end
  end

  // The register pairs are shared by share_state.py, which asserts that both
  // sides compute the same next values
  always_comb begin
    assert (gold == gate);
    assert (!u_gold_select.walking_q || walk_ok);
  end

endmodule

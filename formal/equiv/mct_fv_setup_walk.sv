// Setup of a validated encode job starts the walk inside its column
module mct_fv_setup_walk
  import mct_pkg::*;
  import mct_enc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            start,
    input logic [  KW-1:0] start_k,
    input logic [  KW-1:0] start_f1,
    input logic [  KW-1:0] start_f2,
    input logic [NcbW-1:0] start_ncb,
    input logic [ RvW-1:0] start_rv
);

  logic busy;
  logic done;
  enc_setup_t result;

  mct_enc_setup u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .start_k  (start_k),
      .start_f1 (start_f1),
      .start_f2 (start_f2),
      .start_ncb(start_ncb),
      .start_rv (start_rv),
      .busy     (busy),
      .done     (done),
      .result   (result)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !rst_n);

  // K and Ncb as descriptor validation admits them
  logic [RowsW-1:0] rows;
  logic [ NcbW-1:0] kw;

  assign rows = RowsW'((start_k + KW'(35)) >> 5);
  assign kw   = NcbW'(rows) * NcbW'(96);

  always_comb begin
    if (start) begin
      assume (start_k[2:0] == '0);
      assume (start_k >= KW'(KMin) && start_k <= KW'(KMax));
      assume ((start_ncb == '0) || ((start_ncb >= NcbW'(start_k)) && (start_ncb <= kw)));
    end
  end

  always_comb begin
    if (!init_q && rst_n && done) assert (result.walk.row < result.rows);
  end

endmodule

// Read data buffer of one client: a RAM FIFO followed by a small flop FIFO
module mct_dma_rd_buffer #(
    parameter int unsigned Words = 32,
    parameter int unsigned Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en,
    input  logic [Width-1:0] wr_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data,
    output logic             empty
);

  localparam int unsigned PtrW = $clog2(Words);
  localparam int unsigned CountW = $clog2(Words + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Words - 1);
  localparam int unsigned StageDepth = 3;

  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic              rd_pending_q;
  logic              rd_issue;
  logic [ Width-1:0] ram_rd_data;
  logic              stage_empty;
  logic              stage_full;
  logic [       1:0] stage_count;

  // Keep at most three beats staged or in flight, so the stage never overflows
  assign rd_issue = (ram_count_q != '0) && ((3'(stage_count) + 3'(rd_pending_q)) < 3'(StageDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (wr_en != rd_issue) begin
        ram_count_q <= wr_en ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      rd_pending_q <= rd_issue;
    end
  end

  mct_ram_1r1w #(
      .Words(Words),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_data),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  mct_fifo #(
      .Depth(StageDepth),
      .Width(Width)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (rd_pending_q),
      .push_data(ram_rd_data),
      .pop      (out_valid && out_ready),
      .head_data(out_data),
      .empty    (stage_empty),
      .full     (stage_full),
      .count    (stage_count)
  );

  assign out_valid = !stage_empty;
  assign empty = stage_empty && !rd_pending_q && (ram_count_q == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  // Full cannot happen because reads are throttled above
  logic unused_full;
  assign unused_full = stage_full;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

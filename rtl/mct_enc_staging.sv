// Row staging RAM between the trellis and the interleaver matrices
//
// The trellis writes eight values of each stream a cycle into a row buffer per
// stream, and every completed row goes into a RAM of one word per matrix row.
// Once the matrices are free, the copy reads the RAM a row a cycle into them,
// trailing the writer while the job still encodes. The next job may start
// writing as soon as the copy has started, because the copy reads a row a
// cycle and the writer needs four cycles for one.
module mct_enc_staging
  import mct_pkg::*;
  import mct_enc_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      wr_start,
    input  logic        [RowsW-1:0]                   wr_rows,
    input  enc_mat_wr_t                               mat_wr,
    input  logic                                      mat_wr_last,
    input  logic                                      copy_start,
    input  logic        [RowsW-1:0]                   copy_rows,
    output logic                                      copy_busy,
    output logic                                      copy_done,
    output logic                                      row_wr_valid,
    output logic        [RowsW-1:0]                   row_wr_row,
    output logic        [      2:0][SubblockCols-1:0] row_wr_data
);

  localparam int unsigned WindowW = 2 * SubblockCols;
  localparam int unsigned LastCol = SubblockCols - 1;
  localparam int unsigned WordW = 3 * SubblockCols;

  typedef logic [2:0][SubblockCols-1:0] row_word_t;

  // Writer side
  logic [RowsW-1:0] wr_last_row_q;
  row_word_t cur_q;
  row_word_t held_q;
  logic [SubblockCols-1:0] wrap_q;
  logic [2:0][WindowW-1:0] window_en;
  logic [2:0][WindowW-1:0] window_data;
  row_word_t merged;
  logic [2:0] closes;
  logic wrap_hold;
  logic ram_wr;
  row_word_t ram_word;

  always_comb begin
    for (int stream = 0; stream < 3; stream++) begin
      int side;
      side = (stream == 2) ? 1 : 0;
      window_en[stream] = WindowW'(mat_wr.mask) << mat_wr.col[side];
      window_data[stream] = WindowW'(mat_wr.data[stream] & mat_wr.mask) << mat_wr.col[side];
      merged[stream] = cur_q[stream] | window_data[stream][SubblockCols-1:0];
      closes[stream] = mat_wr.valid && (window_en[stream][LastCol] || mat_wr_last);
    end
  end

  // Stream 2 lags streams 0 and 1 by one position, so its row closes in the
  // same write or the next one, and the RAM word goes out with it. With
  // ND = 0 its first value lands in the last row, which is held back and
  // merged into that row at the end, because the RAM has no bit enables and
  // the previous job's copy may still have to read that row.
  assign wrap_hold = closes[2] && !mat_wr_last && (mat_wr.row == wr_last_row_q);
  assign ram_wr = closes[2] && !wrap_hold;

  always_comb begin
    for (int stream = 0; stream < 2; stream++) begin
      ram_word[stream] = closes[stream] ? merged[stream] : held_q[stream];
    end
    ram_word[2] = merged[2] | (mat_wr_last ? wrap_q : '0);
  end

  always_ff @(posedge clk) begin
    if (wr_start) begin
      wr_last_row_q <= wr_rows - RowsW'(1);
      cur_q <= '0;
      wrap_q <= '0;
    end else if (mat_wr.valid) begin
      for (int stream = 0; stream < 3; stream++) begin
        if (closes[stream]) begin
          cur_q[stream] <= window_data[stream][WindowW-1:SubblockCols];
        end else begin
          cur_q[stream] <= merged[stream];
        end
      end
      for (int stream = 0; stream < 2; stream++) begin
        if (closes[stream]) begin
          held_q[stream] <= merged[stream];
        end
      end
      if (wrap_hold) begin
        wrap_q <= merged[2];
      end
    end
  end

  // Registered RAM write
  logic ram_wr_q;
  logic ram_wr_last_q;
  logic [RowsW-1:0] ram_wr_row_q;
  row_word_t ram_wr_data_q;
  logic [RowsW-1:0] ready_q;
  logic writer_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_q <= 1'b0;
      ram_wr_last_q <= 1'b0;
      ready_q <= '0;
      writer_done_q <= 1'b0;
    end else begin
      ram_wr_q <= ram_wr;
      ram_wr_last_q <= ram_wr && mat_wr_last;
      if (wr_start) begin
        ready_q <= '0;
        writer_done_q <= 1'b0;
      end else if (ram_wr_q) begin
        ready_q <= ready_q + RowsW'(1);
        if (ram_wr_last_q) begin
          writer_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_wr) begin
      ram_wr_row_q  <= mat_wr.row;
      ram_wr_data_q <= ram_word;
    end
  end

  // Copy into the matrices
  logic copy_active_q;
  logic all_ready_q;
  logic overlap_q;
  logic [RowsW-1:0] copy_row_q;
  logic [RowsW-1:0] copy_last_row_q;
  logic copy_issue;
  logic copy_issue_last;
  logic rd_valid_q;
  logic rd_last_q;
  logic [RowsW-1:0] rd_row_q;
  logic [WordW-1:0] rd_data;
  logic row_wr_last_q;

  assign copy_issue = copy_active_q && ((copy_row_q < ready_q) || all_ready_q);
  assign copy_issue_last = copy_issue && (copy_row_q == copy_last_row_q);
  assign copy_busy = copy_active_q || rd_valid_q || row_wr_valid;

  mct_ram_1r1w #(
      .Words(RowsMax),
      .Width(WordW)
  ) u_rows (
      .clk    (clk),
      .wr_en  (ram_wr_q),
      .wr_addr(ram_wr_row_q),
      .wr_data(ram_wr_data_q),
      .rd_en  (copy_issue),
      .rd_addr(copy_row_q),
      .rd_data(rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      all_ready_q <= 1'b0;
      overlap_q <= 1'b0;
      copy_row_q <= '0;
      copy_last_row_q <= '0;
      rd_valid_q <= 1'b0;
      rd_last_q <= 1'b0;
      rd_row_q <= '0;
      row_wr_valid <= 1'b0;
      row_wr_last_q <= 1'b0;
      row_wr_row <= '0;
      copy_done <= 1'b0;
    end else begin
      if (copy_start) begin
        copy_active_q <= 1'b1;
        all_ready_q <= writer_done_q || ram_wr_last_q;
        copy_row_q <= '0;
        copy_last_row_q <= copy_rows - RowsW'(1);
      end else if (copy_issue_last) begin
        copy_active_q <= 1'b0;
      end else begin
        if (copy_issue) begin
          copy_row_q <= copy_row_q + RowsW'(1);
        end
        if (copy_active_q && ram_wr_last_q) begin
          all_ready_q <= 1'b1;
        end
      end

      // A writer that starts while the copy runs is a job ahead of it
      overlap_q  <= (copy_active_q || copy_start) && !copy_issue_last && (overlap_q || wr_start);

      rd_valid_q <= copy_issue;
      rd_last_q  <= copy_issue_last;
      if (copy_issue) begin
        rd_row_q <= copy_row_q;
      end
      row_wr_valid  <= rd_valid_q;
      row_wr_last_q <= rd_valid_q && rd_last_q;
      if (rd_valid_q) begin
        row_wr_row <= rd_row_q;
      end
      copy_done <= row_wr_valid && row_wr_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      row_wr_data <= rd_data;
    end
  end

endmodule

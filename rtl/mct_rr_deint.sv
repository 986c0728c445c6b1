// Deinterleave pass: rate-recovery buffer rows into the code block buffer.
//
// We read one interleaver row of all 32 columns of the three arrays per cycle,
// and each stream unit undoes the column permutation, saturates to channel width
// and queues the row. A writer then cuts each row into chunks of up to 2G
// consecutive steps that stay inside one sub-block, so every half of every stream
// writes distinct banks of a group, and repeats each chunk in all S/G groups. It
// also takes the four tail columns of the last row. A duo-binary job reads rows of
// 16 couples instead, through the same writer and without tails. An abort stops
// both at once and the pass is over without a done pulse.
module mct_rr_deint
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso  = 16,
    parameter  int unsigned BufAddrW = 8,
    localparam int unsigned PeriodW  = $clog2(DbPeriodMax),
    localparam int unsigned SisoW    = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic clk,
    input logic rst_n,

    // Job values, stable during the pass
    input logic [       RowsW-1:0]                  cfg_rows,
    input logic [             4:0]                  cfg_nd,
    input logic [          KW-1:0]                  cfg_k,
    input logic [          KW-1:0]                  cfg_filler,
    input logic [  LaneCountW-1:0]                  cfg_p,
    input logic [       SisoW-1:0]                  cfg_group_mask,
    input logic [          KW-1:0]                  cfg_m,
    input logic [     CbAddrW-1:0]                  cfg_cb_base,
    input logic [    JobSlotW-1:0]                  cfg_slot,
    input logic [SubblockCols-1:0][   BufAddrW-1:0] cfg_word_init,
    input logic [SubblockCols-1:0][            4:0] cfg_tau,
    input logic                                     cfg_db,
    input logic [             1:0][DbPeriodMax-1:0] cfg_db_pattern,
    input logic [             1:0][    PeriodW-1:0] cfg_db_period,
    input logic [             1:0][            4:0] cfg_db_offset,

    input  logic start,
    input  logic abort,
    output logic reading,
    output logic done,

    // Rate-recovery buffer reads
    output logic [2:0][SubblockCols-1:0]               buf_rd_en,
    output logic [2:0][SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input  logic [2:0][SubblockCols-1:0][   SoftW-1:0] buf_rd_data,

    // Code block buffer writes
    output logic      [         2:0][1:0][NumSiso-1:0]            rr_cb_wr_en,
    output logic      [         2:0][1:0][NumSiso-1:0][CbAddrW:0] rr_cb_wr_addr,
    output logic      [         2:0][1:0][NumSiso-1:0][  ChW-1:0] rr_cb_wr_data,
    output logic                                                  rr_cb_tail_wr_en,
    output logic      [JobSlotW-1:0]                              rr_cb_tail_wr_slot,
    output tail_llr_t                                             rr_cb_tail_wr_data
);

  localparam int unsigned Cols = SubblockCols;
  localparam int unsigned Streams = 3;
  localparam int unsigned Chunk = 2 * NumSiso;
  localparam int unsigned PortW = CbAddrW + 1;

  // Row reader
  logic reading_q;
  logic [RowsW-1:0] read_row_q;
  logic [Cols-1:0][BufAddrW-1:0] word_q;
  logic [Cols-1:0][4:0] sel_q;
  logic data_valid_q;
  logic read_fire;
  logic [1:0] row_count;
  logic row_pop;
  logic [Streams-1:0][Cols-1:0][SoftW-1:0] db_row;
  logic [Streams-1:0][Cols-1:0][BufAddrW-1:0] db_rd_addr;
  logic row_empty;

  assign read_fire = reading_q && ((2'(row_count) + 2'(data_valid_q) - 2'(row_pop)) < 2'd2);
  assign reading   = reading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q    <= 1'b0;
      read_row_q   <= '0;
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_fire;
      if (abort) begin
        reading_q <= 1'b0;
      end else if (start) begin
        reading_q  <= 1'b1;
        read_row_q <= '0;
      end else if (read_fire) begin
        read_row_q <= read_row_q + 1'b1;
        reading_q  <= (read_row_q + 1'b1) != cfg_rows;
      end
    end
  end

  // Each row read moves every column one bank up, wrapping into the next word
  always_ff @(posedge clk) begin
    if (start) begin
      word_q <= cfg_word_init;
    end else if (read_fire) begin
      word_q[0] <= word_q[Cols-1] + 1'b1;
      for (int bank = 1; bank < Cols; bank++) begin
        word_q[bank] <= word_q[bank-1];
      end
    end
    if (read_fire) begin
      for (int col = 0; col < Cols; col++) begin
        sel_q[col] <= cfg_tau[col] + read_row_q[4:0];
      end
    end
  end

  always_comb begin
    for (int array = 0; array < Streams; array++) begin
      buf_rd_en[array]   = {Cols{read_fire}};
      buf_rd_addr[array] = cfg_db ? db_rd_addr[array] : word_q;
    end
  end

  mct_rr_db_rows #(
      .BufAddrW(BufAddrW)
  ) u_db_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_pattern(cfg_db_pattern),
      .cfg_period (cfg_db_period),
      .cfg_offset (cfg_db_offset),
      .start      (start),
      .read_fire  (read_fire),
      .read_row   (read_row_q),
      .rd_addr    (db_rd_addr),
      .rd_data    (buf_rd_data),
      .row        (db_row)
  );

  // Chunk writer
  logic writing_q;
  logic [KW-1:0] step_q;
  logic [5:0] col_q;
  logic [LaneCountW-1:0] sub_q;
  logic [KW-1:0] offset_q;
  logic [SisoW-1:0] row_low_q;
  logic [PortW-1:0] word_base_q;
  logic [KW-1:0] length;
  logic [KW-1:0] half_length;
  logic chunk_fire;
  logic row_end;
  logic last_chunk;
  logic [KW-1:0] group_steps;
  logic [SisoW:0] row_low_sum;
  logic [SisoW-1:0] rotate;
  logic [Chunk-1:0] filler;

  // A chunk holds one row of the group in each half
  assign group_steps = (KW'(cfg_group_mask) + KW'(1)) << 1;

  always_comb begin
    length = group_steps;
    if (KW'(Cols) - KW'(col_q) < length) begin
      length = KW'(Cols) - KW'(col_q);
    end
    if (cfg_m - offset_q < length) begin
      length = cfg_m - offset_q;
    end
    if (cfg_k - step_q < length) begin
      length = cfg_k - step_q;
    end
  end

  assign half_length = length >> 1;
  assign chunk_fire = writing_q && !row_empty && !abort;
  assign last_chunk = (step_q + length) == cfg_k;
  assign row_end = ((KW'(col_q) + length) == KW'(Cols)) || last_chunk;
  assign row_pop = chunk_fire && row_end;
  assign rotate = (row_low_q + SisoW'(sub_q)) & cfg_group_mask;
  assign row_low_sum = (SisoW + 1)'(row_low_q) + (SisoW + 1)'(half_length);

  always_comb begin
    for (int index = 0; index < Chunk; index++) begin
      filler[index] = (step_q + KW'(index)) < cfg_filler;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q   <= 1'b0;
      step_q      <= '0;
      col_q       <= '0;
      sub_q       <= '0;
      offset_q    <= '0;
      row_low_q   <= '0;
      word_base_q <= '0;
    end else if (abort) begin
      writing_q <= 1'b0;
    end else if (start) begin
      writing_q   <= 1'b1;
      step_q      <= '0;
      col_q       <= 6'(cfg_nd);
      sub_q       <= '0;
      offset_q    <= '0;
      row_low_q   <= '0;
      word_base_q <= '0;
    end else if (chunk_fire) begin
      step_q <= step_q + length;
      col_q  <= row_end ? '0 : col_q + 6'(length);
      if (last_chunk) begin
        writing_q <= 1'b0;
      end
      if (offset_q + length == cfg_m) begin
        sub_q       <= sub_q + 1'b1;
        offset_q    <= '0;
        row_low_q   <= '0;
        word_base_q <= PortW'(sub_q) + 1'b1;
      end else begin
        offset_q  <= offset_q + length;
        row_low_q <= SisoW'(row_low_sum) & cfg_group_mask;
        if (row_low_sum > (SisoW + 1)'(cfg_group_mask)) begin
          word_base_q <= word_base_q + PortW'(cfg_p);
        end
      end
    end
  end

  // Chunk to banks. Bank g·G + i takes the same lane in every group g, which
  // writes the block into all S/G groups of its region. Write ports are registered.
  logic [NumSiso-1:0][SisoW-1:0] bank_lane;

  always_comb begin
    for (int bank = 0; bank < NumSiso; bank++) begin
      bank_lane[bank] = (SisoW'(bank) - rotate) & cfg_group_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_cb_wr_en <= '0;
    end else begin
      for (int stream = 0; stream < Streams; stream++) begin
        for (int half = 0; half < 2; half++) begin
          for (int bank = 0; bank < NumSiso; bank++) begin
            rr_cb_wr_en[stream][half][bank] <= chunk_fire && (KW'(bank_lane[bank]) < half_length);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_fire) begin
      for (int stream = 0; stream < Streams; stream++) begin
        for (int half = 0; half < 2; half++) begin
          for (int bank = 0; bank < NumSiso; bank++) begin
            logic [SisoW-1:0] lane;
            logic [PortW-1:0] word;
            lane = bank_lane[bank];
            word = word_base_q;
            if (((SisoW + 1)'(row_low_q) + (SisoW + 1)'(lane)) > (SisoW + 1)'(cfg_group_mask)) begin
              word = word_base_q + PortW'(cfg_p);
            end
            rr_cb_wr_addr[stream][half][bank] <= PortW'(cfg_cb_base) + word;
          end
        end
      end
    end
  end

  // Streams v0, v1 and v2
  logic [Streams-1:0][3:0][ChW-1:0] tail;
  /* verilator lint_off UNUSEDSIGNAL */
  // The three row queues move together, so stream 0 speaks for them
  logic [Streams-1:0] stream_empty;
  logic [Streams-1:0][1:0] stream_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    mct_rr_deint_stream #(
        .NumSiso(NumSiso),
        .Stream (stream)
    ) u_stream (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_valid(data_valid_q),
        .sel       (sel_q),
        .rd_data   (buf_rd_data[stream]),
        .db        (cfg_db),
        .db_row    (db_row[stream]),
        .start     (start),
        .row_pop   (row_pop),
        .row_empty (stream_empty[stream]),
        .row_count (stream_count[stream]),
        .chunk_fire(chunk_fire),
        .col       (col_q[4:0]),
        .filler    (filler),
        .bank_lane (bank_lane),
        .wr_data   (rr_cb_wr_data[stream]),
        .tail      (tail[stream])
    );
  end

  assign row_empty = stream_empty[0];
  assign row_count = stream_count[0];

  // Tails sit in the last four columns of the last row
  logic last_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_cb_tail_wr_en <= 1'b0;
      last_write_q <= 1'b0;
      done <= 1'b0;
    end else begin
      rr_cb_tail_wr_en <= chunk_fire && last_chunk && !cfg_db;
      last_write_q <= chunk_fire && last_chunk;
      done <= last_write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_fire && last_chunk) begin
      rr_cb_tail_wr_slot <= cfg_slot;
      rr_cb_tail_wr_data.sys1[0] <= tail[0][0];
      rr_cb_tail_wr_data.sys1[1] <= tail[2][0];
      rr_cb_tail_wr_data.sys1[2] <= tail[1][1];
      rr_cb_tail_wr_data.par1[0] <= tail[1][0];
      rr_cb_tail_wr_data.par1[1] <= tail[0][1];
      rr_cb_tail_wr_data.par1[2] <= tail[2][1];
      rr_cb_tail_wr_data.sys2[0] <= tail[0][2];
      rr_cb_tail_wr_data.sys2[1] <= tail[2][2];
      rr_cb_tail_wr_data.sys2[2] <= tail[1][3];
      rr_cb_tail_wr_data.par2[0] <= tail[1][2];
      rr_cb_tail_wr_data.par2[1] <= tail[0][3];
      rr_cb_tail_wr_data.par2[2] <= tail[2][3];
    end
  end

endmodule

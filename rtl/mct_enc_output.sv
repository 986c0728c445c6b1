// Output buffer and write requests of the encoder
//
// Beats from bit selection wait in a RAM of two requests' worth and a short
// prefetch queue in front of the write port. A request is issued only when all
// of its beats are in the buffer, and only after the data of the previous one
// has gone, so every request boundary is a point where the job may stop. A job
// that stops there drops its remaining beats up to the one marked last.
module mct_enc_output
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push_valid,
    input  logic [  AxiDataW-1:0] push_data,
    input  logic [AxiDataW/8-1:0] push_strb,
    input  logic                  push_last,
    output logic                  push_ready,
    input  logic                  start,
    input  logic [     AddrW-1:0] start_addr,
    input  logic [ DmaBeatsW-1:0] start_beats,
    input  logic                  job_stop,
    output logic                  busy,
    output logic                  stopping,
    output logic                  done,
    output logic                  done_stopped,
    output logic                  enc_dma_out_req_valid,
    input  logic                  dma_enc_out_req_ready,
    output logic [     AddrW-1:0] enc_dma_out_req_addr,
    output logic [ DmaBeatsW-1:0] enc_dma_out_req_beats,
    output logic                  enc_dma_out_valid,
    input  logic                  dma_enc_out_ready,
    output logic [  AxiDataW-1:0] enc_dma_out_data,
    output logic [AxiDataW/8-1:0] enc_dma_out_strb,
    output logic                  enc_dma_out_last
);

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned EntryW = AxiDataW + BeatBytes + 1;
  localparam int unsigned ReqBeats = 16;
  localparam int unsigned BufWords = 2 * ReqBeats;
  localparam int unsigned BufAddrW = $clog2(BufWords);
  localparam int unsigned BufCountW = BufAddrW + 1;
  localparam int unsigned Prefetch = 3;
  localparam int unsigned PrefetchW = $clog2(Prefetch + 1);
  localparam int unsigned UnreqW = BufCountW + 1;
  localparam int unsigned OwedW = $clog2(ReqBeats) + 1;

  typedef enum logic [1:0] {
    W_IDLE,
    W_RUN,
    W_DROP
  } writer_state_e;

  // Buffer RAM
  logic [BufAddrW-1:0] wr_ptr_q;
  logic [BufAddrW-1:0] rd_ptr_q;
  logic [BufCountW-1:0] count_q;
  logic read_q;
  logic ram_read;
  logic push;
  logic [EntryW-1:0] ram_data;

  logic [EntryW-1:0] head;
  logic head_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PrefetchW-1:0] head_count;
  logic pop;

  assign push_ready = (count_q < BufCountW'(BufWords));
  assign push = push_valid && push_ready;
  assign ram_read = (count_q != '0) && ((PrefetchW + 1)'(head_count) + (PrefetchW + 1)'(read_q) <
                                         (PrefetchW + 1)'(Prefetch));

  mct_ram_1r1w #(
      .Words(BufWords),
      .Width(EntryW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data({push_last, push_strb, push_data}),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      read_q   <= 1'b0;
    end else begin
      read_q <= ram_read;
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + BufCountW'(push) - BufCountW'(ram_read);
    end
  end

  mct_fifo #(
      .Depth(Prefetch),
      .Width(EntryW)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (read_q),
      .push_data(ram_data),
      .pop      (pop),
      .head_data(head),
      .empty    (head_empty),
      .full     (head_full),
      .count    (head_count)
  );

  // Writer
  writer_state_e state_q;
  logic [DmaBeatsW-1:0] left_q;
  logic [AddrW-1:0] addr_q;
  logic [OwedW-1:0] owed_q;
  logic req_valid_q;
  logic [UnreqW-1:0] unreq_q;
  logic [DmaBeatsW-1:0] chunk;
  logic boundary;
  logic req_fire;
  logic beat_fire;
  logic drop;

  assign chunk = (left_q > DmaBeatsW'(ReqBeats)) ? DmaBeatsW'(ReqBeats) : left_q;
  assign boundary = (state_q == W_RUN) && !req_valid_q && (owed_q == '0);
  assign req_fire = req_valid_q && dma_enc_out_req_ready;
  assign beat_fire = enc_dma_out_valid && dma_enc_out_ready;
  assign drop = (state_q == W_DROP) && !head_empty;
  assign pop = beat_fire || drop;

  assign enc_dma_out_req_valid = req_valid_q;
  assign enc_dma_out_req_addr = addr_q;
  assign enc_dma_out_req_beats = chunk;
  assign enc_dma_out_valid = (owed_q != '0) && !head_empty;
  assign enc_dma_out_data = head[AxiDataW-1:0];
  assign enc_dma_out_strb = head[AxiDataW+:BeatBytes];
  assign enc_dma_out_last = (owed_q == OwedW'(1));
  assign busy = (state_q != W_IDLE);
  assign stopping = (state_q == W_DROP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      left_q <= '0;
      addr_q <= '0;
      owed_q <= '0;
      req_valid_q <= 1'b0;
      unreq_q <= '0;
      done <= 1'b0;
      done_stopped <= 1'b0;
    end else begin
      done <= 1'b0;
      unreq_q <= unreq_q + UnreqW'(push) - (req_fire ? UnreqW'(chunk) : '0) - UnreqW'(drop);
      if (beat_fire) begin
        owed_q <= owed_q - 1'b1;
      end
      if (req_fire) begin
        req_valid_q <= 1'b0;
        owed_q <= OwedW'(chunk);
        left_q <= left_q - chunk;
        addr_q <= addr_q + AddrW'(chunk * DmaBeatsW'(BeatBytes));
      end
      unique case (state_q)
        W_IDLE: begin
          if (start) begin
            state_q <= W_RUN;
            left_q  <= start_beats;
            addr_q  <= start_addr;
          end
        end
        W_RUN: begin
          if (boundary) begin
            if (left_q == '0) begin
              state_q <= W_IDLE;
              done <= 1'b1;
              done_stopped <= 1'b0;
            end else if (job_stop) begin
              state_q <= W_DROP;
            end else if (unreq_q >= UnreqW'(chunk)) begin
              req_valid_q <= 1'b1;
            end
          end
        end
        W_DROP: begin
          if (drop && head[EntryW-1]) begin
            state_q <= W_IDLE;
            done <= 1'b1;
            done_stopped <= 1'b1;
          end
        end
        default: state_q <= W_IDLE;
      endcase
    end
  end

endmodule

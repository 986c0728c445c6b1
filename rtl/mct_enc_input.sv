// Input read of an encode job into the bit store
//
// The block arrives as K/8 bytes, and byte j lands in word j of the store, so
// bit t of the word is bit 8j + t and bank t of the store is bit t of every
// word. Each job table entry has its own store, so the next job reads its
// input while the previous one encodes. The stores are flops because the
// encoder reads one whole word and eight single bits in distinct banks every
// cycle. Reads stop at a request boundary
// after an abort or an error response, and the beats already asked for are
// taken and dropped.
module mct_enc_input
  import mct_pkg::*;
  import mct_enc_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    input  logic                                  start_store,
    input  logic                                  read_store,
    input  logic [     AddrW-1:0]                 start_addr,
    input  logic [        KW-1:0]                 start_k,
    input  logic                                  job_abort,
    output logic                                  busy,
    output logic                                  done,
    output logic                                  done_cut,
    output logic                                  done_error,
    output logic [           1:0]                 done_resp,
    output logic                                  enc_dma_in_req_valid,
    input  logic                                  dma_enc_in_req_ready,
    output logic [     AddrW-1:0]                 enc_dma_in_req_addr,
    output logic [ DmaBeatsW-1:0]                 enc_dma_in_req_beats,
    input  logic                                  dma_enc_in_valid,
    output logic                                  enc_dma_in_ready,
    input  logic [  AxiDataW-1:0]                 dma_enc_in_data,
    // Beats come back in request order, so the last flag adds nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                  dma_enc_in_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0]                 dma_enc_in_resp,
    input  logic [StoreWordW-1:0]                 nat_word,
    output logic [           7:0]                 nat_byte,
    input  logic [  EncLanes-1:0][StoreWordW-1:0] bank_word,
    output logic [  EncLanes-1:0]                 bank_bit
);

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned StoreBeats = StoreBytes / BeatBytes;
  localparam int unsigned CountW = 8;
  localparam int unsigned ReqBeats = 8;
  localparam int unsigned ShareBeats = 16;

  logic running_q;
  logic [CountW-1:0] total_q;
  logic [CountW-1:0] beat_q;
  logic error_q;
  logic [1:0] resp_q;
  logic beat_fire;
  logic [CountW-1:0] total;
  logic issuing;
  logic [CountW-1:0] requested;
  logic [CountW-1:0] outstanding;
  logic finish;

  assign total = CountW'((start_k + KW'(8 * BeatBytes - 1)) >> (3 + BeatShift));
  assign beat_fire = dma_enc_in_valid && enc_dma_in_ready;
  assign enc_dma_in_ready = 1'b1;
  assign finish = running_q && !start && !issuing && (outstanding == '0);
  assign busy = running_q;

  // Requests of eight beats keep two in flight within the buffer share
  mct_rr_req_gen #(
      .BeatBytes  (BeatBytes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(ShareBeats),
      .CountW     (CountW)
  ) u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .first_addr  (start_addr),
      .first_beats (total),
      .second_addr ('0),
      .second_beats('0),
      .enable      (1'b1),
      .stop        (job_abort || error_q),
      .beat_done   (beat_fire),
      .req_valid   (enc_dma_in_req_valid),
      .req_ready   (dma_enc_in_req_ready),
      .req_addr    (enc_dma_in_req_addr),
      .req_beats   (enc_dma_in_req_beats),
      .issuing     (issuing),
      .requested   (requested),
      .outstanding (outstanding)
  );

  // Job progress and the first error response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      total_q <= '0;
      beat_q <= '0;
      error_q <= 1'b0;
      resp_q <= '0;
      done <= 1'b0;
      done_cut <= 1'b0;
      done_error <= 1'b0;
      done_resp <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running_q <= 1'b1;
        total_q <= total;
        beat_q <= '0;
        error_q <= 1'b0;
        resp_q <= '0;
      end else if (finish) begin
        running_q <= 1'b0;
        done <= 1'b1;
        done_cut <= (requested != total_q);
        done_error <= error_q;
        done_resp <= resp_q;
      end
      if (beat_fire) begin
        beat_q <= beat_q + 1'b1;
        if (dma_enc_in_resp != 2'b00 && !error_q) begin
          error_q <= 1'b1;
          resp_q  <= dma_enc_in_resp;
        end
      end
    end
  end

  // Bit stores
  logic store_q;
  logic [1:0][StoreBytes-1:0][7:0] bits_q;

  always_ff @(posedge clk) begin
    if (start) begin
      store_q <= start_store;
    end
  end

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < StoreBeats; beat++) begin
      if (beat_fire && (beat_q == CountW'(beat))) begin
        bits_q[store_q][beat*BeatBytes+:BeatBytes] <= dma_enc_in_data;
      end
    end
  end

  always_comb begin
    nat_byte = bits_q[read_store][nat_word];
    for (int bank = 0; bank < EncLanes; bank++) begin
      bank_bit[bank] = bits_q[read_store][bank_word[bank]][bank];
    end
  end

endmodule

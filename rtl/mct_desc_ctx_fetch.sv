// Head descriptor prefetch for every queue.
// A queue that wants its head gets one 64-byte read through the descriptor
// client, picked round-robin among the waiting queues. The DMA returns the
// beats in request order, so a small queue of queue indices tells us whose
// beats are arriving. The assembled descriptor waits here until validation
// takes it.
module mct_desc_ctx_fetch
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8,
    parameter int unsigned AxiDataW  = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic [NumQueues-1:0]               fetch_want,
    input  logic [NumQueues-1:0][   AddrW-1:0] regs_ctx_sq_base,
    input  logic [NumQueues-1:0][         3:0] regs_ctx_sq_size_log2,
    input  logic [NumQueues-1:0][RingIdxW-1:0] sq_head,
    output logic                               fetch_issue_valid,
    output logic [ QueueIdW-1:0]               fetch_issue_queue,

    output logic                 ctx_dma_desc_req_valid,
    input  logic                 dma_ctx_desc_req_ready,
    output logic [    AddrW-1:0] ctx_dma_desc_req_addr,
    output logic [DmaBeatsW-1:0] ctx_dma_desc_req_beats,
    input  logic                 dma_ctx_desc_valid,
    output logic                 ctx_dma_desc_ready,
    input  logic [ AxiDataW-1:0] dma_ctx_desc_data,
    input  logic                 dma_ctx_desc_last,
    input  logic [          1:0] dma_ctx_desc_resp,

    output logic                 fetched_valid,
    input  logic                 fetched_ready,
    output logic  [QueueIdW-1:0] fetched_queue,
    output desc_t                fetched_desc,
    output logic                 fetched_error
);

  localparam int unsigned DescBeats = DescW / AxiDataW;
  localparam int unsigned BeatIdxW = (DescBeats > 1) ? $clog2(DescBeats) : 1;
  localparam int unsigned OrderPtrW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned DescShift = $clog2(DescBytes);

  // Queue pick
  logic                pick_valid;
  logic [QueueIdW-1:0] pick_queue;
  logic [QueueIdW-1:0] priority_q;
  logic                request_free;
  logic                issue;

  always_comb begin
    int unsigned candidate;
    pick_valid = 1'b0;
    pick_queue = '0;
    for (int unsigned offset = NumQueues; offset > 0; offset--) begin
      candidate = int'(priority_q) + offset - 1;
      if (candidate >= NumQueues) candidate = candidate - NumQueues;
      if (fetch_want[candidate]) begin
        pick_valid = 1'b1;
        pick_queue = QueueIdW'(candidate);
      end
    end
  end

  assign request_free = !ctx_dma_desc_req_valid || dma_ctx_desc_req_ready;
  assign issue = request_free && pick_valid;
  assign fetch_issue_valid = issue;
  assign fetch_issue_queue = pick_queue;

  // Ring slot address of every queue, so only a mux follows the pick
  logic [NumQueues-1:0][AddrW-1:0] queue_addr;
  logic [    AddrW-1:0]            pick_addr;

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_addr
    logic [RingIdxW-1:0] slot_mask;
    assign slot_mask = (RingIdxW'(1) << regs_ctx_sq_size_log2[queue_index]) - RingIdxW'(1);
    assign queue_addr[queue_index] = regs_ctx_sq_base[queue_index] +
        (AddrW'(sq_head[queue_index] & slot_mask) << DescShift);
  end

  always_comb begin
    pick_addr = '0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (pick_queue == QueueIdW'(queue_index)) pick_addr = queue_addr[queue_index];
    end
  end

  // Request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_dma_desc_req_valid <= 1'b0;
      priority_q <= '0;
    end else begin
      if (request_free) begin
        ctx_dma_desc_req_valid <= pick_valid;
      end
      if (issue) begin
        priority_q <= (int'(pick_queue) == NumQueues - 1) ? '0 : pick_queue + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ctx_dma_desc_req_addr <= pick_addr;
    end
  end

  assign ctx_dma_desc_req_beats = DmaBeatsW'(DescBeats);

  // Order of outstanding reads
  logic [QueueIdW-1:0] order_q[NumQueues];
  logic [OrderPtrW-1:0] order_wr_q;
  logic [OrderPtrW-1:0] order_rd_q;
  logic beat;
  logic beat_last;

  assign ctx_dma_desc_ready = !fetched_valid;
  assign beat = dma_ctx_desc_valid && ctx_dma_desc_ready;
  assign beat_last = beat && dma_ctx_desc_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (issue) begin
        order_wr_q <= (int'(order_wr_q) == NumQueues - 1) ? '0 : order_wr_q + 1'b1;
      end
      if (beat_last) begin
        order_rd_q <= (int'(order_rd_q) == NumQueues - 1) ? '0 : order_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      order_q[order_wr_q] <= pick_queue;
    end
  end

  // Beat assembly
  logic [BeatIdxW-1:0] beat_idx_q;
  logic                error_q;
  logic [   DescW-1:0] assembly_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx_q <= '0;
      error_q <= 1'b0;
      fetched_valid <= 1'b0;
    end else begin
      if (beat) begin
        beat_idx_q <= beat_last ? '0 : beat_idx_q + 1'b1;
        error_q <= beat_last ? 1'b0 : error_q || (dma_ctx_desc_resp != 2'b00);
      end
      if (beat_last) begin
        fetched_valid <= 1'b1;
      end else if (fetched_ready) begin
        fetched_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      assembly_q[int'(beat_idx_q)*AxiDataW+:AxiDataW] <= dma_ctx_desc_data;
    end
    if (beat_last) begin
      fetched_queue <= order_q[order_rd_q];
      fetched_error <= error_q || (dma_ctx_desc_resp != 2'b00);
    end
  end

  assign fetched_desc = desc_t'(assembly_q);

endmodule

// Register file and queue manager. APB accesses complete with one wait
// state: the first access cycle decodes, checks and writes, and the response
// is registered for the second. Queues that hold an eligible head, and
// flushing queues with descriptors left, are picked by weighted round-robin.
// Each acceptance reserves a completion slot, and completion records go back
// to memory through the completion DMA client. This module only wires its
// units together. The APB decode, response, status and eligibility flops sit
// in mct_regs_apb.
module mct_regs_queues
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso   = 16,
    parameter  int unsigned NumQueues = 8,
    parameter  int unsigned AxiDataW  = 256,
    localparam int unsigned BlocksW   = $clog2(pack_segments(NumSiso) + 1),
    localparam int unsigned EnginesW  = $clog2(NumSiso + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // Context unit
    output logic        [   NumQueues-1:0]               regs_ctx_enable,
    output logic        [   NumQueues-1:0][   AddrW-1:0] regs_ctx_sq_base,
    output logic        [   NumQueues-1:0][         3:0] regs_ctx_sq_size_log2,
    output logic        [   NumQueues-1:0][RingIdxW-1:0] regs_ctx_sq_tail,
    output logic        [   NumQueues-1:0]               regs_ctx_sq_clear,
    input  logic        [   NumQueues-1:0][RingIdxW-1:0] ctx_regs_sq_head,
    input  logic        [   NumQueues-1:0]               ctx_regs_head_valid,
    input  head_class_e [   NumQueues-1:0]               ctx_regs_head_class,
    input  logic        [   NumQueues-1:0]               ctx_regs_fetch_busy,
    input  logic                                         ctx_regs_room_decode,
    input  logic                                         ctx_regs_room_encode,
    output logic                                         regs_ctx_accept_valid,
    output logic        [    QueueIdW-1:0]               regs_ctx_accept_queue,
    output logic                                         regs_ctx_accept_flush,
    output logic        [   NumQueues-1:0]               regs_ctx_abort,
    output logic        [   NumQueues-1:0]               regs_ctx_flush,
    input  logic                                         ctx_regs_cpl_valid,
    output logic                                         ctx_regs_cpl_ready,
    input  logic        [    QueueIdW-1:0]               ctx_regs_cpl_queue,
    input  cpl_t                                         ctx_regs_cpl,
    input  code_e                                        ctx_regs_cpl_code,
    input  logic                                         ctx_regs_idle,
    output logic        [        CrcW-1:0]               regs_ctx_crc_poly1,
    output logic        [        CrcW-1:0]               regs_ctx_crc_poly2,
    output logic        [SubblockCols-1:0][         4:0] regs_ctx_colperm,

    // Decoder and DMA status
    output logic [ NumSiso-1:0] regs_dec_fence_mask,
    input  logic [ NumSiso-1:0] dec_regs_fence_ack,
    input  logic                dec_regs_perf_busy,
    input  logic                dec_regs_perf_block,
    input  logic                dec_regs_perf_idle_ready,
    input  logic                dec_regs_perf_idle_not_ready,
    input  logic                dec_regs_perf_drain_wait,
    input  logic [ BlocksW-1:0] dec_regs_perf_blocks,
    input  logic [EnginesW-1:0] dec_regs_perf_engines,
    input  logic                dma_regs_idle,

    // Completion write client
    output logic                  regs_dma_cpl_req_valid,
    input  logic                  dma_regs_cpl_req_ready,
    output logic [     AddrW-1:0] regs_dma_cpl_req_addr,
    output logic [ DmaBeatsW-1:0] regs_dma_cpl_req_beats,
    output logic                  regs_dma_cpl_valid,
    input  logic                  dma_regs_cpl_ready,
    output logic [  AxiDataW-1:0] regs_dma_cpl_data,
    output logic [AxiDataW/8-1:0] regs_dma_cpl_strb,
    output logic                  regs_dma_cpl_last,
    input  logic                  dma_regs_cpl_rsp_valid,
    input  logic [           1:0] dma_regs_cpl_rsp_resp,

    output logic irq
);

  localparam int unsigned IrqErrorBit = 16;
  localparam int unsigned IrqW = IrqErrorBit + 1;
  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  // APB decode
  logic                                access;
  logic                                write;
  logic  [     IrqW-1:0]               write_bits;
  logic                                tables_write;
  logic                                queue_hit;
  logic  [QueueSelW-1:0]               queue_sel;
  logic  [          5:0]               queue_offset;
  logic  [NumQueues-1:0]               queue_onehot;
  logic  [QueueSelW-1:0]               stats_sel;
  logic  [          3:0]               stats_word;
  logic  [NumQueues-1:0]               stats_snapshot;
  logic  [NumQueues-1:0]               stats_clear;
  logic  [         31:0]               stats_data;

  // Global state
  logic                                tables_hit;
  logic                                tables_error;
  logic  [         31:0]               tables_data;
  logic                                perf_clear;
  logic  [         31:0]               perf_cycles;
  logic  [         31:0]               perf_busy;
  logic  [         31:0]               perf_blocks;
  logic  [         31:0]               perf_idle_ready;
  logic  [         31:0]               perf_idle_not_ready;
  logic  [         31:0]               perf_idle_max;
  logic  [         31:0]               perf_engine_busy;
  logic  [         31:0]               perf_running_max;
  logic  [         31:0]               perf_drain_wait;

  // Queue state
  logic  [NumQueues-1:0]               enable;
  logic  [NumQueues-1:0][         3:0] weight;
  logic  [NumQueues-1:0]               pause;
  logic  [NumQueues-1:0]               resume_pending;
  logic  [NumQueues-1:0]               flush_busy;
  logic  [NumQueues-1:0]               flush_ready;
  logic  [NumQueues-1:0][         3:0] sq_size;
  logic  [NumQueues-1:0][RingIdxW-1:0] sq_tail;
  logic  [NumQueues-1:0][   AddrW-1:0] cq_base;
  logic  [NumQueues-1:0][         3:0] cq_size;
  logic  [NumQueues-1:0][RingIdxW-1:0] cq_tail;
  logic  [NumQueues-1:0][RingIdxW-1:0] cq_head;
  logic  [NumQueues-1:0][RingIdxW-1:0] cq_reserve;
  logic  [NumQueues-1:0][RingIdxW-1:0] cq_write;
  logic  [NumQueues-1:0][         7:0] coalesce_count;
  logic  [NumQueues-1:0][        15:0] coalesce_timer;
  logic                                ring_error;
  logic  [         31:0]               ring_data;

  // Queue status and checks
  logic  [NumQueues-1:0]               slot_free;
  logic  [NumQueues-1:0]               slots_written;
  logic  [NumQueues-1:0]               cmd_write;
  logic  [NumQueues-1:0]               pause_write;
  logic  [NumQueues-1:0]               error_pause;
  logic  [NumQueues-1:0]               tail_access;
  logic  [NumQueues-1:0]               flush_access;
  logic  [NumQueues-1:0]               arbiter_eligible;

  // Acceptance and completions
  logic                                accept_valid;
  logic  [ QueueIdW-1:0]               accept_queue;
  logic                                accept_flush;
  logic                                take_valid;
  logic  [ QueueIdW-1:0]               take_queue;
  logic                                done_valid;
  logic  [ QueueIdW-1:0]               done_queue;
  logic                                done_ok;
  logic                                done_written;
  logic                                done_bad_status;
  cpl_t                                done_record;
  code_e                               done_code;
  logic                                cpl_idle;
  logic  [NumQueues-1:0]               coalesce_raise;

  // APB decode, response, status and eligibility
  mct_regs_apb #(
      .NumSiso  (NumSiso),
      .NumQueues(NumQueues),
      .AxiDataW (AxiDataW)
  ) u_apb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .pready              (pready),
      .prdata              (prdata),
      .pslverr             (pslverr),
      .access              (access),
      .write               (write),
      .write_bits          (write_bits),
      .tables_write        (tables_write),
      .perf_clear          (perf_clear),
      .queue_hit           (queue_hit),
      .queue_onehot        (queue_onehot),
      .queue_sel           (queue_sel),
      .queue_offset        (queue_offset),
      .stats_sel           (stats_sel),
      .stats_word          (stats_word),
      .stats_snapshot      (stats_snapshot),
      .stats_clear         (stats_clear),
      .tables_hit          (tables_hit),
      .tables_error        (tables_error),
      .tables_data         (tables_data),
      .perf_cycles         (perf_cycles),
      .perf_busy           (perf_busy),
      .perf_blocks         (perf_blocks),
      .perf_idle_ready     (perf_idle_ready),
      .perf_idle_not_ready (perf_idle_not_ready),
      .perf_idle_max       (perf_idle_max),
      .perf_engine_busy    (perf_engine_busy),
      .perf_running_max    (perf_running_max),
      .perf_drain_wait     (perf_drain_wait),
      .ring_error          (ring_error),
      .ring_data           (ring_data),
      .stats_data          (stats_data),
      .ctx_regs_idle       (ctx_regs_idle),
      .dma_regs_idle       (dma_regs_idle),
      .cpl_idle            (cpl_idle),
      .done_valid          (done_valid),
      .done_queue          (done_queue),
      .done_ok             (done_ok),
      .done_written        (done_written),
      .error_pause         (error_pause),
      .coalesce_raise      (coalesce_raise),
      .irq                 (irq),
      .ctx_regs_head_valid (ctx_regs_head_valid),
      .ctx_regs_head_class (ctx_regs_head_class),
      .ctx_regs_room_decode(ctx_regs_room_decode),
      .ctx_regs_room_encode(ctx_regs_room_encode),
      .slot_free           (slot_free),
      .enable              (enable),
      .pause               (pause),
      .flush_busy          (flush_busy),
      .flush_access        (flush_access),
      .flush_ready         (flush_ready),
      .arbiter_eligible    (arbiter_eligible),
      .accept_valid        (accept_valid),
      .accept_queue        (accept_queue),
      .accept_flush        (accept_flush)
  );

  // Tables and fences
  mct_regs_tables #(
      .NumSiso(NumSiso)
  ) u_tables (
      .clk                (clk),
      .rst_n              (rst_n),
      .word               (paddr[7:2]),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .write              (tables_write),
      .hit                (tables_hit),
      .error              (tables_error),
      .read_data          (tables_data),
      .regs_ctx_crc_poly1 (regs_ctx_crc_poly1),
      .regs_ctx_crc_poly2 (regs_ctx_crc_poly2),
      .regs_ctx_colperm   (regs_ctx_colperm),
      .regs_dec_fence_mask(regs_dec_fence_mask),
      .dec_regs_fence_ack (dec_regs_fence_ack)
  );

  // Performance counters
  mct_regs_perf #(
      .NumSiso(NumSiso)
  ) u_perf (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .clear                       (perf_clear),
      .dec_regs_perf_busy          (dec_regs_perf_busy),
      .dec_regs_perf_block         (dec_regs_perf_block),
      .dec_regs_perf_idle_ready    (dec_regs_perf_idle_ready),
      .dec_regs_perf_idle_not_ready(dec_regs_perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (dec_regs_perf_drain_wait),
      .dec_regs_perf_blocks        (dec_regs_perf_blocks),
      .dec_regs_perf_engines       (dec_regs_perf_engines),
      .perf_cycles                 (perf_cycles),
      .perf_busy                   (perf_busy),
      .perf_blocks                 (perf_blocks),
      .perf_idle_ready             (perf_idle_ready),
      .perf_idle_not_ready         (perf_idle_not_ready),
      .perf_idle_max               (perf_idle_max),
      .perf_engine_busy            (perf_engine_busy),
      .perf_running_max            (perf_running_max),
      .perf_drain_wait             (perf_drain_wait)
  );

  // Queue registers and ring indices
  mct_regs_ring #(
      .NumQueues(NumQueues)
  ) u_ring (
      .clk                (clk),
      .rst_n              (rst_n),
      .access             (access),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .queue_onehot       (queue_onehot),
      .queue_sel          (QueueIdW'(queue_sel)),
      .queue_offset       (queue_offset),
      .write              (write),
      .error              (ring_error),
      .read_data          (ring_data),
      .cmd_write          (cmd_write),
      .pause_write        (pause_write),
      .tail_access        (tail_access),
      .flush_access       (flush_access),
      .pause              (pause),
      .resume_pending     (resume_pending),
      .flush_busy         (flush_busy),
      .ctx_regs_sq_head   (ctx_regs_sq_head),
      .ctx_regs_head_valid(ctx_regs_head_valid),
      .ctx_regs_fetch_busy(ctx_regs_fetch_busy),
      .accept_valid       (accept_valid),
      .accept_queue       (accept_queue),
      .take_valid         (take_valid),
      .take_queue         (take_queue),
      .done_valid         (done_valid),
      .done_queue         (done_queue),
      .done_ok            (done_ok),
      .done_bad_status    (done_bad_status),
      .enable             (enable),
      .weight             (weight),
      .sq_base            (regs_ctx_sq_base),
      .sq_size            (sq_size),
      .sq_tail            (sq_tail),
      .sq_clear           (regs_ctx_sq_clear),
      .cq_base            (cq_base),
      .cq_size            (cq_size),
      .cq_tail            (cq_tail),
      .cq_head            (cq_head),
      .cq_reserve         (cq_reserve),
      .cq_write           (cq_write),
      .coalesce_count     (coalesce_count),
      .coalesce_timer     (coalesce_timer),
      .slot_free          (slot_free),
      .slots_written      (slots_written)
  );

  // Commands, pause and flush
  mct_regs_flush #(
      .NumQueues(NumQueues)
  ) u_flush (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_write          (cmd_write),
      .cmd_flush          (write_bits[0]),
      .cmd_abort          (write_bits[1]),
      .pause_write        (pause_write),
      .pause_value        (pwdata[1]),
      .error_pause        (error_pause),
      .tail_access        (tail_access),
      .sq_tail            (sq_tail),
      .ctx_regs_sq_head   (ctx_regs_sq_head),
      .ctx_regs_fetch_busy(ctx_regs_fetch_busy),
      .slot_free          (slot_free),
      .slots_written      (slots_written),
      .pause              (pause),
      .resume_pending     (resume_pending),
      .flush_busy         (flush_busy),
      .flush_ready        (flush_ready),
      .regs_ctx_abort     (regs_ctx_abort)
  );

  // Arbitration
  mct_regs_wrr #(
      .NumQueues(NumQueues)
  ) u_wrr (
      .clk         (clk),
      .rst_n       (rst_n),
      .eligible    (arbiter_eligible),
      .weight      (weight),
      .accept_valid(accept_valid),
      .accept_queue(accept_queue)
  );

  assign regs_ctx_accept_valid = accept_valid;
  assign regs_ctx_accept_queue = accept_queue;
  assign regs_ctx_accept_flush = accept_flush;
  assign regs_ctx_flush = flush_busy;
  assign regs_ctx_enable = enable;
  assign regs_ctx_sq_size_log2 = sq_size;
  assign regs_ctx_sq_tail = sq_tail;

  // Per-queue statistics of written completions
  mct_regs_stats #(
      .NumQueues(NumQueues)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .done_valid (done_written),
      .done_queue (done_queue),
      .done_record(done_record),
      .done_code  (done_code),
      .snapshot   (stats_snapshot),
      .clear      (stats_clear),
      .read_queue (QueueIdW'(stats_sel)),
      .read_word  (stats_word),
      .read_data  (stats_data)
  );

  // Completion writes
  mct_regs_cpl #(
      .NumQueues(NumQueues),
      .AxiDataW (AxiDataW)
  ) u_cpl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx_regs_cpl_valid    (ctx_regs_cpl_valid),
      .ctx_regs_cpl_ready    (ctx_regs_cpl_ready),
      .ctx_regs_cpl_queue    (ctx_regs_cpl_queue),
      .ctx_regs_cpl          (ctx_regs_cpl),
      .ctx_regs_cpl_code     (ctx_regs_cpl_code),
      .cq_base               (cq_base),
      .cq_size_log2          (cq_size),
      .cq_write_index        (cq_write),
      .take_valid            (take_valid),
      .take_queue            (take_queue),
      .regs_dma_cpl_req_valid(regs_dma_cpl_req_valid),
      .dma_regs_cpl_req_ready(dma_regs_cpl_req_ready),
      .regs_dma_cpl_req_addr (regs_dma_cpl_req_addr),
      .regs_dma_cpl_req_beats(regs_dma_cpl_req_beats),
      .regs_dma_cpl_valid    (regs_dma_cpl_valid),
      .dma_regs_cpl_ready    (dma_regs_cpl_ready),
      .regs_dma_cpl_data     (regs_dma_cpl_data),
      .regs_dma_cpl_strb     (regs_dma_cpl_strb),
      .regs_dma_cpl_last     (regs_dma_cpl_last),
      .dma_regs_cpl_rsp_valid(dma_regs_cpl_rsp_valid),
      .dma_regs_cpl_rsp_resp (dma_regs_cpl_rsp_resp),
      .done_valid            (done_valid),
      .done_queue            (done_queue),
      .done_ok               (done_ok),
      .done_bad_status       (done_bad_status),
      .done_record           (done_record),
      .done_code             (done_code),
      .idle                  (cpl_idle)
  );

  // Interrupt coalescing counts only records that reached memory
  mct_regs_irq #(
      .NumQueues(NumQueues)
  ) u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .done_valid     (done_written),
      .done_queue     (done_queue),
      .count_threshold(coalesce_count),
      .timer_units    (coalesce_timer),
      .raise          (coalesce_raise)
  );

endmodule

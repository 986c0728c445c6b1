// Register file and queue manager. APB accesses complete with one wait
// state: the first access cycle decodes, checks and writes, and the response
// is registered for the second. Queues that hold an eligible head, and
// flushing queues with descriptors left, are picked by weighted round-robin.
// Each acceptance reserves a completion slot, and completion records go back
// to memory through the completion DMA client.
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

  // Global register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrBuild = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrError = 12'h010;
  localparam logic [11:0] AddrIrqStatus = 12'h014;
  localparam logic [11:0] AddrIrqEnable = 12'h018;
  localparam logic [11:0] AddrPerfCtrl = 12'h0C0;
  localparam logic [11:0] AddrPerfCycles = 12'h0C4;
  localparam logic [11:0] AddrPerfBusy = 12'h0C8;
  localparam logic [11:0] AddrPerfBlocks = 12'h0CC;
  localparam logic [11:0] AddrPerfIdleReady = 12'h0D0;
  localparam logic [11:0] AddrPerfIdleNotReady = 12'h0D4;
  localparam logic [11:0] AddrPerfIdleMax = 12'h0D8;
  localparam logic [11:0] AddrPerfEngineBusy = 12'h0DC;
  localparam logic [11:0] AddrPerfRunningMax = 12'h0E0;
  localparam logic [11:0] AddrPerfDrainWait = 12'h0E4;

  localparam logic [31:0] IdValue = 32'h4D43_5444;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] BuildValue = {16'(AxiDataW), 8'(NumQueues), 8'(NumSiso)};
  localparam int unsigned QueueBlock = 4;
  localparam int unsigned StatsBlock = 16;
  localparam logic [3:0] StatsLastWord = 4'd11;
  localparam int unsigned IrqErrorBit = 16;
  localparam int unsigned IrqW = IrqErrorBit + 1;
  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  // APB decode
  logic                                      access;
  logic                                      write;
  logic        [     IrqW-1:0]               write_mask;
  logic        [     IrqW-1:0]               write_bits;
  logic                                      global_hit;
  logic        [          5:0]               block;
  logic                                      queue_hit;
  logic        [QueueSelW-1:0]               queue_sel;
  logic        [          5:0]               queue_offset;
  logic        [NumQueues-1:0]               queue_onehot;
  logic                                      stats_hit;
  logic        [QueueSelW-1:0]               stats_sel;
  logic        [NumQueues-1:0]               stats_onehot;
  logic        [          3:0]               stats_word;
  logic        [         31:0]               stats_data;
  logic                                      stats_ctrl_write;
  logic        [         31:0]               read_data;
  logic                                      error;
  logic                                      pready_q;
  logic        [         31:0]               prdata_q;
  logic                                      pslverr_q;

  // Global state
  logic                                      quiescent_q;
  logic                                      error_flag_q;
  logic        [ QueueIdW-1:0]               error_queue_q;
  logic        [     IrqW-1:0]               irq_status_q;
  logic        [     IrqW-1:0]               irq_enable_q;
  logic        [     IrqW-1:0]               irq_valid_bits;
  logic                                      irq_q;
  logic                                      tables_hit;
  logic                                      tables_error;
  logic        [         31:0]               tables_data;
  logic                                      error_clear;
  logic                                      irq_clear;
  logic                                      perf_clear;
  logic        [         31:0]               perf_cycles;
  logic        [         31:0]               perf_busy;
  logic        [         31:0]               perf_blocks;
  logic        [         31:0]               perf_idle_ready;
  logic        [         31:0]               perf_idle_not_ready;
  logic        [         31:0]               perf_idle_max;
  logic        [         31:0]               perf_engine_busy;
  logic        [         31:0]               perf_running_max;
  logic        [         31:0]               perf_drain_wait;

  // Queue state
  logic        [NumQueues-1:0]               enable;
  logic        [NumQueues-1:0][         3:0] weight;
  logic        [NumQueues-1:0]               pause;
  logic        [NumQueues-1:0]               resume_pending;
  logic        [NumQueues-1:0]               flush_busy;
  logic        [NumQueues-1:0]               flush_ready;
  logic        [NumQueues-1:0][         3:0] sq_size;
  logic        [NumQueues-1:0][RingIdxW-1:0] sq_tail;
  logic        [NumQueues-1:0][   AddrW-1:0] cq_base;
  logic        [NumQueues-1:0][         3:0] cq_size;
  logic        [NumQueues-1:0][RingIdxW-1:0] cq_tail;
  logic        [NumQueues-1:0][RingIdxW-1:0] cq_head;
  logic        [NumQueues-1:0][RingIdxW-1:0] cq_reserve;
  logic        [NumQueues-1:0][RingIdxW-1:0] cq_write;
  logic        [NumQueues-1:0][         7:0] coalesce_count;
  logic        [NumQueues-1:0][        15:0] coalesce_timer;
  logic                                      ring_error;
  logic        [         31:0]               ring_data;

  // Queue status and checks
  logic        [NumQueues-1:0]               head_valid_q;
  head_class_e [NumQueues-1:0]               head_class_q;
  logic                                      room_decode_q;
  logic                                      room_encode_q;
  logic        [NumQueues-1:0]               eligible_q;
  logic        [NumQueues-1:0]               eligible_now;
  logic        [NumQueues-1:0]               slot_free;
  logic        [NumQueues-1:0]               slots_written;
  logic        [NumQueues-1:0]               class_room;
  logic        [NumQueues-1:0]               cmd_write;
  logic        [NumQueues-1:0]               pause_write;
  logic        [NumQueues-1:0]               error_pause;
  logic        [NumQueues-1:0]               tail_access;
  logic        [NumQueues-1:0]               flush_access;
  logic        [NumQueues-1:0]               arbiter_eligible;

  // Acceptance and completions
  logic                                      accept_valid;
  logic        [ QueueIdW-1:0]               accept_queue;
  logic                                      accept_flush;
  logic                                      take_valid;
  logic        [ QueueIdW-1:0]               take_queue;
  logic                                      done_valid;
  logic        [ QueueIdW-1:0]               done_queue;
  logic                                      done_ok;
  logic                                      done_bad_status;
  cpl_t                                      done_record;
  code_e                                     done_code;
  logic                                      cpl_idle;
  logic        [NumQueues-1:0]               coalesce_raise;
  logic                                      cpl_error;

  // Access decode
  assign access = psel && penable && !pready_q;
  assign write_mask = IrqW'({{8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}});
  assign write_bits = pwdata[IrqW-1:0] & write_mask;
  assign global_hit = (paddr[11:8] == 4'h0);
  assign block = paddr[11:6];
  assign queue_hit = (block >= 6'(QueueBlock)) && (block < 6'(QueueBlock + NumQueues));
  assign queue_sel = queue_hit ? QueueSelW'(block - 6'(QueueBlock)) : '0;
  assign queue_offset = {paddr[5:2], 2'b00};

  assign stats_hit = (block >= 6'(StatsBlock)) && (block < 6'(StatsBlock + NumQueues));
  assign stats_sel = stats_hit ? QueueSelW'(block - 6'(StatsBlock)) : '0;
  assign stats_word = paddr[5:2];

  always_comb begin
    queue_onehot = '0;
    stats_onehot = '0;
    if (queue_hit) begin
      queue_onehot[queue_sel] = 1'b1;
    end
    if (stats_hit) begin
      stats_onehot[stats_sel] = 1'b1;
    end
  end

  for (genvar q = 0; q < IrqW; q++) begin : g_irq_bits
    assign irq_valid_bits[q] = (q < NumQueues) || (q == IrqErrorBit);
  end

  // Read data and access errors
  always_comb begin
    read_data = '0;
    error = 1'b0;
    if (global_hit) begin
      case ({
        paddr[7:2], 2'b00
      })
        AddrId[7:0]: begin
          read_data = IdValue;
          error = pwrite;
        end
        AddrVersion[7:0]: begin
          read_data = VersionValue;
          error = pwrite;
        end
        AddrBuild[7:0]: begin
          read_data = BuildValue;
          error = pwrite;
        end
        AddrStatus[7:0]: begin
          read_data = {30'b0, error_flag_q, quiescent_q};
          error = pwrite;
        end
        AddrError[7:0]: read_data = {16'b0, 8'(error_queue_q), 7'b0, error_flag_q};
        AddrIrqStatus[7:0]: read_data = 32'(irq_status_q);
        AddrIrqEnable[7:0]: read_data = 32'(irq_enable_q);
        AddrPerfCtrl[7:0]: ;
        AddrPerfCycles[7:0]: begin
          read_data = perf_cycles;
          error = pwrite;
        end
        AddrPerfBusy[7:0]: begin
          read_data = perf_busy;
          error = pwrite;
        end
        AddrPerfBlocks[7:0]: begin
          read_data = perf_blocks;
          error = pwrite;
        end
        AddrPerfIdleReady[7:0]: begin
          read_data = perf_idle_ready;
          error = pwrite;
        end
        AddrPerfIdleNotReady[7:0]: begin
          read_data = perf_idle_not_ready;
          error = pwrite;
        end
        AddrPerfIdleMax[7:0]: begin
          read_data = perf_idle_max;
          error = pwrite;
        end
        AddrPerfEngineBusy[7:0]: begin
          read_data = perf_engine_busy;
          error = pwrite;
        end
        AddrPerfRunningMax[7:0]: begin
          read_data = perf_running_max;
          error = pwrite;
        end
        AddrPerfDrainWait[7:0]: begin
          read_data = perf_drain_wait;
          error = pwrite;
        end
        default: begin
          read_data = tables_data;
          error = !tables_hit || tables_error;
        end
      endcase
    end else if (queue_hit) begin
      read_data = ring_data;
      error = ring_error;
    end else if (stats_hit) begin
      // QSTAT_CTRL is write-only, the counters read-only
      if (stats_word == '0) begin
        read_data = '0;
      end else begin
        read_data = stats_data;
        error = pwrite || (stats_word > StatsLastWord);
      end
    end else begin
      error = 1'b1;
    end
  end

  assign write = access && pwrite && !error;

  // QSTAT_CTRL is never refused, so its strobe skips the error decode
  assign stats_ctrl_write = access && pwrite && stats_hit && (stats_word == '0);

  // APB response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      if (access) begin
        prdata_q <= pwrite ? '0 : read_data;
      end
    end
  end

  assign pready  = pready_q;
  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiescent_q  <= 1'b1;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      quiescent_q <= ctx_regs_idle && dma_regs_idle && cpl_idle;
      irq_q       <= |(irq_status_q & irq_enable_q);
      if (write && global_hit && (paddr[7:2] == AddrIrqEnable[7:2])) begin
        irq_enable_q <= ((irq_enable_q & ~write_mask) | write_bits) & irq_valid_bits;
      end
    end
  end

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
      .write              (write && global_hit),
      .hit                (tables_hit),
      .error              (tables_error),
      .read_data          (tables_data),
      .regs_ctx_crc_poly1 (regs_ctx_crc_poly1),
      .regs_ctx_crc_poly2 (regs_ctx_crc_poly2),
      .regs_ctx_colperm   (regs_ctx_colperm),
      .regs_dec_fence_mask(regs_dec_fence_mask),
      .dec_regs_fence_ack (dec_regs_fence_ack)
  );

  // Error and interrupt status; a new event wins over a clear in the same cycle
  assign error_clear = write && global_hit && (paddr[7:2] == AddrError[7:2]) && write_bits[0];
  assign irq_clear   = write && global_hit && (paddr[7:2] == AddrIrqStatus[7:2]);
  assign perf_clear  = write && global_hit && (paddr[7:2] == AddrPerfCtrl[7:2]) && write_bits[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_flag_q  <= 1'b0;
      error_queue_q <= '0;
      irq_status_q  <= '0;
    end else begin
      if (cpl_error && (!error_flag_q || error_clear)) begin
        error_flag_q  <= 1'b1;
        error_queue_q <= done_queue;
      end else if (error_clear) begin
        error_flag_q  <= 1'b0;
        error_queue_q <= '0;
      end
      irq_status_q <= (irq_status_q & ~(irq_clear ? write_bits : '0)) | IrqW'(coalesce_raise) |
          (IrqW'(cpl_error) << IrqErrorBit);
    end
  end

  assign cpl_error = done_valid && !done_ok;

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

  for (genvar q = 0; q < NumQueues; q++) begin : g_error_pause
    assign error_pause[q] = cpl_error && (done_queue == QueueIdW'(q));
  end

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

  // Eligibility from registered context state; HEAD_ERROR needs no pipeline room
  for (genvar q = 0; q < NumQueues; q++) begin : g_eligible
    assign class_room[q] = (head_class_q[q] == HEAD_ERROR) ||
        ((head_class_q[q] == HEAD_DECODE) && room_decode_q) ||
        ((head_class_q[q] == HEAD_ENCODE) && room_encode_q);
    assign eligible_now[q] = head_valid_q[q] && slot_free[q] && class_room[q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= '0;
      head_class_q  <= {NumQueues{HEAD_ERROR}};
      room_decode_q <= 1'b0;
      room_encode_q <= 1'b0;
      eligible_q    <= '0;
    end else begin
      head_valid_q  <= ctx_regs_head_valid;
      head_class_q  <= ctx_regs_head_class;
      room_decode_q <= ctx_regs_room_decode;
      room_encode_q <= ctx_regs_room_encode;
      eligible_q    <= eligible_now;
    end
  end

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

  // Arbitration; enable and pause are applied live so a pause write stops the
  // queue at once. A flushing queue competes with its flush acceptances only.
  assign arbiter_eligible = (eligible_q & enable & ~pause & ~flush_busy & ~flush_access) |
      flush_ready;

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

  // A flush starts and ends only with no grant of its queue under way, so the
  // flush state at the grant marks it
  assign accept_flush = accept_valid && flush_busy[accept_queue[QueueSelW-1:0]];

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
      .done_valid (done_valid && done_ok),
      .done_queue (done_queue),
      .done_record(done_record),
      .done_code  (done_code),
      .snapshot   (stats_onehot & {NumQueues{stats_ctrl_write && write_bits[0]}}),
      .clear      (stats_onehot & {NumQueues{stats_ctrl_write && write_bits[1]}}),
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
      .done_valid     (done_valid && done_ok),
      .done_queue     (done_queue),
      .count_threshold(coalesce_count),
      .timer_units    (coalesce_timer),
      .raise          (coalesce_raise)
  );

  assign irq = irq_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT carries nothing we act on, and addresses are word aligned
  logic unused_apb;
  assign unused_apb = ^{pprot, paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

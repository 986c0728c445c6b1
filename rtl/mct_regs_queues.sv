// Register file and queue manager. APB accesses complete with one wait
// state: the first access cycle decodes, checks and writes, and the response
// is registered for the second. Queues that hold an eligible head are picked
// by weighted round-robin, each acceptance reserves a completion slot, and
// completion records go back to memory through the completion DMA client.
module mct_regs_queues
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso   = 16,
    parameter int unsigned NumQueues = 8,
    parameter int unsigned AxiDataW  = 256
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
    input  logic                                         ctx_regs_idle,
    output logic        [        CrcW-1:0]               regs_ctx_crc_poly1,
    output logic        [        CrcW-1:0]               regs_ctx_crc_poly2,
    output logic        [SubblockCols-1:0][         4:0] regs_ctx_colperm,

    // Decoder and DMA status
    output logic [NumSiso-1:0] regs_dec_fence_mask,
    input  logic [NumSiso-1:0] dec_regs_fence_ack,
    input  logic               dec_regs_perf_busy,
    input  logic               dec_regs_perf_block,
    input  logic               dec_regs_perf_idle_ready,
    input  logic               dec_regs_perf_idle_not_ready,
    input  logic               dma_regs_idle,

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
  localparam logic [11:0] AddrCrcPoly1 = 12'h020;
  localparam logic [11:0] AddrCrcPoly2 = 12'h024;
  localparam logic [11:0] AddrApply = 12'h028;
  localparam logic [11:0] AddrColPerm = 12'h040;
  localparam logic [11:0] AddrLiveCrcPoly1 = 12'h060;
  localparam logic [11:0] AddrLiveCrcPoly2 = 12'h064;
  localparam logic [11:0] AddrLiveColPerm = 12'h080;
  localparam logic [11:0] AddrFenceSet = 12'h0A0;
  localparam logic [11:0] AddrFenceClear = 12'h0A4;
  localparam logic [11:0] AddrFenceMask = 12'h0A8;
  localparam logic [11:0] AddrFenceAck = 12'h0AC;
  localparam logic [11:0] AddrPerfCtrl = 12'h0C0;
  localparam logic [11:0] AddrPerfCycles = 12'h0C4;
  localparam logic [11:0] AddrPerfBusy = 12'h0C8;
  localparam logic [11:0] AddrPerfBlocks = 12'h0CC;
  localparam logic [11:0] AddrPerfIdleReady = 12'h0D0;
  localparam logic [11:0] AddrPerfIdleNotReady = 12'h0D4;

  // Queue register offsets
  localparam logic [5:0] OffQCtrl = 6'h00;
  localparam logic [5:0] OffQCmd = 6'h04;
  localparam logic [5:0] OffQStatus = 6'h08;
  localparam logic [5:0] OffSqBaseLo = 6'h0C;
  localparam logic [5:0] OffSqBaseHi = 6'h10;
  localparam logic [5:0] OffSqSize = 6'h14;
  localparam logic [5:0] OffSqTail = 6'h18;
  localparam logic [5:0] OffSqHead = 6'h1C;
  localparam logic [5:0] OffCqBaseLo = 6'h20;
  localparam logic [5:0] OffCqBaseHi = 6'h24;
  localparam logic [5:0] OffCqSize = 6'h28;
  localparam logic [5:0] OffCqTail = 6'h2C;
  localparam logic [5:0] OffCqHead = 6'h30;
  localparam logic [5:0] OffIrqCoalesce = 6'h34;
  localparam logic [5:0] OffStatDone = 6'h38;
  localparam logic [5:0] OffStatError = 6'h3C;

  localparam logic [31:0] IdValue = 32'h4D43_5444;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] BuildValue = {16'(AxiDataW), 8'(NumQueues), 8'(NumSiso)};
  localparam int unsigned QueueBlock = 4;
  localparam int unsigned StatsBlock = 16;
  localparam logic [3:0] StatsLastWord = 4'd11;
  localparam int unsigned IrqErrorBit = 16;
  localparam int unsigned IrqW = IrqErrorBit + 1;
  localparam logic [3:0] RingLog2Max = 4'd12;
  localparam int unsigned IdxW = RingIdxW + 1;
  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  typedef logic [IdxW-1:0] wide_idx_t;

  // Ring index helpers; indices carry a wrap bit above log2(size) bits
  function automatic wide_idx_t ring_mask(logic [3:0] size_log2);
    return (wide_idx_t'(2) << size_log2) - 1'b1;
  endfunction

  function automatic wide_idx_t ring_size(logic [3:0] size_log2);
    return wide_idx_t'(1) << size_log2;
  endfunction

  function automatic wide_idx_t ring_dist(logic [RingIdxW-1:0] to, logic [RingIdxW-1:0] from,
                                          logic [3:0] size_log2);
    return (wide_idx_t'(to) - wide_idx_t'(from)) & ring_mask(size_log2);
  endfunction

  function automatic logic [RingIdxW-1:0] ring_next(logic [RingIdxW-1:0] index,
                                                    logic [3:0] size_log2);
    return RingIdxW'((wide_idx_t'(index) + 1'b1) & ring_mask(size_log2));
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] mask;
    mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] saturating_increment(logic [31:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // APB decode
  logic                                         access;
  logic                                         write;
  logic        [        IrqW-1:0]               write_mask;
  logic        [        IrqW-1:0]               write_bits;
  logic                                         global_hit;
  logic        [             5:0]               block;
  logic                                         queue_hit;
  logic        [   QueueSelW-1:0]               queue_sel;
  logic        [             5:0]               queue_offset;
  logic        [   NumQueues-1:0]               queue_onehot;
  logic                                         stats_hit;
  logic        [   QueueSelW-1:0]               stats_sel;
  logic        [   NumQueues-1:0]               stats_onehot;
  logic        [             3:0]               stats_word;
  logic        [            31:0]               stats_data;
  logic                                         stats_ctrl_write;
  logic        [            31:0]               read_data;
  logic                                         error;
  logic                                         pready_q;
  logic        [            31:0]               prdata_q;
  logic                                         pslverr_q;

  // Global state
  logic                                         quiescent_q;
  logic                                         error_flag_q;
  logic        [    QueueIdW-1:0]               error_queue_q;
  logic        [        IrqW-1:0]               irq_status_q;
  logic        [        IrqW-1:0]               irq_enable_q;
  logic        [        IrqW-1:0]               irq_valid_bits;
  logic                                         irq_q;
  logic        [        CrcW-1:0]               crc_poly1_q;
  logic        [        CrcW-1:0]               crc_poly2_q;
  logic        [        CrcW-1:0]               live_crc_poly1_q;
  logic        [        CrcW-1:0]               live_crc_poly2_q;
  logic        [SubblockCols-1:0][         4:0] colperm_q;
  logic        [SubblockCols-1:0][         4:0] live_colperm_q;
  logic        [SubblockCols-1:0]               colperm_seen;
  logic                                         colperm_ok_q;
  logic        [     NumSiso-1:0]               fence_mask_q;
  logic        [     NumSiso-1:0]               fence_ack_q;
  logic        [     NumSiso-1:0]               fence_bits;
  logic                                         error_clear;
  logic                                         irq_clear;
  logic                                         perf_clear;
  logic        [            31:0]               perf_cycles_q;
  logic        [            31:0]               perf_busy_q;
  logic        [            31:0]               perf_blocks_q;
  logic        [            31:0]               perf_idle_ready_q;
  logic        [            31:0]               perf_idle_not_ready_q;

  // Queue state
  logic        [   NumQueues-1:0]               enable_q;
  logic        [   NumQueues-1:0]               pause;
  logic        [   NumQueues-1:0]               resume_pending;
  logic        [   NumQueues-1:0]               flush_busy;
  logic        [   NumQueues-1:0]               flush_ready;
  logic        [   NumQueues-1:0][         3:0] weight_q;
  logic        [   NumQueues-1:0][   AddrW-1:6] sq_base_q;
  logic        [   NumQueues-1:0][         3:0] sq_size_q;
  logic        [   NumQueues-1:0][RingIdxW-1:0] sq_tail_q;
  logic        [   NumQueues-1:0][   AddrW-1:4] cq_base_q;
  logic        [   NumQueues-1:0][         3:0] cq_size_q;
  logic        [   NumQueues-1:0][RingIdxW-1:0] cq_tail_q;
  logic        [   NumQueues-1:0][RingIdxW-1:0] cq_head_q;
  logic        [   NumQueues-1:0][RingIdxW-1:0] cq_reserve_q;
  logic        [   NumQueues-1:0][RingIdxW-1:0] cq_write_q;
  logic        [   NumQueues-1:0][         7:0] coalesce_count_q;
  logic        [   NumQueues-1:0][        15:0] coalesce_timer_q;
  logic        [   NumQueues-1:0][        31:0] stat_done_q;
  logic        [   NumQueues-1:0][        31:0] stat_error_q;

  // Queue status and checks
  logic        [   NumQueues-1:0]               drained;
  logic        [   NumQueues-1:0][         7:0] in_flight;
  logic        [   NumQueues-1:0]               sq_tail_bad;
  logic        [   NumQueues-1:0]               cq_head_bad;
  logic        [   NumQueues-1:0][   AddrW-1:0] cq_base_full;
  logic        [   NumQueues-1:0]               head_valid_q;
  head_class_e [   NumQueues-1:0]               head_class_q;
  logic                                         room_decode_q;
  logic                                         room_encode_q;
  logic        [   NumQueues-1:0]               eligible_q;
  logic        [   NumQueues-1:0]               eligible_now;
  logic        [   NumQueues-1:0]               slot_free;
  logic        [   NumQueues-1:0]               slots_written;
  logic        [   NumQueues-1:0]               class_room;
  logic        [   NumQueues-1:0]               cmd_write;
  logic        [   NumQueues-1:0]               pause_write;
  logic        [   NumQueues-1:0]               error_pause;
  logic        [   NumQueues-1:0]               tail_access;
  logic        [   NumQueues-1:0]               flush_access;
  logic        [   NumQueues-1:0]               arbiter_eligible;

  // Acceptance and completions
  logic                                         accept_valid;
  logic        [    QueueIdW-1:0]               accept_queue;
  logic                                         accept_flush;
  logic                                         take_valid;
  logic        [    QueueIdW-1:0]               take_queue;
  logic                                         done_valid;
  logic        [    QueueIdW-1:0]               done_queue;
  logic                                         done_ok;
  logic                                         done_bad_status;
  cpl_t                                         done_record;
  logic                                         cpl_idle;
  logic        [   NumQueues-1:0]               coalesce_raise;
  logic                                         cpl_error;

  // Access decode
  assign access = psel && penable && !pready_q;
  assign write_mask = IrqW'({{8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}});
  assign write_bits = pwdata[IrqW-1:0] & write_mask;
  assign global_hit = (paddr[11:8] == 4'h0);
  assign block = paddr[11:6];
  assign queue_hit = (block >= 6'(QueueBlock)) && (block < 6'(QueueBlock + NumQueues));
  assign queue_sel = queue_hit ? QueueSelW'(block - 6'(QueueBlock)) : '0;
  assign queue_offset = {paddr[5:2], 2'b00};
  assign fence_bits = write_bits[NumSiso-1:0];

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

  // Per-queue status and write checks
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_check
    logic      [RingIdxW-1:0] new_sq_tail;
    logic      [RingIdxW-1:0] new_cq_head;
    wide_idx_t                jobs;
    wide_idx_t                sq_mask;
    wide_idx_t                sq_slots;
    wide_idx_t                cq_mask;
    wide_idx_t                cq_slots;
    wide_idx_t                sq_ahead;
    wide_idx_t                cq_unread;
    wide_idx_t                cq_claimed;
    wide_idx_t                cq_used;

    assign sq_mask = ring_mask(sq_size_q[q]);
    assign sq_slots = ring_size(sq_size_q[q]);
    assign cq_mask = ring_mask(cq_size_q[q]);
    assign cq_slots = ring_size(cq_size_q[q]);

    assign jobs = ring_dist(cq_reserve_q[q], cq_tail_q[q], cq_size_q[q]);
    assign in_flight[q] = (jobs > wide_idx_t'(8'hFF)) ? 8'hFF : jobs[7:0];

    assign slots_written[q] = (jobs == '0);
    assign drained[q] = !enable_q[q] && !flush_busy[q] && (jobs == '0) &&
        (ctx_regs_sq_head[q] == sq_tail_q[q]) && !ctx_regs_head_valid[q] && !ctx_regs_fetch_busy[q];

    // Doorbells must stay inside the index range and within one ring of the consumer
    assign new_sq_tail = RingIdxW'(merge(32'(sq_tail_q[q]), pwdata, pstrb));
    assign sq_ahead = ring_dist(new_sq_tail, ctx_regs_sq_head[q], sq_size_q[q]);
    assign sq_tail_bad[q] = (wide_idx_t'(new_sq_tail) > sq_mask) || (sq_ahead > sq_slots);

    // A new CQ_HEAD may not pass CQ_TAIL nor fall more than a ring behind the reservations
    assign new_cq_head = RingIdxW'(merge(32'(cq_head_q[q]), pwdata, pstrb));
    assign cq_unread = ring_dist(cq_tail_q[q], new_cq_head, cq_size_q[q]);
    assign cq_claimed = ring_dist(cq_reserve_q[q], new_cq_head, cq_size_q[q]);
    assign cq_head_bad[q] = (wide_idx_t'(new_cq_head) > cq_mask) || (cq_unread > cq_slots) ||
        (cq_claimed > cq_slots);

    // A slot is free when fewer than a ring's worth are reserved past the consumer
    assign cq_used = ring_dist(cq_reserve_q[q], cq_head_q[q], cq_size_q[q]);
    assign slot_free[q] = cq_used < cq_slots;

    assign cq_base_full[q] = {cq_base_q[q], 4'b0000};
    assign regs_ctx_sq_base[q] = {sq_base_q[q], 6'b000000};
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
        AddrCrcPoly1[7:0]: read_data = 32'(crc_poly1_q);
        AddrCrcPoly2[7:0]: read_data = 32'(crc_poly2_q);
        AddrApply[7:0]: error = pwrite && write_bits[0] && !colperm_ok_q;
        AddrLiveCrcPoly1[7:0]: begin
          read_data = 32'(live_crc_poly1_q);
          error = pwrite;
        end
        AddrLiveCrcPoly2[7:0]: begin
          read_data = 32'(live_crc_poly2_q);
          error = pwrite;
        end
        AddrFenceSet[7:0]: error = pwrite && ((fence_mask_q | fence_bits) == '1);
        AddrFenceClear[7:0]: ;
        AddrFenceMask[7:0]: begin
          read_data = 32'(fence_mask_q);
          error = pwrite;
        end
        AddrFenceAck[7:0]: begin
          read_data = 32'(fence_ack_q);
          error = pwrite;
        end
        AddrPerfCtrl[7:0]: ;
        AddrPerfCycles[7:0]: begin
          read_data = perf_cycles_q;
          error = pwrite;
        end
        AddrPerfBusy[7:0]: begin
          read_data = perf_busy_q;
          error = pwrite;
        end
        AddrPerfBlocks[7:0]: begin
          read_data = perf_blocks_q;
          error = pwrite;
        end
        AddrPerfIdleReady[7:0]: begin
          read_data = perf_idle_ready_q;
          error = pwrite;
        end
        AddrPerfIdleNotReady[7:0]: begin
          read_data = perf_idle_not_ready_q;
          error = pwrite;
        end
        default: begin
          if (paddr[7:5] == AddrColPerm[7:5]) begin
            for (int i = 0; i < 4; i++) begin
              read_data[8*i+:5] = colperm_q[4*paddr[4:2]+i];
            end
          end else if (paddr[7:5] == AddrLiveColPerm[7:5]) begin
            for (int i = 0; i < 4; i++) begin
              read_data[8*i+:5] = live_colperm_q[4*paddr[4:2]+i];
            end
            error = pwrite;
          end else begin
            error = 1'b1;
          end
        end
      endcase
    end else if (queue_hit) begin
      case (queue_offset)
        OffQCtrl:
        read_data = {20'b0, weight_q[queue_sel], 6'b0, pause[queue_sel], enable_q[queue_sel]};
        OffQCmd: ;
        OffQStatus: begin
          read_data = {
            16'b0,
            in_flight[queue_sel],
            4'b0,
            resume_pending[queue_sel],
            ctx_regs_head_valid[queue_sel],
            flush_busy[queue_sel],
            drained[queue_sel]
          };
          error = pwrite;
        end
        OffSqBaseLo: begin
          read_data = {sq_base_q[queue_sel][31:6], 6'b0};
          error = pwrite && !drained[queue_sel];
        end
        OffSqBaseHi: begin
          read_data = 32'(sq_base_q[queue_sel][AddrW-1:32]);
          error = pwrite && !drained[queue_sel];
        end
        OffSqSize: begin
          read_data = 32'(sq_size_q[queue_sel]);
          error = pwrite && (!drained[queue_sel] || (pstrb[0] && (pwdata[3:0] > RingLog2Max)));
        end
        OffSqTail: begin
          read_data = 32'(sq_tail_q[queue_sel]);
          error = pwrite && sq_tail_bad[queue_sel];
        end
        OffSqHead: begin
          read_data = 32'(ctx_regs_sq_head[queue_sel]);
          error = pwrite;
        end
        OffCqBaseLo: begin
          read_data = {cq_base_q[queue_sel][31:4], 4'b0};
          error = pwrite && !drained[queue_sel];
        end
        OffCqBaseHi: begin
          read_data = 32'(cq_base_q[queue_sel][AddrW-1:32]);
          error = pwrite && !drained[queue_sel];
        end
        OffCqSize: begin
          read_data = 32'(cq_size_q[queue_sel]);
          error = pwrite && (!drained[queue_sel] || (pstrb[0] && (pwdata[3:0] > RingLog2Max)));
        end
        OffCqTail: begin
          read_data = 32'(cq_tail_q[queue_sel]);
          error = pwrite;
        end
        OffCqHead: begin
          read_data = 32'(cq_head_q[queue_sel]);
          error = pwrite && cq_head_bad[queue_sel];
        end
        OffIrqCoalesce:
        read_data = {coalesce_timer_q[queue_sel], 8'b0, coalesce_count_q[queue_sel]};
        OffStatDone: begin
          read_data = stat_done_q[queue_sel];
          error = pwrite;
        end
        OffStatError: begin
          read_data = stat_error_q[queue_sel];
          error = pwrite;
        end
        default: error = 1'b1;
      endcase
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
  assign stats_ctrl_write = write && stats_hit && (stats_word == '0);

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
      quiescent_q      <= 1'b1;
      irq_enable_q     <= '0;
      crc_poly1_q      <= CrcPoly1Default;
      crc_poly2_q      <= CrcPoly2Default;
      live_crc_poly1_q <= CrcPoly1Default;
      live_crc_poly2_q <= CrcPoly2Default;
      colperm_q        <= ColPermDefault;
      live_colperm_q   <= ColPermDefault;
      colperm_ok_q     <= 1'b1;
      fence_mask_q     <= '0;
      fence_ack_q      <= '0;
      irq_q            <= 1'b0;
    end else begin
      quiescent_q  <= ctx_regs_idle && dma_regs_idle && cpl_idle;
      fence_ack_q  <= dec_regs_fence_ack;
      colperm_ok_q <= (colperm_seen == '1);
      irq_q        <= |(irq_status_q & irq_enable_q);
      if (write && global_hit) begin
        case ({
          paddr[7:2], 2'b00
        })
          AddrIrqEnable[7:0]: begin
            irq_enable_q <= IrqW'(merge(32'(irq_enable_q), pwdata, pstrb)) & irq_valid_bits;
          end
          AddrCrcPoly1[7:0]:   crc_poly1_q <= CrcW'(merge(32'(crc_poly1_q), pwdata, pstrb));
          AddrCrcPoly2[7:0]:   crc_poly2_q <= CrcW'(merge(32'(crc_poly2_q), pwdata, pstrb));
          AddrApply[7:0]: begin
            if (write_bits[0]) begin
              live_crc_poly1_q <= crc_poly1_q;
              live_crc_poly2_q <= crc_poly2_q;
              live_colperm_q   <= colperm_q;
            end
          end
          AddrFenceSet[7:0]:   fence_mask_q <= fence_mask_q | fence_bits;
          AddrFenceClear[7:0]: fence_mask_q <= fence_mask_q & ~fence_bits;
          default: begin
            if (paddr[7:5] == AddrColPerm[7:5]) begin
              for (int i = 0; i < 4; i++) begin
                if (pstrb[i]) begin
                  colperm_q[4*paddr[4:2]+i] <= pwdata[8*i+:5];
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Staged column permutation check
  always_comb begin
    colperm_seen = '0;
    for (int i = 0; i < SubblockCols; i++) begin
      colperm_seen = colperm_seen | (SubblockCols'(1) << colperm_q[i]);
    end
  end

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_cycles_q         <= '0;
      perf_busy_q           <= '0;
      perf_blocks_q         <= '0;
      perf_idle_ready_q     <= '0;
      perf_idle_not_ready_q <= '0;
    end else if (perf_clear) begin
      perf_cycles_q         <= '0;
      perf_busy_q           <= '0;
      perf_blocks_q         <= '0;
      perf_idle_ready_q     <= '0;
      perf_idle_not_ready_q <= '0;
    end else begin
      perf_cycles_q <= saturating_increment(perf_cycles_q);
      if (dec_regs_perf_busy) begin
        perf_busy_q <= saturating_increment(perf_busy_q);
      end
      if (dec_regs_perf_block) begin
        perf_blocks_q <= saturating_increment(perf_blocks_q);
      end
      if (dec_regs_perf_idle_ready) begin
        perf_idle_ready_q <= saturating_increment(perf_idle_ready_q);
      end
      if (dec_regs_perf_idle_not_ready) begin
        perf_idle_not_ready_q <= saturating_increment(perf_idle_not_ready_q);
      end
    end
  end

  // Queue registers and ring indices
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic        queue_write;
    logic [31:0] merged;

    assign queue_write = write && queue_onehot[q];
    assign cmd_write[q] = queue_write && (queue_offset == OffQCmd);
    assign pause_write[q] = queue_write && (queue_offset == OffQCtrl) && pstrb[0];
    assign error_pause[q] = cpl_error && (done_queue == QueueIdW'(q));

    // Raw access decode for the arbiter, so a flush or tail write holds off a
    // grant that would otherwise be decided in the same cycle
    assign tail_access[q] = access && pwrite && queue_onehot[q] && (queue_offset == OffSqTail);
    assign flush_access[q] = access && pwrite && queue_onehot[q] && (queue_offset == OffQCmd) &&
        write_bits[0];

    // A ring move or resize restarts the submission indices in the context unit too
    assign regs_ctx_sq_clear[q] = queue_write && ((queue_offset == OffSqBaseLo) ||
        (queue_offset == OffSqBaseHi) || (queue_offset == OffSqSize));

    always_comb begin
      merged = '0;
      case (queue_offset)
        OffQCtrl: merged = merge({20'b0, weight_q[q], 6'b0, pause[q], enable_q[q]}, pwdata, pstrb);
        OffSqBaseLo: merged = merge({sq_base_q[q][31:6], 6'b0}, pwdata, pstrb);
        OffSqBaseHi: merged = merge(32'(sq_base_q[q][AddrW-1:32]), pwdata, pstrb);
        OffSqSize: merged = merge(32'(sq_size_q[q]), pwdata, pstrb);
        OffSqTail: merged = merge(32'(sq_tail_q[q]), pwdata, pstrb);
        OffCqBaseLo: merged = merge({cq_base_q[q][31:4], 4'b0}, pwdata, pstrb);
        OffCqBaseHi: merged = merge(32'(cq_base_q[q][AddrW-1:32]), pwdata, pstrb);
        OffCqSize: merged = merge(32'(cq_size_q[q]), pwdata, pstrb);
        OffCqHead: merged = merge(32'(cq_head_q[q]), pwdata, pstrb);
        OffIrqCoalesce:
        merged = merge({coalesce_timer_q[q], 8'b0, coalesce_count_q[q]}, pwdata, pstrb);
        default: merged = '0;
      endcase
    end

    // Software-owned fields
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q[q]         <= 1'b0;
        weight_q[q]         <= 4'd1;
        sq_base_q[q]        <= '0;
        sq_size_q[q]        <= '0;
        sq_tail_q[q]        <= '0;
        cq_base_q[q]        <= '0;
        cq_size_q[q]        <= '0;
        coalesce_count_q[q] <= 8'd1;
        coalesce_timer_q[q] <= '0;
      end else begin
        if (queue_write) begin
          case (queue_offset)
            OffQCtrl: begin
              enable_q[q] <= merged[0];
              weight_q[q] <= (merged[11:8] == '0) ? 4'd1 : merged[11:8];
            end
            OffSqBaseLo: begin
              sq_base_q[q][31:6] <= merged[31:6];
              sq_tail_q[q]       <= '0;
            end
            OffSqBaseHi: begin
              sq_base_q[q][AddrW-1:32] <= merged[AddrW-33:0];
              sq_tail_q[q]             <= '0;
            end
            OffSqSize: begin
              sq_size_q[q] <= merged[3:0];
              sq_tail_q[q] <= '0;
            end
            OffSqTail: sq_tail_q[q] <= merged[RingIdxW-1:0];
            OffCqBaseLo: cq_base_q[q][31:4] <= merged[31:4];
            OffCqBaseHi: cq_base_q[q][AddrW-1:32] <= merged[AddrW-33:0];
            OffCqSize: cq_size_q[q] <= merged[3:0];
            OffIrqCoalesce: begin
              coalesce_count_q[q] <= (merged[7:0] == '0) ? 8'd1 : merged[7:0];
              coalesce_timer_q[q] <= merged[31:16];
            end
            default: ;
          endcase
        end
      end
    end

    // Completion ring indices, cleared when the ring is moved or resized
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_tail_q[q]    <= '0;
        cq_head_q[q]    <= '0;
        cq_reserve_q[q] <= '0;
        cq_write_q[q]   <= '0;
        stat_done_q[q]  <= '0;
        stat_error_q[q] <= '0;
      end else if (queue_write && ((queue_offset == OffCqSize) ||
                                   (queue_offset == OffCqBaseLo) || (queue_offset == OffCqBaseHi))) begin
        cq_tail_q[q]    <= '0;
        cq_head_q[q]    <= '0;
        cq_reserve_q[q] <= '0;
        cq_write_q[q]   <= '0;
      end else begin
        if (queue_write && (queue_offset == OffCqHead)) begin
          cq_head_q[q] <= merged[RingIdxW-1:0];
        end
        if (accept_valid && (accept_queue == QueueIdW'(q))) begin
          cq_reserve_q[q] <= ring_next(cq_reserve_q[q], cq_size_q[q]);
        end
        if (take_valid && (take_queue == QueueIdW'(q))) begin
          cq_write_q[q] <= ring_next(cq_write_q[q], cq_size_q[q]);
        end
        if (done_valid && (done_queue == QueueIdW'(q))) begin
          cq_tail_q[q] <= ring_next(cq_tail_q[q], cq_size_q[q]);
          if (done_ok) begin
            stat_done_q[q] <= stat_done_q[q] + 1'b1;
            if (done_bad_status) begin
              stat_error_q[q] <= stat_error_q[q] + 1'b1;
            end
          end
        end
      end
    end

    // Eligibility from registered context state; HEAD_ERROR needs no pipeline room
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
      .sq_tail            (sq_tail_q),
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
  assign arbiter_eligible = (eligible_q & enable_q & ~pause & ~flush_busy & ~flush_access) |
      flush_ready;

  mct_regs_wrr #(
      .NumQueues(NumQueues)
  ) u_wrr (
      .clk         (clk),
      .rst_n       (rst_n),
      .eligible    (arbiter_eligible),
      .weight      (weight_q),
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
  assign regs_ctx_enable = enable_q;
  assign regs_ctx_sq_size_log2 = sq_size_q;
  assign regs_ctx_sq_tail = sq_tail_q;
  assign regs_ctx_crc_poly1 = live_crc_poly1_q;
  assign regs_ctx_crc_poly2 = live_crc_poly2_q;
  assign regs_ctx_colperm = live_colperm_q;
  assign regs_dec_fence_mask = fence_mask_q;

  // Per-queue statistics of written completions
  mct_regs_stats #(
      .NumQueues(NumQueues)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .done_valid (done_valid && done_ok),
      .done_queue (done_queue),
      .done_record(done_record),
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
      .cq_base               (cq_base_full),
      .cq_size_log2          (cq_size_q),
      .cq_write_index        (cq_write_q),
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
      .count_threshold(coalesce_count_q),
      .timer_units    (coalesce_timer_q),
      .raise          (coalesce_raise)
  );

  assign irq = irq_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT carries nothing we act on, and addresses are word aligned
  logic unused_apb;
  assign unused_apb = ^{pprot, paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

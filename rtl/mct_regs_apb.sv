// APB side and glue logic of the register file. It decodes every access into
// strobes for the table, ring and statistics units, multiplexes their read
// data into the registered response, and holds the global status, error and
// interrupt registers. It also registers the context unit's head state and
// forms the eligible set that the weighted round-robin arbiter picks from.
module mct_regs_apb
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso     = 16,
    parameter  int unsigned NumQueues   = 8,
    parameter  int unsigned AxiDataW    = 256,
    localparam int unsigned IrqErrorBit = 16,
    localparam int unsigned IrqW        = IrqErrorBit + 1,
    localparam int unsigned QueueSelW   = (NumQueues > 1) ? $clog2(NumQueues) : 1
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

    // Decoded access
    output logic                 access,
    output logic                 write,
    output logic [     IrqW-1:0] write_bits,
    output logic                 tables_write,
    output logic                 perf_clear,
    output logic                 queue_hit,
    output logic [NumQueues-1:0] queue_onehot,
    output logic [QueueSelW-1:0] queue_sel,
    output logic [          5:0] queue_offset,
    output logic [QueueSelW-1:0] stats_sel,
    output logic [          3:0] stats_word,
    output logic [NumQueues-1:0] stats_snapshot,
    output logic [NumQueues-1:0] stats_clear,

    // Read data of the units
    input logic        tables_hit,
    input logic        tables_error,
    input logic [31:0] tables_data,
    input logic [31:0] perf_cycles,
    input logic [31:0] perf_busy,
    input logic [31:0] perf_blocks,
    input logic [31:0] perf_idle_ready,
    input logic [31:0] perf_idle_not_ready,
    input logic [31:0] perf_idle_max,
    input logic [31:0] perf_engine_busy,
    input logic [31:0] perf_running_max,
    input logic [31:0] perf_drain_wait,
    input logic        ring_error,
    input logic [31:0] ring_data,
    input logic [31:0] stats_data,

    // Status, errors and interrupts
    input  logic                 ctx_regs_idle,
    input  logic                 dma_regs_idle,
    input  logic                 cpl_idle,
    input  logic                 done_valid,
    input  logic [ QueueIdW-1:0] done_queue,
    input  logic                 done_ok,
    output logic                 done_written,
    output logic [NumQueues-1:0] error_pause,
    input  logic [NumQueues-1:0] coalesce_raise,
    output logic                 irq,

    // Eligibility and acceptance
    input  logic        [NumQueues-1:0] ctx_regs_head_valid,
    input  head_class_e [NumQueues-1:0] ctx_regs_head_class,
    input  logic                        ctx_regs_room_decode,
    input  logic                        ctx_regs_room_encode,
    input  logic        [NumQueues-1:0] slot_free,
    input  logic        [NumQueues-1:0] enable,
    input  logic        [NumQueues-1:0] pause,
    input  logic        [NumQueues-1:0] flush_busy,
    input  logic        [NumQueues-1:0] flush_access,
    input  logic        [NumQueues-1:0] flush_ready,
    output logic        [NumQueues-1:0] arbiter_eligible,
    input  logic                        accept_valid,
    input  logic        [ QueueIdW-1:0] accept_queue,
    output logic                        accept_flush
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

  // APB decode
  logic                        global_hit;
  logic        [          5:0] block;
  logic        [     IrqW-1:0] write_mask;
  logic                        stats_hit;
  logic        [NumQueues-1:0] stats_onehot;
  logic                        stats_ctrl_write;
  logic        [         31:0] read_data;
  logic                        error;
  logic                        pready_q;
  logic        [         31:0] prdata_q;
  logic                        pslverr_q;

  // Global state
  logic                        quiescent_q;
  logic                        error_flag_q;
  logic        [ QueueIdW-1:0] error_queue_q;
  logic        [     IrqW-1:0] irq_status_q;
  logic        [     IrqW-1:0] irq_enable_q;
  logic        [     IrqW-1:0] irq_valid_bits;
  logic                        irq_q;
  logic                        error_clear;
  logic                        irq_clear;
  logic                        cpl_error;

  // Queue status
  logic        [NumQueues-1:0] head_valid_q;
  head_class_e [NumQueues-1:0] head_class_q;
  logic                        room_decode_q;
  logic                        room_encode_q;
  logic        [NumQueues-1:0] eligible_q;
  logic        [NumQueues-1:0] eligible_now;
  logic        [NumQueues-1:0] class_room;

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
  assign tables_write = write && global_hit;

  // QSTAT_CTRL is never refused, so its strobe skips the error decode
  assign stats_ctrl_write = access && pwrite && stats_hit && (stats_word == '0);
  assign stats_snapshot = stats_onehot & {NumQueues{stats_ctrl_write && write_bits[0]}};
  assign stats_clear = stats_onehot & {NumQueues{stats_ctrl_write && write_bits[1]}};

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

  assign irq = irq_q;

  // Error and interrupt status; a new event wins over a clear in the same cycle
  assign error_clear = write && global_hit && (paddr[7:2] == AddrError[7:2]) && write_bits[0];
  assign irq_clear = write && global_hit && (paddr[7:2] == AddrIrqStatus[7:2]);
  assign perf_clear = write && global_hit && (paddr[7:2] == AddrPerfCtrl[7:2]) && write_bits[0];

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
  assign done_written = done_valid && done_ok;

  for (genvar q = 0; q < NumQueues; q++) begin : g_error_pause
    assign error_pause[q] = cpl_error && (done_queue == QueueIdW'(q));
  end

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

  // Enable and pause are applied live, so a pause write stops the queue at
  // once. A flushing queue competes with its flush acceptances only.
  assign arbiter_eligible = (eligible_q & enable & ~pause & ~flush_busy & ~flush_access) |
      flush_ready;

  // A flush starts and ends only with no grant of its queue under way, so the
  // flush state at the grant marks it
  assign accept_flush = accept_valid && flush_busy[accept_queue[QueueSelW-1:0]];

  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT carries nothing we act on, addresses are word aligned, and the
  // upper write lanes go straight to the units
  logic unused_apb;
  assign unused_apb = ^{pprot, paddr[1:0], pwdata[31:IrqW], pstrb[3]};

  // Queue numbers need fewer bits in small builds
  logic unused_queue_bits;
  assign unused_queue_bits = ^accept_queue;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

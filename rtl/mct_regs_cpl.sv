// Completion writer. A record from the context unit goes to the next slot of
// its queue's completion ring as one bus beat, and its B response is matched
// in order through a short list of outstanding writes. The list keeps the
// record fields that the statistics count and the job's code, so they come
// out with the response.
module mct_regs_cpl
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8,
    parameter int unsigned AxiDataW  = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic                 ctx_regs_cpl_valid,
    output logic                 ctx_regs_cpl_ready,
    input  logic  [QueueIdW-1:0] ctx_regs_cpl_queue,
    input  cpl_t                 ctx_regs_cpl,
    input  code_e                ctx_regs_cpl_code,

    input  logic [NumQueues-1:0][   AddrW-1:0] cq_base,
    input  logic [NumQueues-1:0][         3:0] cq_size_log2,
    input  logic [NumQueues-1:0][RingIdxW-1:0] cq_write_index,
    output logic                               take_valid,
    output logic [ QueueIdW-1:0]               take_queue,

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

    output logic                 done_valid,
    output logic  [QueueIdW-1:0] done_queue,
    output logic                 done_ok,
    output logic                 done_bad_status,
    output cpl_t                 done_record,
    output code_e                done_code,
    output logic                 idle
);

  localparam int unsigned StrbW = AxiDataW / 8;
  localparam int unsigned ByteShift = $clog2(StrbW);
  localparam int unsigned SlotW = RingIdxW - 1;
  localparam int unsigned PendingDepth = 4;
  localparam logic [1:0] RespOkay = 2'b00;

  // Outstanding write: the queue and the counted fields of its record
  typedef struct packed {
    logic [QueueIdW-1:0] queue_id;
    logic [7:0]          status;
    logic [IterW-1:0]    iterations;
    logic                crc_pass;
    logic                crc_checked;
    logic                early_stop;
    logic                encode;
    logic [KW-1:0]       k;
    code_e               code;
  } pending_t;

  localparam int unsigned PendingW = $bits(pending_t);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ADDR,
    WR_ISSUE
  } wr_state_e;

  wr_state_e                              state_q;
  cpl_t                                   record_q;
  logic      [              QueueIdW-1:0] queue_q;
  logic      [                 SlotW-1:0] slot_q;
  logic                                   req_pending_q;
  logic                                   data_pending_q;
  logic      [                 AddrW-1:0] addr_q;
  logic      [              AxiDataW-1:0] data_q;
  logic      [                 StrbW-1:0] strb_q;

  logic                                   take;
  logic      [                 SlotW-1:0] slot_mask;
  logic      [                 AddrW-1:0] record_addr;
  logic      [             ByteShift-1:0] record_lane;
  logic                                   pending_empty;
  logic                                   pending_full;
  pending_t                               pending_push;
  pending_t                               pending_head;
  logic      [$clog2(PendingDepth+1)-1:0] pending_count;
  logic                                   done_valid_q;
  logic      [              QueueIdW-1:0] done_queue_q;
  logic                                   done_ok_q;
  logic                                   done_bad_status_q;
  cpl_t                                   done_record_q;
  code_e                                  done_code_q;

  assign ctx_regs_cpl_ready = (state_q == WR_IDLE) && !pending_full;
  assign take = ctx_regs_cpl_valid && ctx_regs_cpl_ready;
  assign take_valid = take;
  assign take_queue = ctx_regs_cpl_queue;
  assign slot_mask = SlotW'((13'd1 << cq_size_log2[ctx_regs_cpl_queue]) - 1'b1);

  // Ring slot address and its 16-byte lane on the bus
  assign record_addr = cq_base[queue_q] + AddrW'({slot_q, 4'b0000});
  assign record_lane = ByteShift'({4'b0, record_addr[ByteShift-1:0]} >> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= WR_IDLE;
      req_pending_q  <= 1'b0;
      data_pending_q <= 1'b0;
    end else begin
      case (state_q)
        WR_IDLE: begin
          if (take) begin
            state_q <= WR_ADDR;
          end
        end
        WR_ADDR: begin
          state_q        <= WR_ISSUE;
          req_pending_q  <= 1'b1;
          data_pending_q <= 1'b1;
        end
        default: begin
          if (req_pending_q && dma_regs_cpl_req_ready) begin
            req_pending_q <= 1'b0;
          end
          if (data_pending_q && dma_regs_cpl_ready) begin
            data_pending_q <= 1'b0;
          end
          if ((!req_pending_q || dma_regs_cpl_req_ready) &&
              (!data_pending_q || dma_regs_cpl_ready)) begin
            state_q <= WR_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      record_q <= ctx_regs_cpl;
      queue_q  <= ctx_regs_cpl_queue;
      slot_q   <= cq_write_index[ctx_regs_cpl_queue][SlotW-1:0] & slot_mask;
    end
    if (state_q == WR_ADDR) begin
      addr_q <= {record_addr[AddrW-1:ByteShift], {ByteShift{1'b0}}};
      data_q <= AxiDataW'(record_q) << (8 * CplBytes * record_lane);
      strb_q <= StrbW'({CplBytes{1'b1}}) << (CplBytes * record_lane);
    end
  end

  assign regs_dma_cpl_req_valid = req_pending_q;
  assign regs_dma_cpl_req_addr  = addr_q;
  assign regs_dma_cpl_req_beats = DmaBeatsW'(1);
  assign regs_dma_cpl_valid     = data_pending_q;
  assign regs_dma_cpl_data      = data_q;
  assign regs_dma_cpl_strb      = strb_q;
  assign regs_dma_cpl_last      = 1'b1;

  // Writes waiting for their B response
  always_comb begin
    pending_push             = '0;
    pending_push.queue_id    = ctx_regs_cpl_queue;
    pending_push.status      = ctx_regs_cpl.status;
    pending_push.iterations  = ctx_regs_cpl.iterations;
    pending_push.crc_pass    = ctx_regs_cpl.crc_pass;
    pending_push.crc_checked = ctx_regs_cpl.crc_checked;
    pending_push.early_stop  = ctx_regs_cpl.early_stop;
    pending_push.encode      = ctx_regs_cpl.encode;
    pending_push.k           = ctx_regs_cpl.k;
    pending_push.code        = ctx_regs_cpl_code;
  end

  mct_fifo #(
      .Depth(PendingDepth),
      .Width(PendingW)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (take),
      .push_data(pending_push),
      .pop      (dma_regs_cpl_rsp_valid),
      .head_data(pending_head),
      .empty    (pending_empty),
      .full     (pending_full),
      .count    (pending_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q      <= 1'b0;
      done_queue_q      <= '0;
      done_ok_q         <= 1'b0;
      done_bad_status_q <= 1'b0;
      done_record_q     <= '0;
      done_code_q       <= CODE_LTE;
    end else begin
      done_valid_q <= dma_regs_cpl_rsp_valid;
      if (dma_regs_cpl_rsp_valid) begin
        done_queue_q              <= pending_head.queue_id;
        done_bad_status_q         <= (pending_head.status != CPL_OK);
        done_ok_q                 <= (dma_regs_cpl_rsp_resp == RespOkay);
        done_record_q.status      <= pending_head.status;
        done_record_q.iterations  <= pending_head.iterations;
        done_record_q.crc_pass    <= pending_head.crc_pass;
        done_record_q.crc_checked <= pending_head.crc_checked;
        done_record_q.early_stop  <= pending_head.early_stop;
        done_record_q.encode      <= pending_head.encode;
        done_record_q.k           <= pending_head.k;
        done_code_q               <= pending_head.code;
      end
    end
  end

  assign done_valid      = done_valid_q;
  assign done_queue      = done_queue_q;
  assign done_ok         = done_ok_q;
  assign done_bad_status = done_bad_status_q;
  assign done_record     = done_record_q;
  assign done_code       = done_code_q;
  assign idle            = (state_q == WR_IDLE) && pending_empty && !done_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The list level is only looked at by the bound checker
  logic unused_count;
  assign unused_count = ^pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Protocol and bank checks of rate recovery
module mct_rate_recovery_checker
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso  = 16,
    parameter int unsigned AxiDataW = 256,
    parameter int unsigned BufAddrW = 8
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        ctx_rr_job_valid,
    input logic                                                        rr_ctx_job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and error fields are checked, the structs come whole through the bind
    input rr_job_t                                                     ctx_rr_job,
    input logic                                                        rr_ctx_done_valid,
    input rr_result_t                                                  rr_ctx_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                        rr_dma_llr_req_valid,
    input logic                                                        dma_rr_llr_req_ready,
    input logic       [     AddrW-1:0]                                 rr_dma_llr_req_addr,
    input logic       [ DmaBeatsW-1:0]                                 rr_dma_llr_req_beats,
    input logic                                                        rr_dma_hin_req_valid,
    input logic                                                        dma_rr_hin_req_ready,
    input logic       [     AddrW-1:0]                                 rr_dma_hin_req_addr,
    input logic       [ DmaBeatsW-1:0]                                 rr_dma_hin_req_beats,
    input logic                                                        rr_dma_hout_req_valid,
    input logic                                                        dma_rr_hout_req_ready,
    input logic       [     AddrW-1:0]                                 rr_dma_hout_req_addr,
    input logic       [ DmaBeatsW-1:0]                                 rr_dma_hout_req_beats,
    input logic                                                        rr_dma_hout_valid,
    input logic                                                        dma_rr_hout_ready,
    input logic       [  AxiDataW-1:0]                                 rr_dma_hout_data,
    input logic       [AxiDataW/8-1:0]                                 rr_dma_hout_strb,
    input logic                                                        rr_dma_hout_last,
    input logic                                                        dma_rr_hout_rsp_valid,
    input logic       [           2:0][             1:0][ NumSiso-1:0] rr_cb_wr_en,
    input logic                                                        rr_cb_tail_wr_en,
    input logic       [           2:0][SubblockCols-1:0]               buf_wr_en,
    input logic       [           2:0][SubblockCols-1:0][BufAddrW-1:0] buf_wr_addr,
    input logic       [           2:0][SubblockCols-1:0]               buf_rd_en,
    input logic       [           2:0][SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input logic                                                        walk_lanes_valid,
    input logic       [           1:0]                                 walk_mode,
    input logic       [AxiDataW/8-1:0]                                 walk_group,
    input logic       [AxiDataW/8-1:0]                                 walk_consume,
    input logic       [           2:0][SubblockCols-1:0]               walk_bank_wr,
    input logic       [           2:0][SubblockCols-1:0]               walk_bank_rd
);

  localparam int unsigned ByteShift = $clog2(AxiDataW / 8);
  localparam int unsigned CountW = 16;

  logic checks_on_q;
  logic job_open_q;
  logic [JobSlotW-1:0] job_slot_q;
  logic [1:0] tails_q;
  logic [CountW-1:0] hout_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
      job_open_q <= 1'b0;
      job_slot_q <= '0;
      tails_q <= '0;
      hout_pending_q <= '0;
    end else begin
      checks_on_q <= 1'b1;
      if (ctx_rr_job_valid && rr_ctx_job_ready) begin
        job_open_q <= 1'b1;
        job_slot_q <= ctx_rr_job.slot;
        tails_q <= '0;
      end else if (rr_ctx_done_valid) begin
        job_open_q <= 1'b0;
      end
      if (rr_cb_tail_wr_en) begin
        tails_q <= tails_q + 2'd1;
      end
      hout_pending_q <= hout_pending_q + CountW'(rr_dma_hout_req_valid && dma_rr_hout_req_ready) -
          CountW'(dma_rr_hout_rsp_valid);
    end
  end

  // Jobs and reports
  a_done_for_open_job :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid |-> job_open_q && (rr_ctx_done.slot == job_slot_q));

  a_one_job_at_a_time :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_job_ready |-> !job_open_q || rr_ctx_done_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid |=> !rr_ctx_done_valid);

  a_one_tail_per_job :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid |-> (rr_ctx_done.dma_error ? tails_q <= 2'd1 : tails_q == 2'd1));

  a_writes_in_job :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      ((rr_cb_wr_en != '0) || rr_cb_tail_wr_en || (buf_wr_en != '0)) |-> job_open_q);

  // HARQ-in never overtakes an earlier HARQ-out write
  a_harq_order :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hin_req_valid |-> hout_pending_q == '0);

  a_hout_response_expected :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      dma_rr_hout_rsp_valid |-> hout_pending_q != '0);

  // Request handshakes
  a_llr_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_llr_req_valid && !dma_rr_llr_req_ready |=> rr_dma_llr_req_valid &&
      $stable(
      rr_dma_llr_req_addr
  ) && $stable(
      rr_dma_llr_req_beats
  ));

  a_hin_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hin_req_valid && !dma_rr_hin_req_ready |=> rr_dma_hin_req_valid &&
      $stable(
      rr_dma_hin_req_addr
  ) && $stable(
      rr_dma_hin_req_beats
  ));

  a_hout_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hout_req_valid && !dma_rr_hout_req_ready |=> rr_dma_hout_req_valid &&
      $stable(
      rr_dma_hout_req_addr
  ) && $stable(
      rr_dma_hout_req_beats
  ));

  a_hout_data_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hout_valid && !dma_rr_hout_ready |=> rr_dma_hout_valid &&
      $stable(
      rr_dma_hout_data
  ) && $stable(
      rr_dma_hout_strb
  ) && $stable(
      rr_dma_hout_last
  ));

  a_req_shape :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (rr_dma_llr_req_valid |-> rr_dma_llr_req_beats != '0 &&
          rr_dma_llr_req_addr[ByteShift-1:0] == '0) and
      (rr_dma_hin_req_valid |-> rr_dma_hin_req_beats != '0 &&
          rr_dma_hin_req_addr[ByteShift-1:0] == '0) and
      (rr_dma_hout_req_valid |-> rr_dma_hout_req_beats != '0 &&
          rr_dma_hout_req_addr[ByteShift-1:0] == '0));

  // Every lane of a group found its own bank; later passes touch only the lanes they add to
  logic [AxiDataW/8-1:0] walk_lanes;

  assign walk_lanes = (walk_mode == 2'd1) ? walk_consume : walk_group;

  a_walk_banks :
  assert property (@(posedge clk) disable iff (!checks_on_q) walk_lanes_valid |-> $countones(
      walk_lanes
  ) == $countones(
      walk_bank_wr | walk_bank_rd
  ));

  // A read and a write never meet on one buffer word
  for (genvar array = 0; array < 3; array++) begin : g_array
    for (genvar bank = 0; bank < SubblockCols; bank++) begin : g_bank
      a_no_read_during_write :
      assert property (@(posedge clk) disable iff (!checks_on_q)
          buf_wr_en[array][bank] && buf_rd_en[array][bank] |->
          buf_wr_addr[array][bank] != buf_rd_addr[array][bank]);
    end
  end

  // Chunks are whole step pairs and every stream writes the same steps
  a_cb_halves :
  assert property (@(posedge clk) disable iff (!checks_on_q) $countones(
      rr_cb_wr_en[0][0]
  ) == $countones(
      rr_cb_wr_en[0][1]
  ));

  a_cb_streams :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (rr_cb_wr_en[1] == rr_cb_wr_en[0]) && (rr_cb_wr_en[2] == rr_cb_wr_en[0]));

endmodule

bind mct_rate_recovery mct_rate_recovery_checker #(
    .NumSiso (NumSiso),
    .AxiDataW(AxiDataW),
    .BufAddrW(BufAddrW)
) u_rate_recovery_checker (
    .*,
    .walk_lanes_valid(u_walk.s5_valid_q),
    .walk_mode       (u_walk.s5_tag_q.mode),
    .walk_group      (u_walk.s5_group_q),
    .walk_consume    (u_walk.s5_consume_q),
    .walk_bank_wr    (u_walk.bank_wr),
    .walk_bank_rd    (u_walk.bank_rd)
);

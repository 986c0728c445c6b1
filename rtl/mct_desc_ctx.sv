// Descriptor and context unit.
// Every queue gets its head descriptor prefetched and validated, and the
// queue manager accepts heads from here. Decode jobs go to the job table,
// which prepares them for rate recovery and the decoder, encode jobs go to
// the encoder table, and refused and unreadable descriptors only wait for
// their turn to complete. Completions keep acceptance order within each
// queue and are otherwise written as soon as they are ready.
module mct_desc_ctx
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumSiso   = 16,
    parameter int unsigned NumQueues = 8,
    parameter int unsigned AxiDataW  = 256
) (
    input logic clk,
    input logic rst_n,

    // Queue manager
    input  logic        [   NumQueues-1:0]               regs_ctx_enable,
    input  logic        [   NumQueues-1:0][   AddrW-1:0] regs_ctx_sq_base,
    input  logic        [   NumQueues-1:0][         3:0] regs_ctx_sq_size_log2,
    input  logic        [   NumQueues-1:0][RingIdxW-1:0] regs_ctx_sq_tail,
    input  logic        [   NumQueues-1:0]               regs_ctx_sq_clear,
    output logic        [   NumQueues-1:0][RingIdxW-1:0] ctx_regs_sq_head,
    output logic        [   NumQueues-1:0]               ctx_regs_head_valid,
    output head_class_e [   NumQueues-1:0]               ctx_regs_head_class,
    output logic        [   NumQueues-1:0]               ctx_regs_fetch_busy,
    output logic                                         ctx_regs_room_decode,
    output logic                                         ctx_regs_room_encode,
    input  logic                                         regs_ctx_accept_valid,
    input  logic        [    QueueIdW-1:0]               regs_ctx_accept_queue,
    input  logic                                         regs_ctx_accept_flush,
    input  logic        [   NumQueues-1:0]               regs_ctx_abort,
    input  logic        [   NumQueues-1:0]               regs_ctx_flush,
    output logic                                         ctx_regs_cpl_valid,
    input  logic                                         ctx_regs_cpl_ready,
    output logic        [    QueueIdW-1:0]               ctx_regs_cpl_queue,
    output cpl_t                                         ctx_regs_cpl,
    output code_e                                        ctx_regs_cpl_code,
    output logic                                         ctx_regs_idle,
    input  logic        [        CrcW-1:0]               regs_ctx_crc_poly1,
    input  logic        [        CrcW-1:0]               regs_ctx_crc_poly2,
    input  logic        [SubblockCols-1:0][         4:0] regs_ctx_colperm,

    // Descriptor read client
    output logic                 ctx_dma_desc_req_valid,
    input  logic                 dma_ctx_desc_req_ready,
    output logic [    AddrW-1:0] ctx_dma_desc_req_addr,
    output logic [DmaBeatsW-1:0] ctx_dma_desc_req_beats,
    input  logic                 dma_ctx_desc_valid,
    output logic                 ctx_dma_desc_ready,
    input  logic [ AxiDataW-1:0] dma_ctx_desc_data,
    input  logic                 dma_ctx_desc_last,
    input  logic [          1:0] dma_ctx_desc_resp,

    // Code block buffer and rate recovery
    output logic                      ctx_cb_alloc_valid,
    input  logic                      cb_ctx_alloc_ready,
    output logic       [ CbAddrW-1:0] ctx_cb_alloc_words,
    input  logic       [ CbAddrW-1:0] cb_ctx_alloc_base,
    output logic                      ctx_rr_job_valid,
    input  logic                      rr_ctx_job_ready,
    output rr_job_t                   ctx_rr_job,
    input  logic                      rr_ctx_done_valid,
    input  rr_result_t                rr_ctx_done,
    output logic       [JobSlots-1:0] ctx_rr_abort,

    // Decoder
    output logic                       ctx_dec_cfg_valid,
    output dec_cfg_t                   ctx_dec_cfg,
    output logic                       ctx_dec_pending,
    input  logic                       dec_ctx_commit,
    input  logic                       dec_ctx_result_valid,
    input  dec_result_t                dec_ctx_result,
    output logic        [JobSlots-1:0] ctx_dec_abort,

    // Encoder
    output logic                       ctx_enc_job_valid,
    input  logic                       enc_ctx_job_ready,
    output enc_job_t                   ctx_enc_job,
    input  logic                       enc_ctx_done_valid,
    input  enc_result_t                enc_ctx_done,
    output logic        [EncSlots-1:0] ctx_enc_abort
);

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_FETCHING,
    SLOT_WAITING,
    SLOT_HELD
  } slot_state_e;

  // Head prefetch
  logic        [NumQueues-1:0]               fetch_want;
  logic                                      fetch_issue_valid;
  logic        [ QueueIdW-1:0]               fetch_issue_queue;
  logic                                      fetched_valid;
  logic                                      fetched_ready;
  logic        [ QueueIdW-1:0]               fetched_queue;
  desc_t                                     fetched_desc;
  logic                                      fetched_error;

  slot_state_e [NumQueues-1:0]               head_state_q;
  logic        [NumQueues-1:0]               head_error_q;
  logic        [NumQueues-1:0]               head_fetch_error_q;
  logic        [NumQueues-1:0][         7:0] head_reason_q;
  ctx_desc_t                                 head_desc_q        [NumQueues];
  logic        [NumQueues-1:0][RingIdxW-1:0] index_mask;
  logic        [NumQueues-1:0][RingIdxW-1:0] sq_head_next;

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_want
    assign fetch_want[queue_index] = regs_ctx_enable[queue_index] &&
        !regs_ctx_flush[queue_index] && (head_state_q[queue_index] == SLOT_EMPTY) &&
        (ctx_regs_sq_head[queue_index] != regs_ctx_sq_tail[queue_index]);
    assign index_mask[queue_index] =
        (RingIdxW'(2) << regs_ctx_sq_size_log2[queue_index]) - RingIdxW'(1);
    assign sq_head_next[queue_index] =
        (ctx_regs_sq_head[queue_index] + 1'b1) & index_mask[queue_index];
  end

  mct_desc_ctx_fetch #(
      .NumQueues(NumQueues),
      .AxiDataW (AxiDataW)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fetch_want            (fetch_want),
      .regs_ctx_sq_base      (regs_ctx_sq_base),
      .regs_ctx_sq_size_log2 (regs_ctx_sq_size_log2),
      .sq_head               (ctx_regs_sq_head),
      .fetch_issue_valid     (fetch_issue_valid),
      .fetch_issue_queue     (fetch_issue_queue),
      .ctx_dma_desc_req_valid(ctx_dma_desc_req_valid),
      .dma_ctx_desc_req_ready(dma_ctx_desc_req_ready),
      .ctx_dma_desc_req_addr (ctx_dma_desc_req_addr),
      .ctx_dma_desc_req_beats(ctx_dma_desc_req_beats),
      .dma_ctx_desc_valid    (dma_ctx_desc_valid),
      .ctx_dma_desc_ready    (ctx_dma_desc_ready),
      .dma_ctx_desc_data     (dma_ctx_desc_data),
      .dma_ctx_desc_last     (dma_ctx_desc_last),
      .dma_ctx_desc_resp     (dma_ctx_desc_resp),
      .fetched_valid         (fetched_valid),
      .fetched_ready         (fetched_ready),
      .fetched_queue         (fetched_queue),
      .fetched_desc          (fetched_desc),
      .fetched_error         (fetched_error)
  );

  // Validation
  logic                       head_load_valid;
  logic        [QueueIdW-1:0] head_load_queue;
  ctx_desc_t                  head_load_desc;
  logic                       check_done_valid;
  logic        [QueueIdW-1:0] check_done_queue;
  head_class_e                check_done_class;
  logic                       check_done_fetch_error;
  logic        [         7:0] check_done_reason;
  ctx_db_t                    check_done_db;

  mct_desc_ctx_check u_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fetched_valid         (fetched_valid),
      .fetched_ready         (fetched_ready),
      .fetched_queue         (fetched_queue),
      .fetched_desc          (fetched_desc),
      .fetched_error         (fetched_error),
      .head_load_valid       (head_load_valid),
      .head_load_queue       (head_load_queue),
      .head_load_desc        (head_load_desc),
      .check_done_valid      (check_done_valid),
      .check_done_queue      (check_done_queue),
      .check_done_class      (check_done_class),
      .check_done_fetch_error(check_done_fetch_error),
      .check_done_reason     (check_done_reason),
      .check_done_db         (check_done_db)
  );

  // A refused head shows only once its queue has room to keep its
  // completion, so a held head never has to be withdrawn.
  logic        [NumQueues-1:0] error_room;

  // Head state per queue
  logic                        accept;
  logic                        accept_flush;
  logic        [ QueueIdW-1:0] accept_queue;
  logic        [RingSlotW-1:0] accept_sq_index;
  head_class_e                 accept_class;
  logic                        accept_error_head;
  ctx_desc_t                   accept_desc;
  logic                        accept_fetch_error;
  logic        [          7:0] accept_reason;

  assign accept = regs_ctx_accept_valid && !regs_ctx_accept_flush;
  assign accept_flush = regs_ctx_accept_valid && regs_ctx_accept_flush;
  assign accept_queue = regs_ctx_accept_queue;

  always_comb begin
    logic [RingIdxW-1:0] slot_mask;
    slot_mask = '0;
    accept_class = HEAD_ERROR;
    accept_error_head = 1'b0;
    accept_desc = '0;
    accept_fetch_error = 1'b0;
    accept_reason = '0;
    accept_sq_index = '0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (accept_queue == QueueIdW'(queue_index)) begin
        slot_mask = (RingIdxW'(1) << regs_ctx_sq_size_log2[queue_index]) - RingIdxW'(1);
        accept_sq_index = RingSlotW'(ctx_regs_sq_head[queue_index] & slot_mask);
        accept_class = ctx_regs_head_class[queue_index];
        accept_error_head = head_error_q[queue_index];
        accept_desc = head_desc_q[queue_index];
        accept_fetch_error = head_fetch_error_q[queue_index];
        accept_reason = head_reason_q[queue_index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        head_state_q[queue_index] <= SLOT_EMPTY;
        head_error_q[queue_index] <= 1'b0;
        ctx_regs_sq_head[queue_index] <= '0;
      end
    end else begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        logic accepted;
        accepted = regs_ctx_accept_valid && (accept_queue == QueueIdW'(queue_index));
        case (head_state_q[queue_index])
          SLOT_EMPTY: begin
            if (fetch_issue_valid && fetch_issue_queue == QueueIdW'(queue_index)) begin
              head_state_q[queue_index] <= SLOT_FETCHING;
            end
          end
          SLOT_FETCHING: begin
            if (check_done_valid && check_done_queue == QueueIdW'(queue_index)) begin
              head_state_q[queue_index] <=
                  (check_done_class == HEAD_ERROR) ? SLOT_WAITING : SLOT_HELD;
              head_error_q[queue_index] <= (check_done_class == HEAD_ERROR);
            end
          end
          SLOT_WAITING: begin
            // A flush drops a refused head that is not shown yet
            if (regs_ctx_flush[queue_index]) begin
              head_state_q[queue_index] <= SLOT_EMPTY;
            end else if (error_room[queue_index]) begin
              head_state_q[queue_index] <= SLOT_HELD;
            end
          end
          default: begin
            if (accepted) begin
              head_state_q[queue_index] <= SLOT_EMPTY;
            end
          end
        endcase
        // A flush acceptance finds the head empty or held, never in flight
        if (accepted) begin
          ctx_regs_sq_head[queue_index] <= sq_head_next[queue_index];
        end
        // Ring moves are accepted only while drained, so no head is held or in flight here
        if (regs_ctx_sq_clear[queue_index]) begin
          ctx_regs_sq_head[queue_index] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (head_load_valid && head_load_queue == QueueIdW'(queue_index)) begin
        head_desc_q[queue_index] <= head_load_desc;
      end
      if (check_done_valid && check_done_queue == QueueIdW'(queue_index)) begin
        head_desc_q[queue_index].db <= check_done_db;
        ctx_regs_head_class[queue_index] <= check_done_class;
        head_fetch_error_q[queue_index] <= check_done_fetch_error;
        head_reason_q[queue_index] <= check_done_reason;
      end
    end
  end

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_status
    assign ctx_regs_head_valid[queue_index] = (head_state_q[queue_index] == SLOT_HELD);
    assign ctx_regs_fetch_busy[queue_index] = (head_state_q[queue_index] == SLOT_FETCHING) ||
        (head_state_q[queue_index] == SLOT_WAITING);
  end

  logic accept_decode;
  logic accept_encode;

  assign accept_decode = accept && !accept_error_head && (accept_class == HEAD_DECODE);
  assign accept_encode = accept && !accept_error_head && (accept_class == HEAD_ENCODE);

  // Job table, setup and the decoder side
  logic                                jobs_room;
  logic                                jobs_empty;
  logic       [JobSlotW-1:0]           jobs_accept_slot;
  logic                                setup_start_valid;
  logic                                setup_start_ready;
  logic       [      KW-1:0]           setup_k;
  logic       [      KW-1:0]           setup_f1;
  logic       [      KW-1:0]           setup_f2;
  logic       [    NcbW-1:0]           setup_ncb;
  logic       [     RvW-1:0]           setup_rv;
  code_e                               setup_code;
  logic       [         3:0][DbNW-1:0] setup_increment;
  logic                                setup_done_valid;
  ctx_setup_t                          setup_result;
  logic       [JobSlots-1:0]           decode_ready;
  logic       [JobSlotW-1:0]           decode_read_slot;
  cpl_t                                decode_read_cpl;
  code_e                               decode_read_code;
  logic                                decode_taken;

  mct_desc_ctx_setup #(
      .NumSiso(NumSiso)
  ) u_setup (
      .clk              (clk),
      .rst_n            (rst_n),
      .setup_start_valid(setup_start_valid),
      .setup_start_ready(setup_start_ready),
      .setup_k          (setup_k),
      .setup_f1         (setup_f1),
      .setup_f2         (setup_f2),
      .setup_ncb        (setup_ncb),
      .setup_rv         (setup_rv),
      .setup_code       (setup_code),
      .setup_increment  (setup_increment),
      .setup_done_valid (setup_done_valid),
      .setup_result     (setup_result)
  );

  mct_desc_ctx_jobs #(
      .NumQueues(NumQueues)
  ) u_jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_valid        (accept_decode),
      .accept_queue        (accept_queue),
      .accept_sq_index     (accept_sq_index),
      .accept_desc         (accept_desc),
      .accept_slot         (jobs_accept_slot),
      .regs_ctx_abort      (regs_ctx_abort),
      .regs_ctx_crc_poly1  (regs_ctx_crc_poly1),
      .regs_ctx_crc_poly2  (regs_ctx_crc_poly2),
      .regs_ctx_colperm    (regs_ctx_colperm),
      .jobs_room           (jobs_room),
      .jobs_empty          (jobs_empty),
      .setup_start_valid   (setup_start_valid),
      .setup_start_ready   (setup_start_ready),
      .setup_k             (setup_k),
      .setup_f1            (setup_f1),
      .setup_f2            (setup_f2),
      .setup_ncb           (setup_ncb),
      .setup_rv            (setup_rv),
      .setup_code          (setup_code),
      .setup_increment     (setup_increment),
      .setup_done_valid    (setup_done_valid),
      .setup_result        (setup_result),
      .ctx_cb_alloc_valid  (ctx_cb_alloc_valid),
      .cb_ctx_alloc_ready  (cb_ctx_alloc_ready),
      .ctx_cb_alloc_words  (ctx_cb_alloc_words),
      .cb_ctx_alloc_base   (cb_ctx_alloc_base),
      .ctx_rr_job_valid    (ctx_rr_job_valid),
      .rr_ctx_job_ready    (rr_ctx_job_ready),
      .ctx_rr_job          (ctx_rr_job),
      .rr_ctx_done_valid   (rr_ctx_done_valid),
      .rr_ctx_done         (rr_ctx_done),
      .ctx_rr_abort        (ctx_rr_abort),
      .ctx_dec_cfg_valid   (ctx_dec_cfg_valid),
      .ctx_dec_cfg         (ctx_dec_cfg),
      .ctx_dec_pending     (ctx_dec_pending),
      .dec_ctx_commit      (dec_ctx_commit),
      .dec_ctx_result_valid(dec_ctx_result_valid),
      .dec_ctx_result      (dec_ctx_result),
      .ctx_dec_abort       (ctx_dec_abort),
      .cpl_ready           (decode_ready),
      .cpl_read_slot       (decode_read_slot),
      .cpl_read            (decode_read_cpl),
      .cpl_read_code       (decode_read_code),
      .cpl_taken           (decode_taken)
  );

  // Encoder table
  logic                 enc_room;
  logic                 enc_empty;
  logic  [EncSlotW-1:0] enc_accept_slot;
  logic  [EncSlots-1:0] encode_ready;
  logic  [EncSlotW-1:0] encode_read_slot;
  cpl_t                 encode_read_cpl;
  code_e                encode_read_code;
  logic                 encode_taken;

  mct_desc_ctx_enc #(
      .NumQueues(NumQueues)
  ) u_enc (
      .clk               (clk),
      .rst_n             (rst_n),
      .accept_valid      (accept_encode),
      .accept_queue      (accept_queue),
      .accept_sq_index   (accept_sq_index),
      .accept_desc       (accept_desc),
      .accept_slot       (enc_accept_slot),
      .regs_ctx_abort    (regs_ctx_abort),
      .regs_ctx_colperm  (regs_ctx_colperm),
      .enc_room          (enc_room),
      .enc_empty         (enc_empty),
      .ctx_enc_job_valid (ctx_enc_job_valid),
      .enc_ctx_job_ready (enc_ctx_job_ready),
      .ctx_enc_job       (ctx_enc_job),
      .ctx_enc_abort     (ctx_enc_abort),
      .enc_ctx_done_valid(enc_ctx_done_valid),
      .enc_ctx_done      (enc_ctx_done),
      .cpl_ready         (encode_ready),
      .cpl_read_slot     (encode_read_slot),
      .cpl_read          (encode_read_cpl),
      .cpl_read_code     (encode_read_code),
      .cpl_taken         (encode_taken)
  );

  assign ctx_regs_room_decode = jobs_room;
  assign ctx_regs_room_encode = enc_room;

  // Completion order per queue
  order_entry_t accept_entry;
  ctx_error_t   accept_error;
  logic         retire_empty;

  always_comb begin
    accept_entry = '0;
    if (accept_decode) begin
      accept_entry.kind  = ENTRY_DECODE;
      accept_entry.index = jobs_accept_slot;
    end else if (accept_encode) begin
      accept_entry.kind  = ENTRY_ENCODE;
      accept_entry.index = JobSlotW'(enc_accept_slot);
    end else begin
      accept_entry.kind = ENTRY_ERROR;
    end
    accept_error = '{
        fetch_error: accept_fetch_error,
        encode: accept_desc.encode,
        reason: accept_reason,
        tag: accept_desc.tag,
        sq_index: accept_sq_index,
        k: accept_desc.k
    };
  end

  mct_desc_ctx_retire #(
      .NumQueues(NumQueues)
  ) u_retire (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accept_valid         (regs_ctx_accept_valid),
      .accept_flush         (accept_flush),
      .accept_queue         (accept_queue),
      .accept_entry         (accept_entry),
      .accept_error         (accept_error),
      .accept_sq_index      (accept_sq_index),
      .regs_ctx_sq_size_log2(regs_ctx_sq_size_log2),
      .error_room           (error_room),
      .retire_empty         (retire_empty),
      .decode_ready         (decode_ready),
      .decode_read_slot     (decode_read_slot),
      .decode_read_cpl      (decode_read_cpl),
      .decode_read_code     (decode_read_code),
      .decode_taken         (decode_taken),
      .encode_ready         (encode_ready),
      .encode_read_slot     (encode_read_slot),
      .encode_read_cpl      (encode_read_cpl),
      .encode_read_code     (encode_read_code),
      .encode_taken         (encode_taken),
      .ctx_regs_cpl_valid   (ctx_regs_cpl_valid),
      .ctx_regs_cpl_ready   (ctx_regs_cpl_ready),
      .ctx_regs_cpl_queue   (ctx_regs_cpl_queue),
      .ctx_regs_cpl         (ctx_regs_cpl),
      .ctx_regs_cpl_code    (ctx_regs_cpl_code)
  );

  assign ctx_regs_idle = retire_empty && jobs_empty && enc_empty;

endmodule

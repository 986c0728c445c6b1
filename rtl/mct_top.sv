// Microcline-TDEC turbo encoder and decoder subsystem top level
//
// We keep this level to wiring only: the register file and queue manager, the
// context unit, the DMA master, rate recovery, the code block buffer, the
// decoder core and the encoder.
module mct_top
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

    // AXI4 master, write address
    output logic [AxiIdW-1:0] m_axi_awid,
    output logic [ AddrW-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic [       3:0] m_axi_awcache,
    output logic [       2:0] m_axi_awprot,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,

    // AXI4 master, write data
    output logic [  AxiDataW-1:0] m_axi_wdata,
    output logic [AxiDataW/8-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    // AXI4 master, write response
    input  logic [AxiIdW-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,

    // AXI4 master, read address
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [ AddrW-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,

    // AXI4 master, read data
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    output logic irq
);

  localparam int unsigned StrbW = AxiDataW / 8;
  localparam int unsigned Streams = 3;
  localparam int unsigned Halves = 2;

  logic rst_sync_n;

  // Queue manager and context unit
  logic [NumQueues-1:0] regs_ctx_enable;
  logic [NumQueues-1:0][AddrW-1:0] regs_ctx_sq_base;
  logic [NumQueues-1:0][3:0] regs_ctx_sq_size_log2;
  logic [NumQueues-1:0][RingIdxW-1:0] regs_ctx_sq_tail;
  logic [NumQueues-1:0] regs_ctx_sq_clear;
  logic [NumQueues-1:0][RingIdxW-1:0] ctx_regs_sq_head;
  logic [NumQueues-1:0] ctx_regs_head_valid;
  head_class_e [NumQueues-1:0] ctx_regs_head_class;
  logic [NumQueues-1:0] ctx_regs_fetch_busy;
  logic ctx_regs_room_decode;
  logic ctx_regs_room_encode;
  logic regs_ctx_accept_valid;
  logic [QueueIdW-1:0] regs_ctx_accept_queue;
  logic regs_ctx_accept_flush;
  logic [NumQueues-1:0] regs_ctx_abort;
  logic [NumQueues-1:0] regs_ctx_flush;
  logic ctx_regs_cpl_valid;
  logic ctx_regs_cpl_ready;
  logic [QueueIdW-1:0] ctx_regs_cpl_queue;
  cpl_t ctx_regs_cpl;
  code_e ctx_regs_cpl_code;
  logic ctx_regs_idle;
  logic [CrcW-1:0] regs_ctx_crc_poly1;
  logic [CrcW-1:0] regs_ctx_crc_poly2;
  logic [SubblockCols-1:0][4:0] regs_ctx_colperm;

  // Decoder status towards the queue manager
  logic [NumSiso-1:0] regs_dec_fence_mask;
  logic [NumSiso-1:0] dec_regs_fence_ack;
  logic dec_regs_perf_busy;
  logic dec_regs_perf_block;
  logic dec_regs_perf_idle_ready;
  logic dec_regs_perf_idle_not_ready;
  logic dec_regs_perf_drain_wait;
  logic [$clog2(pack_segments(NumSiso) + 1)-1:0] dec_regs_perf_blocks;
  logic [$clog2(NumSiso + 1)-1:0] dec_regs_perf_engines;
  logic dma_regs_idle;

  // Context unit, rate recovery, code block buffer and decoder
  logic ctx_cb_alloc_valid;
  logic cb_ctx_alloc_ready;
  logic [CbAddrW-1:0] ctx_cb_alloc_words;
  logic [CbAddrW-1:0] cb_ctx_alloc_base;
  logic ctx_rr_job_valid;
  logic rr_ctx_job_ready;
  rr_job_t ctx_rr_job;
  logic rr_ctx_done_valid;
  rr_result_t rr_ctx_done;
  logic ctx_dec_cfg_valid;
  dec_cfg_t ctx_dec_cfg;
  logic ctx_dec_pending;
  logic dec_ctx_commit;
  logic dec_ctx_result_valid;
  dec_result_t dec_ctx_result;
  logic dec_cb_release_valid;
  logic [CbAddrW-1:0] dec_cb_release_words;
  logic [JobSlots-1:0] ctx_rr_abort;
  logic [JobSlots-1:0] ctx_dec_abort;

  // Context unit and encoder
  logic ctx_enc_job_valid;
  logic enc_ctx_job_ready;
  enc_job_t ctx_enc_job;
  logic enc_ctx_done_valid;
  enc_result_t enc_ctx_done;
  logic [EncSlots-1:0] ctx_enc_abort;

  // Code block buffer ports
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0] rr_cb_wr_en;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] rr_cb_wr_addr;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][ChW-1:0] rr_cb_wr_data;
  logic rr_cb_tail_wr_en;
  logic [JobSlotW-1:0] rr_cb_tail_wr_slot;
  tail_llr_t rr_cb_tail_wr_data;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0] dec_cb_rd_en;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] dec_cb_rd_addr;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][ChW-1:0] cb_dec_rd_data;
  logic [JobSlotW-1:0] dec_cb_tail_rd_slot;
  tail_llr_t cb_dec_tail_rd_data;

  // DMA read clients
  logic [DmaReadClients-1:0] clients_dma_rd_req_valid;
  logic [DmaReadClients-1:0] dma_clients_rd_req_ready;
  logic [DmaReadClients-1:0][AddrW-1:0] clients_dma_rd_req_addr;
  logic [DmaReadClients-1:0][DmaBeatsW-1:0] clients_dma_rd_req_beats;
  logic [DmaReadClients-1:0] dma_clients_rd_valid;
  logic [DmaReadClients-1:0] clients_dma_rd_ready;
  logic [DmaReadClients-1:0][AxiDataW-1:0] dma_clients_rd_data;
  logic [DmaReadClients-1:0] dma_clients_rd_last;
  logic [DmaReadClients-1:0][1:0] dma_clients_rd_resp;

  // DMA write clients
  logic [DmaWriteClients-1:0] clients_dma_wr_req_valid;
  logic [DmaWriteClients-1:0] dma_clients_wr_req_ready;
  logic [DmaWriteClients-1:0][AddrW-1:0] clients_dma_wr_req_addr;
  logic [DmaWriteClients-1:0][DmaBeatsW-1:0] clients_dma_wr_req_beats;
  logic [DmaWriteClients-1:0] clients_dma_wr_valid;
  logic [DmaWriteClients-1:0] dma_clients_wr_ready;
  logic [DmaWriteClients-1:0][AxiDataW-1:0] clients_dma_wr_data;
  logic [DmaWriteClients-1:0][StrbW-1:0] clients_dma_wr_strb;
  logic [DmaWriteClients-1:0] clients_dma_wr_last;
  logic [DmaWriteClients-1:0] dma_clients_wr_rsp_valid;
  logic [DmaWriteClients-1:0][1:0] dma_clients_wr_rsp_resp;

  // Reset release
  mct_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Register file and queue manager
  mct_regs_queues #(
      .NumSiso  (NumSiso),
      .NumQueues(NumQueues),
      .AxiDataW (AxiDataW)
  ) u_regs_queues (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .paddr                       (paddr),
      .psel                        (psel),
      .penable                     (penable),
      .pwrite                      (pwrite),
      .pwdata                      (pwdata),
      .pstrb                       (pstrb),
      .pprot                       (pprot),
      .pready                      (pready),
      .prdata                      (prdata),
      .pslverr                     (pslverr),
      .regs_ctx_enable             (regs_ctx_enable),
      .regs_ctx_sq_base            (regs_ctx_sq_base),
      .regs_ctx_sq_size_log2       (regs_ctx_sq_size_log2),
      .regs_ctx_sq_tail            (regs_ctx_sq_tail),
      .regs_ctx_sq_clear           (regs_ctx_sq_clear),
      .ctx_regs_sq_head            (ctx_regs_sq_head),
      .ctx_regs_head_valid         (ctx_regs_head_valid),
      .ctx_regs_head_class         (ctx_regs_head_class),
      .ctx_regs_fetch_busy         (ctx_regs_fetch_busy),
      .ctx_regs_room_decode        (ctx_regs_room_decode),
      .ctx_regs_room_encode        (ctx_regs_room_encode),
      .regs_ctx_accept_valid       (regs_ctx_accept_valid),
      .regs_ctx_accept_queue       (regs_ctx_accept_queue),
      .regs_ctx_accept_flush       (regs_ctx_accept_flush),
      .regs_ctx_abort              (regs_ctx_abort),
      .regs_ctx_flush              (regs_ctx_flush),
      .ctx_regs_cpl_valid          (ctx_regs_cpl_valid),
      .ctx_regs_cpl_ready          (ctx_regs_cpl_ready),
      .ctx_regs_cpl_queue          (ctx_regs_cpl_queue),
      .ctx_regs_cpl                (ctx_regs_cpl),
      .ctx_regs_cpl_code           (ctx_regs_cpl_code),
      .ctx_regs_idle               (ctx_regs_idle),
      .regs_ctx_crc_poly1          (regs_ctx_crc_poly1),
      .regs_ctx_crc_poly2          (regs_ctx_crc_poly2),
      .regs_ctx_colperm            (regs_ctx_colperm),
      .regs_dec_fence_mask         (regs_dec_fence_mask),
      .dec_regs_fence_ack          (dec_regs_fence_ack),
      .dec_regs_perf_busy          (dec_regs_perf_busy),
      .dec_regs_perf_block         (dec_regs_perf_block),
      .dec_regs_perf_idle_ready    (dec_regs_perf_idle_ready),
      .dec_regs_perf_idle_not_ready(dec_regs_perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (dec_regs_perf_drain_wait),
      .dec_regs_perf_blocks        (dec_regs_perf_blocks),
      .dec_regs_perf_engines       (dec_regs_perf_engines),
      .dma_regs_idle               (dma_regs_idle),
      .regs_dma_cpl_req_valid      (clients_dma_wr_req_valid[WrClientCpl]),
      .dma_regs_cpl_req_ready      (dma_clients_wr_req_ready[WrClientCpl]),
      .regs_dma_cpl_req_addr       (clients_dma_wr_req_addr[WrClientCpl]),
      .regs_dma_cpl_req_beats      (clients_dma_wr_req_beats[WrClientCpl]),
      .regs_dma_cpl_valid          (clients_dma_wr_valid[WrClientCpl]),
      .dma_regs_cpl_ready          (dma_clients_wr_ready[WrClientCpl]),
      .regs_dma_cpl_data           (clients_dma_wr_data[WrClientCpl]),
      .regs_dma_cpl_strb           (clients_dma_wr_strb[WrClientCpl]),
      .regs_dma_cpl_last           (clients_dma_wr_last[WrClientCpl]),
      .dma_regs_cpl_rsp_valid      (dma_clients_wr_rsp_valid[WrClientCpl]),
      .dma_regs_cpl_rsp_resp       (dma_clients_wr_rsp_resp[WrClientCpl]),
      .irq                         (irq)
  );

  // Descriptor and context unit
  mct_desc_ctx #(
      .NumSiso  (NumSiso),
      .NumQueues(NumQueues),
      .AxiDataW (AxiDataW)
  ) u_desc_ctx (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_ctx_enable       (regs_ctx_enable),
      .regs_ctx_sq_base      (regs_ctx_sq_base),
      .regs_ctx_sq_size_log2 (regs_ctx_sq_size_log2),
      .regs_ctx_sq_tail      (regs_ctx_sq_tail),
      .regs_ctx_sq_clear     (regs_ctx_sq_clear),
      .ctx_regs_sq_head      (ctx_regs_sq_head),
      .ctx_regs_head_valid   (ctx_regs_head_valid),
      .ctx_regs_head_class   (ctx_regs_head_class),
      .ctx_regs_fetch_busy   (ctx_regs_fetch_busy),
      .ctx_regs_room_decode  (ctx_regs_room_decode),
      .ctx_regs_room_encode  (ctx_regs_room_encode),
      .regs_ctx_accept_valid (regs_ctx_accept_valid),
      .regs_ctx_accept_queue (regs_ctx_accept_queue),
      .regs_ctx_accept_flush (regs_ctx_accept_flush),
      .regs_ctx_abort        (regs_ctx_abort),
      .regs_ctx_flush        (regs_ctx_flush),
      .ctx_regs_cpl_valid    (ctx_regs_cpl_valid),
      .ctx_regs_cpl_ready    (ctx_regs_cpl_ready),
      .ctx_regs_cpl_queue    (ctx_regs_cpl_queue),
      .ctx_regs_cpl          (ctx_regs_cpl),
      .ctx_regs_cpl_code     (ctx_regs_cpl_code),
      .ctx_regs_idle         (ctx_regs_idle),
      .regs_ctx_crc_poly1    (regs_ctx_crc_poly1),
      .regs_ctx_crc_poly2    (regs_ctx_crc_poly2),
      .regs_ctx_colperm      (regs_ctx_colperm),
      .ctx_dma_desc_req_valid(clients_dma_rd_req_valid[RdClientDesc]),
      .dma_ctx_desc_req_ready(dma_clients_rd_req_ready[RdClientDesc]),
      .ctx_dma_desc_req_addr (clients_dma_rd_req_addr[RdClientDesc]),
      .ctx_dma_desc_req_beats(clients_dma_rd_req_beats[RdClientDesc]),
      .dma_ctx_desc_valid    (dma_clients_rd_valid[RdClientDesc]),
      .ctx_dma_desc_ready    (clients_dma_rd_ready[RdClientDesc]),
      .dma_ctx_desc_data     (dma_clients_rd_data[RdClientDesc]),
      .dma_ctx_desc_last     (dma_clients_rd_last[RdClientDesc]),
      .dma_ctx_desc_resp     (dma_clients_rd_resp[RdClientDesc]),
      .ctx_cb_alloc_valid    (ctx_cb_alloc_valid),
      .cb_ctx_alloc_ready    (cb_ctx_alloc_ready),
      .ctx_cb_alloc_words    (ctx_cb_alloc_words),
      .cb_ctx_alloc_base     (cb_ctx_alloc_base),
      .ctx_rr_job_valid      (ctx_rr_job_valid),
      .rr_ctx_job_ready      (rr_ctx_job_ready),
      .ctx_rr_job            (ctx_rr_job),
      .rr_ctx_done_valid     (rr_ctx_done_valid),
      .rr_ctx_done           (rr_ctx_done),
      .ctx_dec_cfg_valid     (ctx_dec_cfg_valid),
      .ctx_dec_cfg           (ctx_dec_cfg),
      .ctx_dec_pending       (ctx_dec_pending),
      .dec_ctx_commit        (dec_ctx_commit),
      .dec_ctx_result_valid  (dec_ctx_result_valid),
      .dec_ctx_result        (dec_ctx_result),
      .ctx_rr_abort          (ctx_rr_abort),
      .ctx_dec_abort         (ctx_dec_abort),
      .ctx_enc_job_valid     (ctx_enc_job_valid),
      .enc_ctx_job_ready     (enc_ctx_job_ready),
      .ctx_enc_job           (ctx_enc_job),
      .enc_ctx_done_valid    (enc_ctx_done_valid),
      .enc_ctx_done          (enc_ctx_done),
      .ctx_enc_abort         (ctx_enc_abort)
  );

  // AXI4 DMA master
  mct_axi_dma #(
      .AxiDataW(AxiDataW)
  ) u_axi_dma (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .clients_dma_rd_req_valid(clients_dma_rd_req_valid),
      .dma_clients_rd_req_ready(dma_clients_rd_req_ready),
      .clients_dma_rd_req_addr (clients_dma_rd_req_addr),
      .clients_dma_rd_req_beats(clients_dma_rd_req_beats),
      .dma_clients_rd_valid    (dma_clients_rd_valid),
      .clients_dma_rd_ready    (clients_dma_rd_ready),
      .dma_clients_rd_data     (dma_clients_rd_data),
      .dma_clients_rd_last     (dma_clients_rd_last),
      .dma_clients_rd_resp     (dma_clients_rd_resp),
      .clients_dma_wr_req_valid(clients_dma_wr_req_valid),
      .dma_clients_wr_req_ready(dma_clients_wr_req_ready),
      .clients_dma_wr_req_addr (clients_dma_wr_req_addr),
      .clients_dma_wr_req_beats(clients_dma_wr_req_beats),
      .clients_dma_wr_valid    (clients_dma_wr_valid),
      .dma_clients_wr_ready    (dma_clients_wr_ready),
      .clients_dma_wr_data     (clients_dma_wr_data),
      .clients_dma_wr_strb     (clients_dma_wr_strb),
      .clients_dma_wr_last     (clients_dma_wr_last),
      .dma_clients_wr_rsp_valid(dma_clients_wr_rsp_valid),
      .dma_clients_wr_rsp_resp (dma_clients_wr_rsp_resp),
      .dma_regs_idle           (dma_regs_idle),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awsize            (m_axi_awsize),
      .m_axi_awburst           (m_axi_awburst),
      .m_axi_awcache           (m_axi_awcache),
      .m_axi_awprot            (m_axi_awprot),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_arcache           (m_axi_arcache),
      .m_axi_arprot            (m_axi_arprot),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready)
  );

  // Rate recovery and HARQ combining
  mct_rate_recovery #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_rate_recovery (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctx_rr_job_valid     (ctx_rr_job_valid),
      .rr_ctx_job_ready     (rr_ctx_job_ready),
      .ctx_rr_job           (ctx_rr_job),
      .ctx_rr_abort         (ctx_rr_abort),
      .rr_ctx_done_valid    (rr_ctx_done_valid),
      .rr_ctx_done          (rr_ctx_done),
      .rr_dma_llr_req_valid (clients_dma_rd_req_valid[RdClientLlr]),
      .dma_rr_llr_req_ready (dma_clients_rd_req_ready[RdClientLlr]),
      .rr_dma_llr_req_addr  (clients_dma_rd_req_addr[RdClientLlr]),
      .rr_dma_llr_req_beats (clients_dma_rd_req_beats[RdClientLlr]),
      .dma_rr_llr_valid     (dma_clients_rd_valid[RdClientLlr]),
      .rr_dma_llr_ready     (clients_dma_rd_ready[RdClientLlr]),
      .dma_rr_llr_data      (dma_clients_rd_data[RdClientLlr]),
      .dma_rr_llr_last      (dma_clients_rd_last[RdClientLlr]),
      .dma_rr_llr_resp      (dma_clients_rd_resp[RdClientLlr]),
      .rr_dma_hin_req_valid (clients_dma_rd_req_valid[RdClientHarqIn]),
      .dma_rr_hin_req_ready (dma_clients_rd_req_ready[RdClientHarqIn]),
      .rr_dma_hin_req_addr  (clients_dma_rd_req_addr[RdClientHarqIn]),
      .rr_dma_hin_req_beats (clients_dma_rd_req_beats[RdClientHarqIn]),
      .dma_rr_hin_valid     (dma_clients_rd_valid[RdClientHarqIn]),
      .rr_dma_hin_ready     (clients_dma_rd_ready[RdClientHarqIn]),
      .dma_rr_hin_data      (dma_clients_rd_data[RdClientHarqIn]),
      .dma_rr_hin_last      (dma_clients_rd_last[RdClientHarqIn]),
      .dma_rr_hin_resp      (dma_clients_rd_resp[RdClientHarqIn]),
      .rr_dma_hout_req_valid(clients_dma_wr_req_valid[WrClientHarqOut]),
      .dma_rr_hout_req_ready(dma_clients_wr_req_ready[WrClientHarqOut]),
      .rr_dma_hout_req_addr (clients_dma_wr_req_addr[WrClientHarqOut]),
      .rr_dma_hout_req_beats(clients_dma_wr_req_beats[WrClientHarqOut]),
      .rr_dma_hout_valid    (clients_dma_wr_valid[WrClientHarqOut]),
      .dma_rr_hout_ready    (dma_clients_wr_ready[WrClientHarqOut]),
      .rr_dma_hout_data     (clients_dma_wr_data[WrClientHarqOut]),
      .rr_dma_hout_strb     (clients_dma_wr_strb[WrClientHarqOut]),
      .rr_dma_hout_last     (clients_dma_wr_last[WrClientHarqOut]),
      .dma_rr_hout_rsp_valid(dma_clients_wr_rsp_valid[WrClientHarqOut]),
      .dma_rr_hout_rsp_resp (dma_clients_wr_rsp_resp[WrClientHarqOut]),
      .rr_cb_wr_en          (rr_cb_wr_en),
      .rr_cb_wr_addr        (rr_cb_wr_addr),
      .rr_cb_wr_data        (rr_cb_wr_data),
      .rr_cb_tail_wr_en     (rr_cb_tail_wr_en),
      .rr_cb_tail_wr_slot   (rr_cb_tail_wr_slot),
      .rr_cb_tail_wr_data   (rr_cb_tail_wr_data)
  );

  // Code block buffer pool
  mct_cb_buffer #(
      .NumSiso(NumSiso)
  ) u_cb_buffer (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctx_cb_alloc_valid  (ctx_cb_alloc_valid),
      .cb_ctx_alloc_ready  (cb_ctx_alloc_ready),
      .ctx_cb_alloc_words  (ctx_cb_alloc_words),
      .cb_ctx_alloc_base   (cb_ctx_alloc_base),
      .dec_cb_release_valid(dec_cb_release_valid),
      .dec_cb_release_words(dec_cb_release_words),
      .rr_cb_wr_en         (rr_cb_wr_en),
      .rr_cb_wr_addr       (rr_cb_wr_addr),
      .rr_cb_wr_data       (rr_cb_wr_data),
      .rr_cb_tail_wr_en    (rr_cb_tail_wr_en),
      .rr_cb_tail_wr_slot  (rr_cb_tail_wr_slot),
      .rr_cb_tail_wr_data  (rr_cb_tail_wr_data),
      .dec_cb_rd_en        (dec_cb_rd_en),
      .dec_cb_rd_addr      (dec_cb_rd_addr),
      .cb_dec_rd_data      (cb_dec_rd_data),
      .dec_cb_tail_rd_slot (dec_cb_tail_rd_slot),
      .cb_dec_tail_rd_data (cb_dec_tail_rd_data)
  );

  // Decoder core
  mct_decoder #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_decoder (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .ctx_dec_cfg_valid           (ctx_dec_cfg_valid),
      .ctx_dec_cfg                 (ctx_dec_cfg),
      .ctx_dec_pending             (ctx_dec_pending),
      .ctx_dec_abort               (ctx_dec_abort),
      .dec_ctx_commit              (dec_ctx_commit),
      .dec_ctx_result_valid        (dec_ctx_result_valid),
      .dec_ctx_result              (dec_ctx_result),
      .dec_cb_rd_en                (dec_cb_rd_en),
      .dec_cb_rd_addr              (dec_cb_rd_addr),
      .cb_dec_rd_data              (cb_dec_rd_data),
      .dec_cb_tail_rd_slot         (dec_cb_tail_rd_slot),
      .cb_dec_tail_rd_data         (cb_dec_tail_rd_data),
      .dec_cb_release_valid        (dec_cb_release_valid),
      .dec_cb_release_words        (dec_cb_release_words),
      .dec_dma_out_req_valid       (clients_dma_wr_req_valid[WrClientDecOut]),
      .dma_dec_out_req_ready       (dma_clients_wr_req_ready[WrClientDecOut]),
      .dec_dma_out_req_addr        (clients_dma_wr_req_addr[WrClientDecOut]),
      .dec_dma_out_req_beats       (clients_dma_wr_req_beats[WrClientDecOut]),
      .dec_dma_out_valid           (clients_dma_wr_valid[WrClientDecOut]),
      .dma_dec_out_ready           (dma_clients_wr_ready[WrClientDecOut]),
      .dec_dma_out_data            (clients_dma_wr_data[WrClientDecOut]),
      .dec_dma_out_strb            (clients_dma_wr_strb[WrClientDecOut]),
      .dec_dma_out_last            (clients_dma_wr_last[WrClientDecOut]),
      .dma_dec_out_rsp_valid       (dma_clients_wr_rsp_valid[WrClientDecOut]),
      .dma_dec_out_rsp_resp        (dma_clients_wr_rsp_resp[WrClientDecOut]),
      .regs_dec_fence_mask         (regs_dec_fence_mask),
      .dec_regs_fence_ack          (dec_regs_fence_ack),
      .dec_regs_perf_busy          (dec_regs_perf_busy),
      .dec_regs_perf_block         (dec_regs_perf_block),
      .dec_regs_perf_idle_ready    (dec_regs_perf_idle_ready),
      .dec_regs_perf_idle_not_ready(dec_regs_perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (dec_regs_perf_drain_wait),
      .dec_regs_perf_blocks        (dec_regs_perf_blocks),
      .dec_regs_perf_engines       (dec_regs_perf_engines)
  );

  // Turbo encoder and rate matcher

  mct_encoder #(
      .AxiDataW(AxiDataW)
  ) u_encoder (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctx_enc_job_valid    (ctx_enc_job_valid),
      .enc_ctx_job_ready    (enc_ctx_job_ready),
      .ctx_enc_job          (ctx_enc_job),
      .enc_ctx_done_valid   (enc_ctx_done_valid),
      .enc_ctx_done         (enc_ctx_done),
      .ctx_enc_abort        (ctx_enc_abort),
      .enc_dma_in_req_valid (clients_dma_rd_req_valid[RdClientEncIn]),
      .dma_enc_in_req_ready (dma_clients_rd_req_ready[RdClientEncIn]),
      .enc_dma_in_req_addr  (clients_dma_rd_req_addr[RdClientEncIn]),
      .enc_dma_in_req_beats (clients_dma_rd_req_beats[RdClientEncIn]),
      .dma_enc_in_valid     (dma_clients_rd_valid[RdClientEncIn]),
      .enc_dma_in_ready     (clients_dma_rd_ready[RdClientEncIn]),
      .dma_enc_in_data      (dma_clients_rd_data[RdClientEncIn]),
      .dma_enc_in_last      (dma_clients_rd_last[RdClientEncIn]),
      .dma_enc_in_resp      (dma_clients_rd_resp[RdClientEncIn]),
      .enc_dma_out_req_valid(clients_dma_wr_req_valid[WrClientEncOut]),
      .dma_enc_out_req_ready(dma_clients_wr_req_ready[WrClientEncOut]),
      .enc_dma_out_req_addr (clients_dma_wr_req_addr[WrClientEncOut]),
      .enc_dma_out_req_beats(clients_dma_wr_req_beats[WrClientEncOut]),
      .enc_dma_out_valid    (clients_dma_wr_valid[WrClientEncOut]),
      .dma_enc_out_ready    (dma_clients_wr_ready[WrClientEncOut]),
      .enc_dma_out_data     (clients_dma_wr_data[WrClientEncOut]),
      .enc_dma_out_strb     (clients_dma_wr_strb[WrClientEncOut]),
      .enc_dma_out_last     (clients_dma_wr_last[WrClientEncOut]),
      .dma_enc_out_rsp_valid(dma_clients_wr_rsp_valid[WrClientEncOut]),
      .dma_enc_out_rsp_resp (dma_clients_wr_rsp_resp[WrClientEncOut])
  );

endmodule

`include "pcp_assert.svh"

module pcp_top
  import pcp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // axi4-lite slave
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [2:0]             s_axil_awprot_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  output logic [1:0]             s_axil_bresp_o,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [2:0]             s_axil_arprot_i,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,

  // axi4 master
  output logic [AXI_ID_W-1:0]    m_axi_arid_o,
  output addr_t                  m_axi_araddr_o,
  output logic [7:0]             m_axi_arlen_o,
  output logic [2:0]             m_axi_arsize_o,
  output logic [1:0]             m_axi_arburst_o,
  output logic [3:0]             m_axi_arcache_o,
  output logic [2:0]             m_axi_arprot_o,
  output logic                   m_axi_arvalid_o,
  input  logic                   m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]    m_axi_rid_i,
  input  beat_t                  m_axi_rdata_i,
  input  logic [1:0]             m_axi_rresp_i,
  input  logic                   m_axi_rlast_i,
  input  logic                   m_axi_rvalid_i,
  output logic                   m_axi_rready_o,
  output logic [AXI_ID_W-1:0]    m_axi_awid_o,
  output addr_t                  m_axi_awaddr_o,
  output logic [7:0]             m_axi_awlen_o,
  output logic [2:0]             m_axi_awsize_o,
  output logic [1:0]             m_axi_awburst_o,
  output logic [3:0]             m_axi_awcache_o,
  output logic [2:0]             m_axi_awprot_o,
  output logic                   m_axi_awvalid_o,
  input  logic                   m_axi_awready_i,
  output beat_t                  m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]  m_axi_wstrb_o,
  output logic                   m_axi_wlast_o,
  output logic                   m_axi_wvalid_o,
  input  logic                   m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]    m_axi_bid_i,
  input  logic [1:0]             m_axi_bresp_i,
  input  logic                   m_axi_bvalid_i,
  output logic                   m_axi_bready_o,

  output logic                   irq_o
);

  logic rst_n;

  pcp_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // dma client wiring
  logic         [RD_CLIENTS-1:0] rd_req_valid;
  logic         [RD_CLIENTS-1:0] rd_req_ready;
  dma_req_t     [RD_CLIENTS-1:0] rd_req;
  logic         [RD_CLIENTS-1:0] rd_cancel;
  logic         [RD_CLIENTS-1:0] rd_beat_valid;
  logic         [RD_CLIENTS-1:0] rd_beat_ready;
  dma_rd_beat_t [RD_CLIENTS-1:0] rd_beat;

  logic         [WR_CLIENTS-1:0] wr_req_valid;
  logic         [WR_CLIENTS-1:0] wr_req_ready;
  dma_req_t     [WR_CLIENTS-1:0] wr_req;
  logic         [WR_CLIENTS-1:0] wr_beat_valid;
  logic         [WR_CLIENTS-1:0] wr_beat_ready;
  dma_wr_beat_t [WR_CLIENTS-1:0] wr_beat;
  logic         [WR_CLIENTS-1:0] wr_done_valid;
  logic         [WR_CLIENTS-1:0] wr_done_ready;
  status_e      [WR_CLIENTS-1:0] wr_done_status;

  logic dma_idle;

  // decode path wiring
  logic       dec_job_valid;
  logic       dec_job_ready;
  dec_token_t dec_job;
  logic       prof_job_valid;
  logic       prof_job_ready;
  dec_token_t prof_job;
  logic       fe_job_valid;
  logic       fe_job_ready;
  dec_token_t fe_job;
  logic       core_job_valid;
  logic       core_job_ready;
  dec_token_t core_job;
  logic       dec_done_valid;
  logic       dec_done_ready;
  dec_token_t dec_done;

  logic [JOB_SLOTS-1:0] dec_abort;
  logic                 dec_wb_start_valid;
  job_id_t              dec_wb_start_id;
  logic                 comb_start_valid;
  logic                 comb_start_ready;
  job_id_t              comb_start_id;
  logic [1:0]           comb_pending;
  logic [1:0]           comb_written;
  status_e [1:0]        comb_status;
  retire_t              retire;
  logic                 profile_flush;

  logic                            rec_rd_en;
  logic [REC_ADDR_W-1:0]           rec_rd_addr;
  logic [REC_WORD_W-1:0]           rec_rd_data;
  logic                            mask_rd_en;
  logic [MASK_ADDR_W-1:0]          mask_rd_addr;
  logic [LANES-1:0]                mask_rd_data;
  logic                            ch_rd_en;
  logic                            ch_rd_buf;
  logic [CH_ADDR_W-1:0]            ch_rd_addr;
  logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data;
  chase_rank_t [1:0]               ch_rank;
  logic                            cw_rd_en;
  logic [CW_ADDR_W-1:0]            cw_rd_addr;
  pcp_core_pkg::path_t             cw_rd_rank;
  logic [LANES-1:0]                cw_rd_data;
  logic                            sel_release;
  logic                            decide_valid;
  logic                            decide_ready;
  logic                            decide_retry;
  chase_tag_t                      decide_tag;

  // encode path wiring
  logic       enc_job_valid;
  logic       enc_job_ready;
  enc_token_t enc_job;
  logic       enc_done_valid;
  logic       enc_done_ready;
  enc_done_t  enc_done;

  logic [JOB_SLOTS-1:0] enc_abort;
  logic                 enc_wb_start_valid;
  job_id_t              enc_wb_start_id;

  // registers, queues and interrupts
  queue_cfg_t    queue_cfg;
  queue_status_t queue_status;
  abort_req_t    dec_abort_req;
  abort_req_t    enc_abort_req;
  irq_cause_t    irq_set;
  irq_cause_t    irq_clear;
  irq_cause_t    irq_enable;
  irq_cause_t    irq_status;
  irq_coalesce_t irq_coalesce;
  logic          cpl_full;
  logic          unused_axil_prot;

  assign unused_axil_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  pcp_regs u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .cfg_o            (queue_cfg),
    .status_i         (queue_status),
    .profile_flush_o  (profile_flush),
    .dec_abort_o      (dec_abort_req),
    .enc_abort_o      (enc_abort_req),
    .irq_status_i     (irq_status),
    .irq_enable_o     (irq_enable),
    .irq_clear_o      (irq_clear),
    .irq_coalesce_o   (irq_coalesce)
  );

  pcp_queue u_queue (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .cfg_i                (queue_cfg),
    .status_o             (queue_status),
    .dec_abort_req_i      (dec_abort_req),
    .enc_abort_req_i      (enc_abort_req),
    .irq_set_o            (irq_set),
    .cpl_full_o           (cpl_full),
    .dec_job_valid_o      (dec_job_valid),
    .dec_job_ready_i      (dec_job_ready),
    .dec_job_o            (dec_job),
    .dec_done_valid_i     (dec_done_valid),
    .dec_done_ready_o     (dec_done_ready),
    .dec_done_i           (dec_done),
    .dec_abort_o          (dec_abort),
    .dec_wb_start_valid_i (dec_wb_start_valid),
    .dec_wb_start_id_i    (dec_wb_start_id),
    .retire_o             (retire),
    .comb_start_valid_i   (comb_start_valid),
    .comb_start_ready_o   (comb_start_ready),
    .comb_start_id_i      (comb_start_id),
    .comb_pending_i       (comb_pending),
    .comb_written_i       (comb_written),
    .comb_status_i        (comb_status),
    .enc_job_valid_o      (enc_job_valid),
    .enc_job_ready_i      (enc_job_ready),
    .enc_job_o            (enc_job),
    .enc_done_valid_i     (enc_done_valid),
    .enc_done_ready_o     (enc_done_ready),
    .enc_done_i           (enc_done),
    .enc_abort_o          (enc_abort),
    .enc_wb_start_valid_i (enc_wb_start_valid),
    .enc_wb_start_id_i    (enc_wb_start_id),
    .rd_req_valid_o       (rd_req_valid[RD_DESC]),
    .rd_req_ready_i       (rd_req_ready[RD_DESC]),
    .rd_req_o             (rd_req[RD_DESC]),
    .rd_cancel_o          (rd_cancel[RD_DESC]),
    .rd_beat_valid_i      (rd_beat_valid[RD_DESC]),
    .rd_beat_ready_o      (rd_beat_ready[RD_DESC]),
    .rd_beat_i            (rd_beat[RD_DESC]),
    .wr_req_valid_o       (wr_req_valid[WR_CPL]),
    .wr_req_ready_i       (wr_req_ready[WR_CPL]),
    .wr_req_o             (wr_req[WR_CPL]),
    .wr_beat_valid_o      (wr_beat_valid[WR_CPL]),
    .wr_beat_ready_i      (wr_beat_ready[WR_CPL]),
    .wr_beat_o            (wr_beat[WR_CPL]),
    .wr_done_valid_i      (wr_done_valid[WR_CPL]),
    .wr_done_ready_o      (wr_done_ready[WR_CPL]),
    .wr_done_status_i     (wr_done_status[WR_CPL]),
    .dma_idle_i           (dma_idle)
  );

  pcp_irq u_irq (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .set_i      (irq_set),
    .clear_i    (irq_clear),
    .enable_i   (irq_enable),
    .coalesce_i (irq_coalesce),
    .cpl_full_i (cpl_full),
    .status_o   (irq_status),
    .irq_o      (irq_o)
  );

  // decode path
  pcp_prof u_prof (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .job_valid_i     (dec_job_valid),
    .job_ready_o     (dec_job_ready),
    .job_i           (dec_job),
    .job_valid_o     (prof_job_valid),
    .job_ready_i     (prof_job_ready),
    .job_o           (prof_job),
    .abort_i         (dec_abort),
    .flush_i         (profile_flush),
    .retire_i        (retire),
    .rd_req_valid_o  (rd_req_valid[RD_PROF_MASK]),
    .rd_req_ready_i  (rd_req_ready[RD_PROF_MASK]),
    .rd_req_o        (rd_req[RD_PROF_MASK]),
    .rd_cancel_o     (rd_cancel[RD_PROF_MASK]),
    .rd_beat_valid_i (rd_beat_valid[RD_PROF_MASK]),
    .rd_beat_ready_o (rd_beat_ready[RD_PROF_MASK]),
    .rd_beat_i       (rd_beat[RD_PROF_MASK]),
    .rec_rd_en_i     (rec_rd_en),
    .rec_rd_addr_i   (rec_rd_addr),
    .rec_rd_data_o   (rec_rd_data),
    .mask_rd_en_i    (mask_rd_en),
    .mask_rd_addr_i  (mask_rd_addr),
    .mask_rd_data_o  (mask_rd_data)
  );

  pcp_llr_fe u_llr_fe (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .job_valid_i        (prof_job_valid),
    .job_ready_o        (prof_job_ready),
    .job_i              (prof_job),
    .job_valid_o        (fe_job_valid),
    .job_ready_i        (fe_job_ready),
    .job_o              (fe_job),
    .abort_i            (dec_abort),
    .retire_i           (retire),
    .rd_req_valid_o     (rd_req_valid[RD_LLR]),
    .rd_req_ready_i     (rd_req_ready[RD_LLR]),
    .rd_req_o           (rd_req[RD_LLR]),
    .rd_cancel_o        (rd_cancel[RD_LLR]),
    .rd_beat_valid_i    (rd_beat_valid[RD_LLR]),
    .rd_beat_ready_o    (rd_beat_ready[RD_LLR]),
    .rd_beat_i          (rd_beat[RD_LLR]),
    .comb_req_valid_o   (rd_req_valid[RD_COMB]),
    .comb_req_ready_i   (rd_req_ready[RD_COMB]),
    .comb_req_o         (rd_req[RD_COMB]),
    .comb_cancel_o      (rd_cancel[RD_COMB]),
    .comb_beat_valid_i  (rd_beat_valid[RD_COMB]),
    .comb_beat_ready_o  (rd_beat_ready[RD_COMB]),
    .comb_beat_i        (rd_beat[RD_COMB]),
    .wb_req_valid_o     (wr_req_valid[WR_COMB]),
    .wb_req_ready_i     (wr_req_ready[WR_COMB]),
    .wb_req_o           (wr_req[WR_COMB]),
    .wb_beat_valid_o    (wr_beat_valid[WR_COMB]),
    .wb_beat_ready_i    (wr_beat_ready[WR_COMB]),
    .wb_beat_o          (wr_beat[WR_COMB]),
    .wb_done_valid_i    (wr_done_valid[WR_COMB]),
    .wb_done_ready_o    (wr_done_ready[WR_COMB]),
    .wb_done_status_i   (wr_done_status[WR_COMB]),
    .comb_start_valid_o (comb_start_valid),
    .comb_start_ready_i (comb_start_ready),
    .comb_start_id_o    (comb_start_id),
    .comb_pending_o     (comb_pending),
    .comb_written_o     (comb_written),
    .comb_status_o      (comb_status),
    .ch_rd_en_i         (ch_rd_en),
    .ch_rd_buf_i        (ch_rd_buf),
    .ch_rd_addr_i       (ch_rd_addr),
    .ch_rd_data_o       (ch_rd_data),
    .ch_rank_o          (ch_rank)
  );

  pcp_dec_core u_dec_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .job_valid_i    (fe_job_valid),
    .job_ready_o    (fe_job_ready),
    .job_i          (fe_job),
    .job_valid_o    (core_job_valid),
    .job_ready_i    (core_job_ready),
    .job_o          (core_job),
    .abort_i        (dec_abort),
    .rec_rd_en_o    (rec_rd_en),
    .rec_rd_addr_o  (rec_rd_addr),
    .rec_rd_data_i  (rec_rd_data),
    .ch_rd_en_o     (ch_rd_en),
    .ch_rd_buf_o    (ch_rd_buf),
    .ch_rd_addr_o   (ch_rd_addr),
    .ch_rd_data_i   (ch_rd_data),
    .ch_rank_i      (ch_rank),
    .cw_rd_en_i     (cw_rd_en),
    .cw_rd_addr_i   (cw_rd_addr),
    .cw_rd_rank_i   (cw_rd_rank),
    .cw_rd_data_o   (cw_rd_data),
    .sel_release_i  (sel_release),
    .decide_valid_i (decide_valid),
    .decide_ready_o (decide_ready),
    .decide_retry_i (decide_retry),
    .decide_tag_i   (decide_tag)
  );

  pcp_select u_select (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .job_valid_i      (core_job_valid),
    .job_ready_o      (core_job_ready),
    .job_i            (core_job),
    .done_valid_o     (dec_done_valid),
    .done_ready_i     (dec_done_ready),
    .done_o           (dec_done),
    .abort_i          (dec_abort),
    .wb_start_valid_o (dec_wb_start_valid),
    .wb_start_id_o    (dec_wb_start_id),
    .cw_rd_en_o       (cw_rd_en),
    .cw_rd_addr_o     (cw_rd_addr),
    .cw_rd_rank_o     (cw_rd_rank),
    .cw_rd_data_i     (cw_rd_data),
    .sel_release_o    (sel_release),
    .decide_valid_o   (decide_valid),
    .decide_ready_i   (decide_ready),
    .decide_retry_o   (decide_retry),
    .decide_tag_o     (decide_tag),
    .mask_rd_en_o     (mask_rd_en),
    .mask_rd_addr_o   (mask_rd_addr),
    .mask_rd_data_i   (mask_rd_data),
    .wr_req_valid_o   (wr_req_valid[WR_DEC_RESULT]),
    .wr_req_ready_i   (wr_req_ready[WR_DEC_RESULT]),
    .wr_req_o         (wr_req[WR_DEC_RESULT]),
    .wr_beat_valid_o  (wr_beat_valid[WR_DEC_RESULT]),
    .wr_beat_ready_i  (wr_beat_ready[WR_DEC_RESULT]),
    .wr_beat_o        (wr_beat[WR_DEC_RESULT]),
    .wr_done_valid_i  (wr_done_valid[WR_DEC_RESULT]),
    .wr_done_ready_o  (wr_done_ready[WR_DEC_RESULT]),
    .wr_done_status_i (wr_done_status[WR_DEC_RESULT])
  );

  // encoder
  pcp_enc u_enc (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .job_valid_i       (enc_job_valid),
    .job_ready_o       (enc_job_ready),
    .job_i             (enc_job),
    .done_valid_o      (enc_done_valid),
    .done_ready_i      (enc_done_ready),
    .done_o            (enc_done),
    .abort_i           (enc_abort),
    .wb_start_valid_o  (enc_wb_start_valid),
    .wb_start_id_o     (enc_wb_start_id),
    .mask_req_valid_o  (rd_req_valid[RD_ENC_MASK]),
    .mask_req_ready_i  (rd_req_ready[RD_ENC_MASK]),
    .mask_req_o        (rd_req[RD_ENC_MASK]),
    .mask_cancel_o     (rd_cancel[RD_ENC_MASK]),
    .mask_beat_valid_i (rd_beat_valid[RD_ENC_MASK]),
    .mask_beat_ready_o (rd_beat_ready[RD_ENC_MASK]),
    .mask_beat_i       (rd_beat[RD_ENC_MASK]),
    .pay_req_valid_o   (rd_req_valid[RD_ENC_PAYLOAD]),
    .pay_req_ready_i   (rd_req_ready[RD_ENC_PAYLOAD]),
    .pay_req_o         (rd_req[RD_ENC_PAYLOAD]),
    .pay_cancel_o      (rd_cancel[RD_ENC_PAYLOAD]),
    .pay_beat_valid_i  (rd_beat_valid[RD_ENC_PAYLOAD]),
    .pay_beat_ready_o  (rd_beat_ready[RD_ENC_PAYLOAD]),
    .pay_beat_i        (rd_beat[RD_ENC_PAYLOAD]),
    .wr_req_valid_o    (wr_req_valid[WR_ENC_OUT]),
    .wr_req_ready_i    (wr_req_ready[WR_ENC_OUT]),
    .wr_req_o          (wr_req[WR_ENC_OUT]),
    .wr_beat_valid_o   (wr_beat_valid[WR_ENC_OUT]),
    .wr_beat_ready_i   (wr_beat_ready[WR_ENC_OUT]),
    .wr_beat_o         (wr_beat[WR_ENC_OUT]),
    .wr_done_valid_i   (wr_done_valid[WR_ENC_OUT]),
    .wr_done_ready_o   (wr_done_ready[WR_ENC_OUT]),
    .wr_done_status_i  (wr_done_status[WR_ENC_OUT])
  );

  // dma
  pcp_dma u_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .rd_req_valid_i   (rd_req_valid),
    .rd_req_ready_o   (rd_req_ready),
    .rd_req_i         (rd_req),
    .rd_cancel_i      (rd_cancel),
    .rd_beat_valid_o  (rd_beat_valid),
    .rd_beat_ready_i  (rd_beat_ready),
    .rd_beat_o        (rd_beat),
    .wr_req_valid_i   (wr_req_valid),
    .wr_req_ready_o   (wr_req_ready),
    .wr_req_i         (wr_req),
    .wr_beat_valid_i  (wr_beat_valid),
    .wr_beat_ready_o  (wr_beat_ready),
    .wr_beat_i        (wr_beat),
    .wr_done_valid_o  (wr_done_valid),
    .wr_done_ready_i  (wr_done_ready),
    .wr_done_status_o (wr_done_status),
    .idle_o           (dma_idle),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arsize_o   (m_axi_arsize_o),
    .m_axi_arburst_o  (m_axi_arburst_o),
    .m_axi_arcache_o  (m_axi_arcache_o),
    .m_axi_arprot_o   (m_axi_arprot_o),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_rid_i      (m_axi_rid_i),
    .m_axi_rdata_i    (m_axi_rdata_i),
    .m_axi_rresp_i    (m_axi_rresp_i),
    .m_axi_rlast_i    (m_axi_rlast_i),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .m_axi_awid_o     (m_axi_awid_o),
    .m_axi_awaddr_o   (m_axi_awaddr_o),
    .m_axi_awlen_o    (m_axi_awlen_o),
    .m_axi_awsize_o   (m_axi_awsize_o),
    .m_axi_awburst_o  (m_axi_awburst_o),
    .m_axi_awcache_o  (m_axi_awcache_o),
    .m_axi_awprot_o   (m_axi_awprot_o),
    .m_axi_awvalid_o  (m_axi_awvalid_o),
    .m_axi_awready_i  (m_axi_awready_i),
    .m_axi_wdata_o    (m_axi_wdata_o),
    .m_axi_wstrb_o    (m_axi_wstrb_o),
    .m_axi_wlast_o    (m_axi_wlast_o),
    .m_axi_wvalid_o   (m_axi_wvalid_o),
    .m_axi_wready_i   (m_axi_wready_i),
    .m_axi_bid_i      (m_axi_bid_i),
    .m_axi_bresp_i    (m_axi_bresp_i),
    .m_axi_bvalid_i   (m_axi_bvalid_i),
    .m_axi_bready_o   (m_axi_bready_o)
  );

endmodule

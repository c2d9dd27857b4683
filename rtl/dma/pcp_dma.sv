`include "pcp_assert.svh"

module pcp_dma
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter int unsigned WR_OPEN_LIMIT = WR_OPEN_MAX,
  parameter int unsigned WR_BURST_LIMIT = WR_OUTSTANDING
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // read clients
  input  logic         [RD_CLIENTS-1:0]        rd_req_valid_i,
  output logic         [RD_CLIENTS-1:0]        rd_req_ready_o,
  input  dma_req_t     [RD_CLIENTS-1:0]        rd_req_i,
  input  logic         [RD_CLIENTS-1:0]        rd_cancel_i,
  output logic         [RD_CLIENTS-1:0]        rd_beat_valid_o,
  input  logic         [RD_CLIENTS-1:0]        rd_beat_ready_i,
  output dma_rd_beat_t [RD_CLIENTS-1:0]        rd_beat_o,

  // write clients
  input  logic         [WR_CLIENTS-1:0]        wr_req_valid_i,
  output logic         [WR_CLIENTS-1:0]        wr_req_ready_o,
  input  dma_req_t     [WR_CLIENTS-1:0]        wr_req_i,
  input  logic         [WR_CLIENTS-1:0]        wr_beat_valid_i,
  output logic         [WR_CLIENTS-1:0]        wr_beat_ready_o,
  input  dma_wr_beat_t [WR_CLIENTS-1:0]        wr_beat_i,
  output logic         [WR_CLIENTS-1:0]        wr_done_valid_o,
  input  logic         [WR_CLIENTS-1:0]        wr_done_ready_i,
  output status_e      [WR_CLIENTS-1:0]        wr_done_status_o,

  // no transfer open and no burst outstanding
  output logic                                 idle_o,

  // axi4 master
  output logic [AXI_ID_W-1:0]                  m_axi_arid_o,
  output addr_t                                m_axi_araddr_o,
  output logic [7:0]                           m_axi_arlen_o,
  output logic [2:0]                           m_axi_arsize_o,
  output logic [1:0]                           m_axi_arburst_o,
  output logic [3:0]                           m_axi_arcache_o,
  output logic [2:0]                           m_axi_arprot_o,
  output logic                                 m_axi_arvalid_o,
  input  logic                                 m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]                  m_axi_rid_i,
  input  beat_t                                m_axi_rdata_i,
  input  logic [1:0]                           m_axi_rresp_i,
  input  logic                                 m_axi_rlast_i,
  input  logic                                 m_axi_rvalid_i,
  output logic                                 m_axi_rready_o,
  output logic [AXI_ID_W-1:0]                  m_axi_awid_o,
  output addr_t                                m_axi_awaddr_o,
  output logic [7:0]                           m_axi_awlen_o,
  output logic [2:0]                           m_axi_awsize_o,
  output logic [1:0]                           m_axi_awburst_o,
  output logic [3:0]                           m_axi_awcache_o,
  output logic [2:0]                           m_axi_awprot_o,
  output logic                                 m_axi_awvalid_o,
  input  logic                                 m_axi_awready_i,
  output beat_t                                m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]                m_axi_wstrb_o,
  output logic                                 m_axi_wlast_o,
  output logic                                 m_axi_wvalid_o,
  input  logic                                 m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]                  m_axi_bid_i,
  input  logic [1:0]                           m_axi_bresp_i,
  input  logic                                 m_axi_bvalid_i,
  output logic                                 m_axi_bready_o
);

  logic                  comb_hold;
  logic                  wr_comb_busy;
  logic [WR_CLIENTS-1:0] sg_fetch_valid;
  addr_t [WR_CLIENTS-1:0] sg_fetch_addr;
  logic [WR_CLIENTS-1:0] sg_fetch_grant;
  logic [WR_CLIENTS-1:0] sg_entry_valid;
  sg_entry_t             sg_entry;
  logic                  sg_entry_err;
  logic                  rd_idle;
  logic                  wr_idle;

  // combining reads wait for every requested combining write-back to finish
  assign comb_hold = COMBINE_EN && (wr_req_valid_i[WR_COMB] || wr_comb_busy);

  pcp_dma_rd u_rd (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_valid_i       (rd_req_valid_i),
    .req_ready_o       (rd_req_ready_o),
    .req_i             (rd_req_i),
    .cancel_i          (rd_cancel_i),
    .beat_valid_o      (rd_beat_valid_o),
    .beat_ready_i      (rd_beat_ready_i),
    .beat_o            (rd_beat_o),
    .comb_hold_i       (comb_hold),
    .ext_fetch_valid_i (sg_fetch_valid),
    .ext_fetch_addr_i  (sg_fetch_addr),
    .ext_fetch_grant_o (sg_fetch_grant),
    .ext_entry_valid_o (sg_entry_valid),
    .entry_o           (sg_entry),
    .entry_err_o       (sg_entry_err),
    .m_axi_arid_o      (m_axi_arid_o),
    .m_axi_araddr_o    (m_axi_araddr_o),
    .m_axi_arlen_o     (m_axi_arlen_o),
    .m_axi_arvalid_o   (m_axi_arvalid_o),
    .m_axi_arready_i   (m_axi_arready_i),
    .m_axi_rid_i       (m_axi_rid_i),
    .m_axi_rdata_i     (m_axi_rdata_i),
    .m_axi_rresp_i     (m_axi_rresp_i),
    .m_axi_rlast_i     (m_axi_rlast_i),
    .m_axi_rvalid_i    (m_axi_rvalid_i),
    .m_axi_rready_o    (m_axi_rready_o),
    .idle_o            (rd_idle)
  );

  pcp_dma_wr #(
    .OPEN_MAX    (WR_OPEN_LIMIT),
    .OUTSTANDING (WR_BURST_LIMIT)
  ) u_wr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (wr_req_valid_i),
    .req_ready_o     (wr_req_ready_o),
    .req_i           (wr_req_i),
    .beat_valid_i    (wr_beat_valid_i),
    .beat_ready_o    (wr_beat_ready_o),
    .beat_i          (wr_beat_i),
    .done_valid_o    (wr_done_valid_o),
    .done_ready_i    (wr_done_ready_i),
    .done_status_o   (wr_done_status_o),
    .fetch_valid_o   (sg_fetch_valid),
    .fetch_addr_o    (sg_fetch_addr),
    .fetch_grant_i   (sg_fetch_grant),
    .entry_valid_i   (sg_entry_valid),
    .entry_i         (sg_entry),
    .entry_err_i     (sg_entry_err),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .comb_busy_o     (wr_comb_busy),
    .idle_o          (wr_idle)
  );

  // fixed burst attributes
  assign m_axi_arsize_o  = 3'(BEAT_OFF_W);
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_awsize_o  = 3'(BEAT_OFF_W);
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;

  assign idle_o = rd_idle && wr_idle;

  `PCP_ASSERT_KNOWN(idle_known_a, idle_o, clk_i, rst_ni)

endmodule

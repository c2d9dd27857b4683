// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_dma_props
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter  int unsigned OPEN_MAX    = WR_OPEN_MAX,
  parameter  int unsigned OUTSTANDING = WR_OUTSTANDING,
  localparam int unsigned COUNT_W     = $clog2(OUTSTANDING + 1) + 1,
  localparam int unsigned OPEN_W      = $clog2(OPEN_MAX + 1) + 1
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic         [RD_CLIENTS-1:0]        rd_req_valid_i,
  input  dma_req_t     [RD_CLIENTS-1:0]        rd_req_i,
  input  logic         [RD_CLIENTS-1:0]        rd_cancel_i,
  input  logic         [RD_CLIENTS-1:0]        rd_beat_ready_i,
  input  logic         [WR_CLIENTS-1:0]        wr_req_valid_i,
  input  dma_req_t     [WR_CLIENTS-1:0]        wr_req_i,
  input  logic         [WR_CLIENTS-1:0]        wr_beat_valid_i,
  input  dma_wr_beat_t [WR_CLIENTS-1:0]        wr_beat_i,
  input  logic         [WR_CLIENTS-1:0]        wr_done_ready_i,
  input  logic                                 arready_i,
  input  logic         [AXI_ID_W-1:0]          rid_i,
  input  beat_t                                rdata_i,
  input  logic         [1:0]                   rresp_i,
  input  logic                                 rlast_i,
  input  logic                                 rvalid_i,
  input  logic                                 awready_i,
  input  logic                                 wready_i,
  input  logic         [AXI_ID_W-1:0]          bid_i,
  input  logic         [1:0]                   bresp_i,
  input  logic                                 bvalid_i,
  output logic         [RD_CLIENTS-1:0]        rd_req_ready_o,
  output logic         [RD_CLIENTS-1:0]        rd_beat_valid_o,
  output dma_rd_beat_t [RD_CLIENTS-1:0]        rd_beat_o,
  output logic         [WR_CLIENTS-1:0]        wr_req_ready_o,
  output logic         [WR_CLIENTS-1:0]        wr_beat_ready_o,
  output logic         [WR_CLIENTS-1:0]        wr_done_valid_o,
  output status_e      [WR_CLIENTS-1:0]        wr_done_status_o,
  output logic         [AXI_ID_W-1:0]          arid_o,
  output logic         [7:0]                   arlen_o,
  output logic                                 arvalid_o,
  output logic         [AXI_ID_W-1:0]          awid_o,
  output logic         [7:0]                   awlen_o,
  output logic                                 awvalid_o,
  output logic                                 wlast_o,
  output logic                                 wvalid_o,
  output logic         [WR_CLIENTS-1:0]        resp_owed_o,
  output logic                                 comb_read_o,
  output logic                                 comb_write_o
);

  addr_t                 araddr;
  logic  [2:0]           arsize;
  logic  [1:0]           arburst;
  logic  [3:0]           arcache;
  logic  [2:0]           arprot;
  logic                  rready;
  addr_t                 awaddr;
  logic  [2:0]           awsize;
  logic  [1:0]           awburst;
  logic  [3:0]           awcache;
  logic  [2:0]           awprot;
  beat_t                 wdata;
  logic  [AXI_STRB_W-1:0] wstrb;
  logic                  bready;
  logic                  idle;

  pcp_dma #(
    .WR_OPEN_LIMIT  (OPEN_MAX),
    .WR_BURST_LIMIT (OUTSTANDING)
  ) u_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rd_req_valid_i   (rd_req_valid_i),
    .rd_req_ready_o   (rd_req_ready_o),
    .rd_req_i         (rd_req_i),
    .rd_cancel_i      (rd_cancel_i),
    .rd_beat_valid_o  (rd_beat_valid_o),
    .rd_beat_ready_i  (rd_beat_ready_i),
    .rd_beat_o        (rd_beat_o),
    .wr_req_valid_i   (wr_req_valid_i),
    .wr_req_ready_o   (wr_req_ready_o),
    .wr_req_i         (wr_req_i),
    .wr_beat_valid_i  (wr_beat_valid_i),
    .wr_beat_ready_o  (wr_beat_ready_o),
    .wr_beat_i        (wr_beat_i),
    .wr_done_valid_o  (wr_done_valid_o),
    .wr_done_ready_i  (wr_done_ready_i),
    .wr_done_status_o (wr_done_status_o),
    .idle_o           (idle),
    .m_axi_arid_o     (arid_o),
    .m_axi_araddr_o   (araddr),
    .m_axi_arlen_o    (arlen_o),
    .m_axi_arsize_o   (arsize),
    .m_axi_arburst_o  (arburst),
    .m_axi_arcache_o  (arcache),
    .m_axi_arprot_o   (arprot),
    .m_axi_arvalid_o  (arvalid_o),
    .m_axi_arready_i  (arready_i),
    .m_axi_rid_i      (rid_i),
    .m_axi_rdata_i    (rdata_i),
    .m_axi_rresp_i    (rresp_i),
    .m_axi_rlast_i    (rlast_i),
    .m_axi_rvalid_i   (rvalid_i),
    .m_axi_rready_o   (rready),
    .m_axi_awid_o     (awid_o),
    .m_axi_awaddr_o   (awaddr),
    .m_axi_awlen_o    (awlen_o),
    .m_axi_awsize_o   (awsize),
    .m_axi_awburst_o  (awburst),
    .m_axi_awcache_o  (awcache),
    .m_axi_awprot_o   (awprot),
    .m_axi_awvalid_o  (awvalid_o),
    .m_axi_awready_i  (awready_i),
    .m_axi_wdata_o    (wdata),
    .m_axi_wstrb_o    (wstrb),
    .m_axi_wlast_o    (wlast_o),
    .m_axi_wvalid_o   (wvalid_o),
    .m_axi_wready_i   (wready_i),
    .m_axi_bid_i      (bid_i),
    .m_axi_bresp_i    (bresp_i),
    .m_axi_bvalid_i   (bvalid_i),
    .m_axi_bready_o   (bready)
  );

  // addresses, data and the fixed attributes are not checked here
  logic unused_payload;

  assign unused_payload = ^{araddr, arsize, arburst, arcache, arprot, rready, awaddr, awsize,
                            awburst, awcache, awprot, wdata, wstrb, bready, idle};

  // combining write transfers taken and not yet reported done
  logic [OPEN_W-1:0] comb_open_q;
  logic              comb_start;
  logic              comb_done;

  assign comb_start = wr_req_valid_i[WR_COMB] && wr_req_ready_o[WR_COMB];
  assign comb_done  = wr_done_valid_o[WR_COMB] && wr_done_ready_i[WR_COMB];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_open_q <= '0;
    end else begin
      comb_open_q <= comb_open_q + OPEN_W'(comb_start) - OPEN_W'(comb_done);
    end
  end

  // write bursts per id, from the grant of their address to their response
  logic [WR_CLIENTS-1:0][COUNT_W-1:0] wr_out_q;
  logic                               wr_issue;

  assign wr_issue = u_dma.u_wr.grant_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
    end else begin
      for (int c = 0; c < int'(WR_CLIENTS); c++) begin
        wr_out_q[c] <= wr_out_q[c] +
                       COUNT_W'(wr_issue && (u_dma.u_wr.aw_index == WR_CLIENT_W'(c))) -
                       COUNT_W'(bvalid_i && (bid_i == AXI_ID_W'(c)));
      end
    end
  end

  for (genvar c = 0; c < int'(WR_CLIENTS); c++) begin : g_owed
    assign resp_owed_o[c] = (wr_out_q[c] != '0);
  end

  // a combining read burst is issued at its grant into the address queue, which the port takes
  // in order
  assign comb_read_o  = u_dma.u_rd.burst_grant[RD_COMB];
  assign comb_write_o = wr_req_valid_i[WR_COMB] || (comb_open_q != '0) ||
                        (wr_out_q[WR_COMB] != '0);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
`endif

  // a combining read burst waiting, and the cycle after a combining write reported done
  logic comb_waiting;
  logic comb_done_q;

  assign comb_waiting = u_dma.u_rd.g_client[RD_COMB].g_present.u_ch.split_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_done_q <= 1'b0;
    end else begin
      comb_done_q <= comb_done;
    end
  end

  // the combining client's limits reached and holding back a request or a burst for a second
  // cycle
  logic open_held;
  logic open_held_q;
  logic burst_held;
  logic burst_held_q;

  assign open_held  = wr_req_valid_i[WR_COMB] && (comb_open_q == OPEN_W'(OPEN_MAX));
  assign burst_held = (wr_out_q[WR_COMB] == COUNT_W'(OUTSTANDING)) &&
                      u_dma.u_wr.burst_valid[WR_COMB] && !u_dma.u_wr.burst_drop[WR_COMB];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_held_q  <= 1'b0;
      burst_held_q <= 1'b0;
    end else begin
      open_held_q  <= open_held;
      burst_held_q <= burst_held;
    end
  end

  // the memory answers only bursts that were issued, and a list entry in one beat
  logic b_owed;
  logic entry_beat;
  logic comb_hold;

  assign b_owed     = !bvalid_i || ((bid_i < AXI_ID_W'(WR_CLIENTS)) &&
                                    resp_owed_o[WR_CLIENT_W'(bid_i)]);
  assign entry_beat = !rvalid_i || (rid_i != SG_FETCH_ID) || rlast_i;
  assign comb_hold  = !comb_read_o || !comb_write_o;

`ifdef FORMAL
  b_owed_m : assume property (@(posedge clk_i) disable iff (!rst_ni) b_owed);
  entry_beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni) entry_beat);

  comb_hold_a : assert property (@(posedge clk_i) disable iff (!rst_ni) comb_hold);

  comb_held_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    comb_waiting && (wr_out_q[WR_COMB] != '0));
  comb_freed_c : cover property (@(posedge clk_i) disable iff (!rst_ni) comb_read_o && comb_done_q);
  open_limit_c : cover property (@(posedge clk_i) disable iff (!rst_ni) open_held && open_held_q);
  burst_limit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    burst_held && burst_held_q);
`else
  b_owed_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid_i |-> ((bid_i < AXI_ID_W'(WR_CLIENTS)) && resp_owed_o[WR_CLIENT_W'(bid_i)]));
  entry_beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (rvalid_i && (rid_i == SG_FETCH_ID)) |-> rlast_i);

  comb_hold_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    comb_read_o |-> !comb_write_o);
`endif

endmodule

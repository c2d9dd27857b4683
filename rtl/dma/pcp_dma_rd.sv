`include "pcp_assert.svh"

module pcp_dma_rd
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // read clients
  input  logic         [RD_CLIENTS-1:0]        req_valid_i,
  output logic         [RD_CLIENTS-1:0]        req_ready_o,
  input  dma_req_t     [RD_CLIENTS-1:0]        req_i,
  input  logic         [RD_CLIENTS-1:0]        cancel_i,
  output logic         [RD_CLIENTS-1:0]        beat_valid_o,
  input  logic         [RD_CLIENTS-1:0]        beat_ready_i,
  output dma_rd_beat_t [RD_CLIENTS-1:0]        beat_o,
  input  logic                                 comb_hold_i,

  // scatter-list fetches of the write engine
  input  logic         [WR_CLIENTS-1:0]        ext_fetch_valid_i,
  input  addr_t        [WR_CLIENTS-1:0]        ext_fetch_addr_i,
  output logic         [WR_CLIENTS-1:0]        ext_fetch_grant_o,
  output logic         [WR_CLIENTS-1:0]        ext_entry_valid_o,
  output sg_entry_t                            entry_o,
  output logic                                 entry_err_o,

  // axi4 read channels
  output logic [AXI_ID_W-1:0]                  m_axi_arid_o,
  output addr_t                                m_axi_araddr_o,
  output logic [7:0]                           m_axi_arlen_o,
  output logic                                 m_axi_arvalid_o,
  input  logic                                 m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]                  m_axi_rid_i,
  input  beat_t                                m_axi_rdata_i,
  input  logic [1:0]                           m_axi_rresp_i,
  input  logic                                 m_axi_rlast_i,
  input  logic                                 m_axi_rvalid_i,
  output logic                                 m_axi_rready_o,

  output logic                                 idle_o
);

  localparam int unsigned REQUESTERS = RD_CLIENTS + 1;
  localparam int unsigned SG_SLOT = RD_CLIENTS;
  localparam int unsigned OWNER_DEPTH = 16;
  localparam int unsigned AR_QUEUE_DEPTH = 2;

  logic      [RD_CLIENTS-1:0] burst_valid;
  burst_t    [RD_CLIENTS-1:0] burst;
  logic      [RD_CLIENTS-1:0] burst_grant;
  logic      [RD_CLIENTS-1:0] busy;
  logic      [RD_CLIENTS-1:0] data_valid;
  logic      [SG_OWNERS-1:0]  fetch_valid;
  addr_t     [SG_OWNERS-1:0]  fetch_addr;
  logic      [SG_OWNERS-1:0]  fetch_grant;
  logic      [SG_OWNERS-1:0]  entry_valid;

  logic [REQUESTERS-1:0]      ar_req;
  logic [REQUESTERS-1:0]      ar_grant;
  logic [$clog2(REQUESTERS)-1:0] ar_index;
  logic [SG_OWNERS-1:0]       sg_pick;
  logic [SG_OWNER_W-1:0]      sg_index;
  burst_t                     granted_burst;
  addr_t                      granted_fetch;
  logic                       ar_load;
  logic                       ar_room;
  axi_addr_t                  ar_in;
  axi_addr_t                  ar_out;
  logic [$clog2(AR_QUEUE_DEPTH+1)-1:0] ar_count;
  logic                       owner_ready;
  logic                       owner_valid;
  logic [SG_OWNER_W-1:0]      owner;
  logic [$clog2(OWNER_DEPTH+1)-1:0] owner_count;

  logic [RD_CNT_W-1:0]        outstanding_q;
  logic [RD_CLIENTS-1:0][RD_CNT_W-1:0] client_count_q;

  logic                       r_valid_q;
  logic [AXI_ID_W-1:0]        r_id_q;
  beat_t                      r_data_q;
  logic [1:0]                 r_resp_q;
  logic                       r_last_q;
  logic [RD_CLIENTS-1:0]      client_hit;
  logic                       sg_hit;
  logic                       r_known;
  logic                       r_done;

  // client channels
  for (genvar c = 0; c < int'(RD_CLIENTS); c++) begin : g_client
    if (!COMBINE_EN && (c == int'(RD_COMB))) begin : g_absent
      assign req_ready_o[c]  = 1'b0;
      assign beat_valid_o[c] = 1'b0;
      assign beat_o[c]       = '0;
      assign burst_valid[c]  = 1'b0;
      assign burst[c]        = '0;
      assign fetch_valid[c]  = 1'b0;
      assign fetch_addr[c]   = '0;
      assign busy[c]         = 1'b0;

      // the client is tied off in this build
      logic unused_client;
      assign unused_client = ^{req_valid_i[c], req_i[c], cancel_i[c], beat_ready_i[c],
                               data_valid[c], fetch_grant[c], entry_valid[c]};
    end else begin : g_present
      pcp_dma_rd_ch #(
        .BUF_DEPTH((c == int'(RD_DESC)) ? RD_BUF_DEPTH_SMALL : RD_BUF_DEPTH)
      ) u_ch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (req_valid_i[c]),
        .req_ready_o   (req_ready_o[c]),
        .req_i         (req_i[c]),
        .cancel_i      (cancel_i[c]),
        .beat_valid_o  (beat_valid_o[c]),
        .beat_ready_i  (beat_ready_i[c]),
        .beat_o        (beat_o[c]),
        .hold_i        ((c == int'(RD_COMB)) && comb_hold_i),
        .burst_valid_o (burst_valid[c]),
        .burst_o       (burst[c]),
        .burst_grant_i (burst_grant[c]),
        .fetch_valid_o (fetch_valid[c]),
        .fetch_addr_o  (fetch_addr[c]),
        .fetch_grant_i (fetch_grant[c]),
        .entry_valid_i (entry_valid[c]),
        .entry_i       (entry_o),
        .entry_err_i   (entry_err_o),
        .data_valid_i  (data_valid[c]),
        .data_i        (r_data_q),
        .data_err_i    (r_resp_q != AXI_RESP_OKAY),
        .busy_o        (busy[c])
      );
    end
  end

  assign fetch_valid[SG_OWNERS-1:RD_CLIENTS] = ext_fetch_valid_i;
  assign fetch_addr[SG_OWNERS-1:RD_CLIENTS]  = ext_fetch_addr_i;
  assign ext_fetch_grant_o = fetch_grant[SG_OWNERS-1:RD_CLIENTS];
  assign ext_entry_valid_o = entry_valid[SG_OWNERS-1:RD_CLIENTS];

  // arbitration, one burst per grant
  pcp_dma_rr #(
    .N(SG_OWNERS)
  ) u_sg_rr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (fetch_valid),
    .advance_i (ar_grant[SG_SLOT]),
    .grant_o   (sg_pick),
    .index_o   (sg_index)
  );

  // the grant waits on the address queue's own count and never on the port's ready
  assign ar_load = ar_room && (outstanding_q < RD_CNT_W'(RD_OUTSTANDING));
  assign ar_req  = {(fetch_valid != '0) && owner_ready, burst_valid} & {REQUESTERS{ar_load}};

  pcp_dma_rr #(
    .N(REQUESTERS)
  ) u_ar_rr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (ar_req),
    .advance_i (1'b1),
    .grant_o   (ar_grant),
    .index_o   (ar_index)
  );

  assign burst_grant = ar_grant[RD_CLIENTS-1:0];
  assign fetch_grant = sg_pick & {SG_OWNERS{ar_grant[SG_SLOT]}};

  // selected by the one-hot grants, so that no index runs past the client arrays
  always_comb begin
    granted_burst = '0;
    granted_fetch = '0;
    for (int c = 0; c < int'(RD_CLIENTS); c++) begin
      granted_burst |= burst[c] & {$bits(burst_t) {burst_grant[c]}};
    end
    for (int o = 0; o < int'(SG_OWNERS); o++) begin
      granted_fetch |= fetch_addr[o] & {AXI_ADDR_W{sg_pick[o]}};
    end
  end

  always_comb begin
    if (ar_grant[SG_SLOT]) begin
      ar_in = '{id: SG_FETCH_ID, addr: granted_fetch, len: '0};
    end else begin
      ar_in = '{id: AXI_ID_W'(ar_index), addr: granted_burst.addr, len: granted_burst.shape.len};
    end
  end

  // address queue, two entries so that one address can leave per cycle
  pcp_fifo #(
    .data_t (axi_addr_t),
    .DEPTH  (AR_QUEUE_DEPTH)
  ) u_ar (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (ar_grant != '0),
    .in_ready_o  (ar_room),
    .in_data_i   (ar_in),
    .out_valid_o (m_axi_arvalid_o),
    .out_ready_i (m_axi_arready_i),
    .out_data_o  (ar_out),
    .count_o     (ar_count)
  );

  assign m_axi_arid_o   = ar_out.id;
  assign m_axi_araddr_o = ar_out.addr;
  assign m_axi_arlen_o  = 8'(ar_out.len);

  // owners of scatter-list fetches, which share one id and return in order
  pcp_fifo #(
    .data_t (logic [SG_OWNER_W-1:0]),
    .DEPTH  (OWNER_DEPTH)
  ) u_owner (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (ar_grant[SG_SLOT]),
    .in_ready_o  (owner_ready),
    .in_data_i   (sg_index),
    .out_valid_o (owner_valid),
    .out_ready_i (sg_hit && r_valid_q && r_last_q),
    .out_data_o  (owner),
    .count_o     (owner_count)
  );

  // read data, registered before use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i;
      if (m_axi_rvalid_i) begin
        r_id_q   <= m_axi_rid_i;
        r_data_q <= m_axi_rdata_i;
        r_resp_q <= m_axi_rresp_i;
        r_last_q <= m_axi_rlast_i;
      end
    end
  end

  // the block's reset is released from a flop, so ready follows it directly
  assign m_axi_rready_o = rst_ni;

  always_comb begin
    for (int c = 0; c < int'(RD_CLIENTS); c++) begin
      client_hit[c] = (r_id_q == AXI_ID_W'(c)) && (client_count_q[c] != '0);
    end
  end

  // a response for no outstanding burst is dropped
  assign sg_hit      = (r_id_q == SG_FETCH_ID) && owner_valid;
  assign r_known     = (client_hit != '0) || sg_hit;
  assign r_done      = r_valid_q && r_known && r_last_q;
  assign data_valid  = client_hit & {RD_CLIENTS{r_valid_q}};
  assign entry_o     = sg_entry_t'(r_data_q);
  assign entry_err_o = (r_resp_q != AXI_RESP_OKAY);

  always_comb begin
    entry_valid = '0;
    entry_valid[owner] = r_valid_q && sg_hit;
  end

  // outstanding bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= '0;
      client_count_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + RD_CNT_W'(ar_grant != '0) - RD_CNT_W'(r_done);
      for (int c = 0; c < int'(RD_CLIENTS); c++) begin
        client_count_q[c] <= client_count_q[c] + RD_CNT_W'(burst_grant[c]) -
                             RD_CNT_W'(r_valid_q && r_last_q && client_hit[c]);
      end
    end
  end

  assign idle_o = (outstanding_q == '0) && (ar_count == '0) && !r_valid_q && (busy == '0);

`ifdef PCP_ASSERTIONS_ON
  // every outstanding burst belongs to one client or to one entry fetch
  logic [RD_CNT_W-1:0] counted;

  always_comb begin
    counted = RD_CNT_W'(owner_count);
    for (int c = 0; c < int'(RD_CLIENTS); c++) begin
      counted += client_count_q[c];
    end
  end

  `PCP_ASSERT(outstanding_sum_a, outstanding_q == counted, clk_i, rst_ni)
`endif

  `PCP_ASSERT_HANDSHAKE(ar_hs_a, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                    m_axi_arlen_o}, clk_i, rst_ni)
  `PCP_ASSERT(ar_len_a, m_axi_arvalid_o |-> (m_axi_arlen_o < 8'(BURST_BEATS)), clk_i, rst_ni)
  `PCP_ASSERT(
    ar_4k_a,
    m_axi_arvalid_o |-> ((13'(m_axi_araddr_o[11:0]) + 13'({m_axi_arlen_o, 4'b0000}) + 13'(BEAT_BYTES)) <= 13'd4096),
    clk_i, rst_ni)
  `PCP_ASSERT(ar_aligned_a, m_axi_arvalid_o |-> (m_axi_araddr_o[BEAT_OFF_W-1:0] == '0), clk_i,
              rst_ni)
  `PCP_ASSERT(outstanding_range_a, outstanding_q <= RD_CNT_W'(RD_OUTSTANDING), clk_i, rst_ni)
  `PCP_ASSERT(owner_range_a, owner_count <= ($bits(owner_count))'(SG_OWNERS), clk_i, rst_ni)
  `PCP_ASSERT(r_id_known_a, r_valid_q |-> r_known, clk_i, rst_ni)
  `PCP_ASSERT(sg_single_beat_a, (r_valid_q && sg_hit) |-> r_last_q, clk_i, rst_ni)
  `PCP_ASSERT(rready_high_a, m_axi_rready_o |=> m_axi_rready_o, clk_i, rst_ni)
  `PCP_ASSERT_ONEHOT0(ar_grant_a, ar_grant, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(arvalid_known_a, m_axi_arvalid_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(rready_known_a, m_axi_rready_o, clk_i, rst_ni)

endmodule

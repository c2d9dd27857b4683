`include "pcp_assert.svh"

module pcp_dma_wr
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter int unsigned OPEN_MAX = WR_OPEN_MAX,
  parameter int unsigned OUTSTANDING = WR_OUTSTANDING
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // write clients
  input  logic         [WR_CLIENTS-1:0]        req_valid_i,
  output logic         [WR_CLIENTS-1:0]        req_ready_o,
  input  dma_req_t     [WR_CLIENTS-1:0]        req_i,
  input  logic         [WR_CLIENTS-1:0]        beat_valid_i,
  output logic         [WR_CLIENTS-1:0]        beat_ready_o,
  input  dma_wr_beat_t [WR_CLIENTS-1:0]        beat_i,
  output logic         [WR_CLIENTS-1:0]        done_valid_o,
  input  logic         [WR_CLIENTS-1:0]        done_ready_i,
  output status_e      [WR_CLIENTS-1:0]        done_status_o,

  // scatter-list fetches through the read engine
  output logic         [WR_CLIENTS-1:0]        fetch_valid_o,
  output addr_t        [WR_CLIENTS-1:0]        fetch_addr_o,
  input  logic         [WR_CLIENTS-1:0]        fetch_grant_i,
  input  logic         [WR_CLIENTS-1:0]        entry_valid_i,
  input  sg_entry_t                            entry_i,
  input  logic                                 entry_err_i,

  // axi4 write channels
  output logic [AXI_ID_W-1:0]                  m_axi_awid_o,
  output addr_t                                m_axi_awaddr_o,
  output logic [7:0]                           m_axi_awlen_o,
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
  output logic                                 m_axi_bready_o,

  output logic                                 comb_busy_o,
  output logic                                 idle_o
);

  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned AW_QUEUE_DEPTH = 2;
  localparam int unsigned CNT_W = $clog2(OUTSTANDING + 1);

  logic      [WR_CLIENTS-1:0] burst_valid;
  wr_addr_t  [WR_CLIENTS-1:0] burst;
  logic      [WR_CLIENTS-1:0] burst_drop;
  logic      [WR_CLIENTS-1:0] burst_grant;
  logic      [WR_CLIENTS-1:0] data_valid;
  wr_entry_t [WR_CLIENTS-1:0] data;
  logic      [WR_CLIENTS-1:0] data_ready;
  logic      [WR_CLIENTS-1:0] resp_valid;
  logic      [WR_CLIENTS-1:0] resp_err;
  logic      [WR_CLIENTS-1:0] busy;

  logic [WR_CLIENTS-1:0]      aw_req;
  logic [WR_CLIENTS-1:0]      aw_grant;
  logic [WR_CLIENT_W-1:0]     aw_index;
  logic                       aw_space;
  logic                       aw_room;
  axi_addr_t                  aw_out;
  logic [$clog2(AW_QUEUE_DEPTH+1)-1:0] aw_count;
  logic                       grant_issue;

  logic [CNT_W-1:0]           outstanding_q;
  logic [CNT_W-1:0]           w_waiting_q;
  logic                       w_hold;
  logic                       w_start;
  logic [WR_CLIENTS-1:0][CNT_W-1:0] client_count_q;

  logic                       order_ready;
  logic                       order_valid;
  wr_order_t                  order;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic                       w_free;
  logic                       w_step;
  logic                       w_end;
  burst_len_t                 w_index_q;
  logic                       wvalid_q;
  beat_t                      wdata_q;
  logic [AXI_STRB_W-1:0]      wstrb_q;
  logic                       wlast_q;

  logic                       b_valid_q;
  logic [AXI_ID_W-1:0]        b_id_q;
  logic [1:0]                 b_resp_q;
  logic [WR_CLIENTS-1:0]      client_hit;
  logic                       b_known;

  // client channels
  for (genvar c = 0; c < int'(WR_CLIENTS); c++) begin : g_client
    if (!COMBINE_EN && (c == int'(WR_COMB))) begin : g_absent
      assign req_ready_o[c]   = 1'b0;
      assign beat_ready_o[c]  = 1'b0;
      assign done_valid_o[c]  = 1'b0;
      assign done_status_o[c] = ST_OK;
      assign fetch_valid_o[c] = 1'b0;
      assign fetch_addr_o[c]  = '0;
      assign burst_valid[c]   = 1'b0;
      assign burst[c]         = '0;
      assign burst_drop[c]    = 1'b0;
      assign data_valid[c]    = 1'b0;
      assign data[c]          = '0;
      assign busy[c]          = 1'b0;

      // the client is tied off in this build
      logic unused_client;
      assign unused_client = ^{req_valid_i[c], req_i[c], beat_valid_i[c], beat_i[c],
                               done_ready_i[c], fetch_grant_i[c], entry_valid_i[c],
                               burst_grant[c], data_ready[c], resp_valid[c], resp_err[c]};
    end else begin : g_present
      pcp_dma_wr_ch #(
        .BUF_DEPTH   ((c == int'(WR_CPL)) ? WR_BUF_DEPTH_SMALL : WR_BUF_DEPTH),
        .OPEN_MAX    (OPEN_MAX),
        .OUTSTANDING (OUTSTANDING)
      ) u_ch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (req_valid_i[c]),
        .req_ready_o   (req_ready_o[c]),
        .req_i         (req_i[c]),
        .beat_valid_i  (beat_valid_i[c]),
        .beat_ready_o  (beat_ready_o[c]),
        .beat_i        (beat_i[c]),
        .done_valid_o  (done_valid_o[c]),
        .done_ready_i  (done_ready_i[c]),
        .done_status_o (done_status_o[c]),
        .fetch_valid_o (fetch_valid_o[c]),
        .fetch_addr_o  (fetch_addr_o[c]),
        .fetch_grant_i (fetch_grant_i[c]),
        .entry_valid_i (entry_valid_i[c]),
        .entry_i       (entry_i),
        .entry_err_i   (entry_err_i),
        .burst_valid_o (burst_valid[c]),
        .burst_o       (burst[c]),
        .burst_drop_o  (burst_drop[c]),
        .burst_grant_i (burst_grant[c]),
        .data_valid_o  (data_valid[c]),
        .data_o        (data[c]),
        .data_ready_i  (data_ready[c]),
        .resp_valid_i  (resp_valid[c]),
        .resp_err_i    (resp_err[c]),
        .busy_o        (busy[c])
      );
    end
  end

  // address arbitration, where a dropped burst takes no address slot
  // the grant waits on the address queue's own count and never on the port's ready
  assign aw_room = aw_space && (outstanding_q < CNT_W'(OUTSTANDING));
  assign aw_req  = burst_valid & (burst_drop | {WR_CLIENTS{aw_room}}) & {WR_CLIENTS{order_ready}};

  pcp_dma_rr #(
    .N(WR_CLIENTS)
  ) u_aw_rr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (aw_req),
    .advance_i (1'b1),
    .grant_o   (aw_grant),
    .index_o   (aw_index)
  );

  assign burst_grant = aw_grant;
  assign grant_issue = (aw_grant != '0) && !burst_drop[aw_index];

  // address queue, two entries so that one address can leave per cycle
  pcp_fifo #(
    .data_t (axi_addr_t),
    .DEPTH  (AW_QUEUE_DEPTH)
  ) u_aw (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (grant_issue),
    .in_ready_o  (aw_space),
    .in_data_i   ('{id: AXI_ID_W'(aw_index), addr: burst[aw_index].addr, len: burst[aw_index].len}),
    .out_valid_o (m_axi_awvalid_o),
    .out_ready_i (m_axi_awready_i),
    .out_data_o  (aw_out),
    .count_o     (aw_count)
  );

  assign m_axi_awid_o   = aw_out.id;
  assign m_axi_awaddr_o = aw_out.addr;
  assign m_axi_awlen_o  = 8'(aw_out.len);

  // write data in address order
  pcp_fifo #(
    .data_t (wr_order_t),
    .DEPTH  (ORDER_DEPTH)
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (aw_grant != '0),
    .in_ready_o  (order_ready),
    .in_data_i   ('{client: aw_index, len: burst[aw_index].len, drop: burst_drop[aw_index]}),
    .out_valid_o (order_valid),
    .out_ready_i (w_end),
    .out_data_o  (order),
    .count_o     (order_count)
  );

  // a burst's data waits while its address is the second entry of the address queue, because
  // every W beat must follow its AW on the port
  assign w_hold = (aw_count == ($bits(aw_count))'(AW_QUEUE_DEPTH)) &&
                  (w_waiting_q == CNT_W'(1)) && (w_index_q == '0);
  assign w_free = !wvalid_q || m_axi_wready_i;
  assign w_step = order_valid && data_valid[order.client] && (order.drop || (w_free && !w_hold));
  assign w_start = w_step && !order.drop && (w_index_q == '0);
  assign w_end  = w_step && (w_index_q == order.len);

  always_comb begin
    data_ready = '0;
    data_ready[order.client] = w_step;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_index_q <= '0;
      wvalid_q  <= 1'b0;
      wdata_q   <= '0;
      wstrb_q   <= '0;
      wlast_q   <= 1'b0;
    end else begin
      if (w_step) begin
        w_index_q <= w_end ? '0 : w_index_q + 1'b1;
      end
      if (w_step && !order.drop) begin
        wvalid_q <= 1'b1;
        wdata_q  <= data[order.client].data;
        wstrb_q  <= data[order.client].strb;
        wlast_q  <= w_end;
      end else if (m_axi_wready_i) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_wdata_o  = wdata_q;
  assign m_axi_wstrb_o  = wstrb_q;
  assign m_axi_wlast_o  = wlast_q;

  // write responses, registered before use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid_i;
      if (m_axi_bvalid_i) begin
        b_id_q   <= m_axi_bid_i;
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  // the block's reset is released from a flop, so ready follows it directly
  assign m_axi_bready_o = rst_ni;

  // a response for no outstanding burst is dropped
  always_comb begin
    for (int c = 0; c < int'(WR_CLIENTS); c++) begin
      client_hit[c] = (b_id_q == AXI_ID_W'(c)) && (client_count_q[c] != '0);
    end
  end

  assign b_known    = (client_hit != '0);
  assign resp_valid = client_hit & {WR_CLIENTS{b_valid_q}};
  assign resp_err   = resp_valid & {WR_CLIENTS{b_resp_q != AXI_RESP_OKAY}};

  // outstanding bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= '0;
      w_waiting_q    <= '0;
      client_count_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CNT_W'(grant_issue) - CNT_W'(b_valid_q && b_known);
      w_waiting_q   <= w_waiting_q + CNT_W'(grant_issue) - CNT_W'(w_start);
      for (int c = 0; c < int'(WR_CLIENTS); c++) begin
        client_count_q[c] <= client_count_q[c] +
                             CNT_W'(grant_issue && (aw_index == WR_CLIENT_W'(c))) -
                             CNT_W'(resp_valid[c]);
      end
    end
  end

  assign comb_busy_o = busy[WR_COMB];

  assign idle_o = (outstanding_q == '0) && (aw_count == '0) && !wvalid_q && !order_valid &&
                  !b_valid_q && (busy == '0);

`ifdef PCP_ASSERTIONS_ON
  // burst lengths in address order, checked against the data channel
  logic       ghost_valid;
  burst_len_t ghost_len;
  burst_len_t ghost_seen_q;
  logic       w_fire;
  logic       ghost_ready;
  logic [$clog2(ORDER_DEPTH+1)-1:0] ghost_count;

  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;

  pcp_fifo #(
    .data_t (burst_len_t),
    .DEPTH  (ORDER_DEPTH)
  ) u_ghost (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (grant_issue),
    .in_ready_o  (ghost_ready),
    .in_data_i   (burst[aw_index].len),
    .out_valid_o (ghost_valid),
    .out_ready_i (w_fire && m_axi_wlast_o),
    .out_data_o  (ghost_len),
    .count_o     (ghost_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_seen_q <= '0;
    end else if (w_fire) begin
      ghost_seen_q <= m_axi_wlast_o ? '0 : ghost_seen_q + 1'b1;
    end
  end

  // every outstanding burst belongs to one client
  logic [CNT_W-1:0] issued;

  always_comb begin
    issued = '0;
    for (int c = 0; c < int'(WR_CLIENTS); c++) begin
      issued += client_count_q[c];
    end
  end

  `PCP_ASSERT(ghost_room_a, grant_issue |-> ghost_ready, clk_i, rst_ni)
  `PCP_ASSERT(ghost_order_a, ghost_count <= order_count + 1'b1, clk_i, rst_ni)
  `PCP_ASSERT(outstanding_sum_a, outstanding_q == issued, clk_i, rst_ni)
  `PCP_ASSERT(w_burst_known_a, m_axi_wvalid_o |-> ghost_valid, clk_i, rst_ni)
  `PCP_ASSERT(w_last_a, m_axi_wvalid_o |-> (m_axi_wlast_o == (ghost_seen_q == ghost_len)), clk_i,
              rst_ni)
`endif

  `PCP_ASSERT_HANDSHAKE(aw_hs_a, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                    m_axi_awlen_o}, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(w_hs_a, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                 m_axi_wlast_o}, clk_i, rst_ni)
  `PCP_ASSERT(aw_len_a, m_axi_awvalid_o |-> (m_axi_awlen_o < 8'(BURST_BEATS)), clk_i, rst_ni)
  `PCP_ASSERT(
    aw_4k_a,
    m_axi_awvalid_o |-> ((13'(m_axi_awaddr_o[11:0]) + 13'({m_axi_awlen_o, 4'b0000}) + 13'(BEAT_BYTES)) <= 13'd4096),
    clk_i, rst_ni)
  `PCP_ASSERT(aw_aligned_a, m_axi_awvalid_o |-> (m_axi_awaddr_o[BEAT_OFF_W-1:0] == '0), clk_i,
              rst_ni)
  `PCP_ASSERT(w_waiting_range_a, w_waiting_q <= outstanding_q, clk_i, rst_ni)
  `PCP_ASSERT(outstanding_range_a, outstanding_q <= CNT_W'(OUTSTANDING), clk_i, rst_ni)
  `PCP_ASSERT(b_id_known_a, b_valid_q |-> b_known, clk_i, rst_ni)
  `PCP_ASSERT(w_strb_a, m_axi_wvalid_o |-> (m_axi_wstrb_o != '0), clk_i, rst_ni)
  `PCP_ASSERT(w_order_a, w_step |-> data_valid[order.client], clk_i, rst_ni)
  `PCP_ASSERT(bready_high_a, m_axi_bready_o |=> m_axi_bready_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(awvalid_known_a, m_axi_awvalid_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(wvalid_known_a, m_axi_wvalid_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(bready_known_a, m_axi_bready_o, clk_i, rst_ni)

endmodule

// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_dma_wr_props
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter  int unsigned OPEN_MAX    = WR_OPEN_MAX,
  parameter  int unsigned OUTSTANDING = WR_OUTSTANDING,
  localparam int unsigned CLIENTS     = WR_CLIENTS,
  localparam int unsigned BEATS_W     = XFER_LEN_W - BEAT_OFF_W + 1,
  localparam int unsigned QUEUE       = OUTSTANDING,
  localparam int unsigned QPTR_W      = $clog2(QUEUE),
  localparam int unsigned COUNT_W     = $clog2(QUEUE + 1) + 1,
  localparam int unsigned SLOT_W      = $clog2(OPEN_MAX),
  localparam int unsigned OPEN_W      = $clog2(OPEN_MAX + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic         [CLIENTS-1:0]  req_valid_i,
  input  dma_req_t     [CLIENTS-1:0]  req_i,
  input  logic         [CLIENTS-1:0]  beat_valid_i,
  input  dma_wr_beat_t [CLIENTS-1:0]  beat_i,
  input  logic         [CLIENTS-1:0]  done_ready_i,
  input  logic         [CLIENTS-1:0]  fetch_grant_i,
  input  logic         [CLIENTS-1:0]  entry_valid_i,
  input  sg_entry_t                   entry_i,
  input  logic                        entry_err_i,
  input  logic                        awready_i,
  input  logic                        wready_i,
  input  logic         [AXI_ID_W-1:0] bid_i,
  input  logic         [1:0]          bresp_i,
  input  logic                        bvalid_i,
  output logic         [CLIENTS-1:0]  req_ready_o,
  output logic         [CLIENTS-1:0]  beat_ready_o,
  output logic         [CLIENTS-1:0]  done_valid_o,
  output status_e      [CLIENTS-1:0]  done_status_o,
  output logic         [CLIENTS-1:0]  fetch_valid_o,
  output logic         [CLIENTS-1:0]  fetch_pending_o,
  output logic         [CLIENTS-1:0]  beat_open_o,
  output logic         [CLIENTS-1:0]  beat_last_o,
  output logic         [CLIENTS-1:0]  resp_allowed_o,
  output logic                        awvalid_o,
  output logic                        wvalid_o,
  output logic                        comb_busy_o
);

  addr_t [CLIENTS-1:0]        fetch_addr;
  logic  [AXI_ID_W-1:0]       awid;
  addr_t                      awaddr;
  logic  [7:0]                awlen;
  beat_t                      wdata;
  logic  [AXI_STRB_W-1:0]     wstrb;
  logic                       wlast;
  logic                       bready;
  logic                       idle;

  typedef logic [SLOT_W-1:0] slot_t;

  pcp_dma_wr #(
    .OPEN_MAX    (OPEN_MAX),
    .OUTSTANDING (OUTSTANDING)
  ) u_wr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .req_i           (req_i),
    .beat_valid_i    (beat_valid_i),
    .beat_ready_o    (beat_ready_o),
    .beat_i          (beat_i),
    .done_valid_o    (done_valid_o),
    .done_ready_i    (done_ready_i),
    .done_status_o   (done_status_o),
    .fetch_valid_o   (fetch_valid_o),
    .fetch_addr_o    (fetch_addr),
    .fetch_grant_i   (fetch_grant_i),
    .entry_valid_i   (entry_valid_i),
    .entry_i         (entry_i),
    .entry_err_i     (entry_err_i),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awvalid_o (awvalid_o),
    .m_axi_awready_i (awready_i),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_wvalid_o  (wvalid_o),
    .m_axi_wready_i  (wready_i),
    .m_axi_bid_i     (bid_i),
    .m_axi_bresp_i   (bresp_i),
    .m_axi_bvalid_i  (bvalid_i),
    .m_axi_bready_o  (bready),
    .comb_busy_o     (comb_busy_o),
    .idle_o          (idle)
  );

  // addresses and data are not checked here
  logic unused_payload;

  assign unused_payload = ^{fetch_addr, awaddr, wdata, wstrb, bready, idle};

  // handshakes
  logic [CLIENTS-1:0] start;
  logic [CLIENTS-1:0] beat_fire;
  logic [CLIENTS-1:0] done_fire;
  logic               aw_fire;
  logic               w_fire;
  logic               w_end;
  logic               aw_new;
  logic               aw_wait_q;

  assign start     = req_valid_i & req_ready_o;
  assign beat_fire = beat_valid_i & beat_ready_o;
  assign done_fire = done_valid_o & done_ready_i;
  assign aw_fire   = awvalid_o && awready_i;
  assign w_fire    = wvalid_o && wready_i;
  assign w_end     = w_fire && wlast;

  // an address is new in its first cycle of valid
  assign aw_new = awvalid_o && !aw_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= awvalid_o && !awready_i;
    end
  end

  // issued addresses in order, for the data channel
  typedef struct packed {
    logic [WR_CLIENT_W-1:0] id;
    burst_len_t             len;
  } issued_t;

  issued_t [QUEUE-1:0] w_queue_q;
  logic [QPTR_W-1:0]   w_head_q;
  logic [QPTR_W-1:0]   w_tail_q;
  logic [COUNT_W-1:0]  w_count_q;
  burst_len_t          w_index_q;
  issued_t             w_head;

  assign w_head = w_queue_q[w_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_queue_q <= '0;
      w_head_q  <= '0;
      w_tail_q  <= '0;
      w_count_q <= '0;
      w_index_q <= '0;
    end else begin
      if (aw_new) begin
        w_queue_q[w_tail_q] <= '{id: WR_CLIENT_W'(awid), len: burst_len_t'(awlen)};
        w_tail_q            <= w_tail_q + 1'b1;
      end
      if (w_end) begin
        w_head_q <= w_head_q + 1'b1;
      end
      if (w_fire) begin
        w_index_q <= wlast ? '0 : w_index_q + 1'b1;
      end
      w_count_q <= w_count_q + COUNT_W'(aw_new) - COUNT_W'(w_end);
    end
  end

  // bursts issued and not answered, in total and per id
  logic [COUNT_W-1:0]                outstanding_q;
  logic [CLIENTS-1:0][COUNT_W-1:0]   aw_ahead_q;
  logic [CLIENTS-1:0][COUNT_W-1:0]   w_ahead_q;
  logic [WR_CLIENT_W-1:0]            b_client;

  assign b_client = WR_CLIENT_W'(bid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      aw_ahead_q    <= '0;
      w_ahead_q     <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(aw_new) - COUNT_W'(bvalid_i);
      for (int c = 0; c < int'(CLIENTS); c++) begin
        aw_ahead_q[c] <= aw_ahead_q[c] + COUNT_W'(aw_fire && (awid == AXI_ID_W'(c))) -
                         COUNT_W'(bvalid_i && (bid_i == AXI_ID_W'(c)));
        w_ahead_q[c]  <= w_ahead_q[c] + COUNT_W'(w_end && (w_head.id == WR_CLIENT_W'(c))) -
                         COUNT_W'(bvalid_i && (bid_i == AXI_ID_W'(c)));
      end
    end
  end

  // per client: beats owed, fetches, transfers and the transfer of each issued burst
  logic [CLIENTS-1:0][BEATS_W-1:0] beats_left_q;
  logic [CLIENTS-1:0]              pending_q;
  logic [CLIENTS-1:0][OPEN_W-1:0]  open_q;
  slot_t [CLIENTS-1:0]             head_q;
  logic [CLIENTS-1:0]              grant;
  logic [CLIENTS-1:0]              tag_open;
  logic [CLIENTS-1:0]              head_answered;
  logic [CLIENTS-1:0][COUNT_W-1:0] tag_count;
  slot_t [CLIENTS-1:0]             queued_slot;
  slot_t                           grant_tag;
  slot_t                           grant_tag_q;

  for (genvar c = 0; c < int'(CLIENTS); c++) begin : g_client
    slot_t [QUEUE-1:0]                tags_q;
    logic [QPTR_W-1:0]                tag_head_q;
    logic [QPTR_W-1:0]                tag_tail_q;
    logic [COUNT_W-1:0]               tag_count_q;
    logic [OPEN_MAX-1:0][COUNT_W-1:0] slot_out_q;
    logic                             issue;
    logic                             answer;
    logic [BEATS_W-1:0]               req_beats;

    assign issue     = aw_new && (awid == AXI_ID_W'(c));
    assign answer    = bvalid_i && (bid_i == AXI_ID_W'(c));
    assign req_beats = BEATS_W'(({1'b0, req_i[c].len} + 33'(BEAT_BYTES - 1)) >> BEAT_OFF_W);

    // the transfer slot of a granted burst, as the channel queued it
    assign grant[c]    = u_wr.grant_issue && (u_wr.aw_index == WR_CLIENT_W'(c));
    assign queued_slot[c] = u_wr.g_client[c].g_present.u_ch.queued.slot;
    assign tag_open[c]    = ({1'b0, slot_t'(queued_slot[c] - head_q[c])} < open_q[c]);

    assign head_answered[c] = (slot_out_q[head_q[c]] == '0);
    assign tag_count[c]     = tag_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_left_q[c] <= '0;
        pending_q[c]    <= 1'b0;
        open_q[c]       <= '0;
        head_q[c]       <= '0;
        tags_q          <= '0;
        tag_head_q      <= '0;
        tag_tail_q      <= '0;
        tag_count_q     <= '0;
        slot_out_q      <= '0;
      end else begin
        if (start[c]) begin
          beats_left_q[c] <= req_beats;
        end else if (beat_fire[c]) begin
          beats_left_q[c] <= beats_left_q[c] - 1'b1;
        end

        if (fetch_grant_i[c]) begin
          pending_q[c] <= 1'b1;
        end else if (entry_valid_i[c]) begin
          pending_q[c] <= 1'b0;
        end

        open_q[c] <= open_q[c] + OPEN_W'(start[c]) - OPEN_W'(done_fire[c]);
        if (done_fire[c]) begin
          head_q[c] <= head_q[c] + 1'b1;
        end

        if (issue) begin
          tags_q[tag_tail_q] <= grant_tag_q;
          tag_tail_q         <= tag_tail_q + 1'b1;
        end
        if (answer) begin
          tag_head_q <= tag_head_q + 1'b1;
        end
        tag_count_q <= tag_count_q + COUNT_W'(issue) - COUNT_W'(answer);
        for (int t = 0; t < int'(OPEN_MAX); t++) begin
          slot_out_q[t] <= slot_out_q[t] + COUNT_W'(issue && (grant_tag_q == slot_t'(t))) -
                           COUNT_W'(answer && (tags_q[tag_head_q] == slot_t'(t)));
        end
      end
    end
  end

  always_comb begin
    grant_tag = '0;
    for (int c = 0; c < int'(CLIENTS); c++) begin
      if (grant[c]) begin
        grant_tag = queued_slot[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_tag_q <= '0;
    end else if (u_wr.grant_issue) begin
      grant_tag_q <= grant_tag;
    end
  end

  assign fetch_pending_o = pending_q;

  for (genvar c = 0; c < int'(CLIENTS); c++) begin : g_port
    assign beat_open_o[c]    = (beats_left_q[c] != '0);
    assign beat_last_o[c]    = (beats_left_q[c] == BEATS_W'(1));
    assign resp_allowed_o[c] = (aw_ahead_q[c] != '0) && (w_ahead_q[c] != '0);
  end

  // client requests and beats held until taken
  logic [CLIENTS-1:0] req_wait_q;
  logic [CLIENTS-1:0] beat_wait_q;
  dma_req_t     [CLIENTS-1:0] req_last_q;
  dma_wr_beat_t [CLIENTS-1:0] beat_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q  <= '0;
      beat_wait_q <= '0;
      req_last_q  <= '0;
      beat_last_q <= '0;
    end else begin
      req_wait_q  <= req_valid_i & ~req_ready_o;
      beat_wait_q <= beat_valid_i & ~beat_ready_o;
      req_last_q  <= req_i;
      beat_last_q <= beat_i;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
`endif

  for (genvar c = 0; c < int'(CLIENTS); c++) begin : g_check
    logic held_req;
    logic held_beat;
    logic owed_beat;
    logic grant_fetch;
    logic entry_owed;
    logic req_len;
    logic open_range;
    logic done_open;
    logic done_answered;
    logic done_input;
    logic issue_open;

    // client and read engine contracts
    assign held_req    = !req_wait_q[c] || (req_valid_i[c] && (req_i[c] == req_last_q[c]));
    assign held_beat   = !beat_wait_q[c] || (beat_valid_i[c] && (beat_i[c] == beat_last_q[c]));
    assign owed_beat   = !beat_valid_i[c] || (beat_open_o[c] && (beat_i[c].last == beat_last_o[c]));
    assign req_len     = !req_valid_i[c] || (!beat_open_o[c] && (req_i[c].len != '0));
    assign grant_fetch = !fetch_grant_i[c] || (fetch_valid_o[c] && !pending_q[c]);
    assign entry_owed  = !entry_valid_i[c] || pending_q[c];

    // transfers open, and done reports after every response of their transfer
    assign open_range    = (open_q[c] <= OPEN_W'(OPEN_MAX));
    assign done_open     = !done_valid_o[c] || (open_q[c] != '0);
    assign done_answered = !done_valid_o[c] || head_answered[c];
    assign done_input    = !done_valid_o[c] || !(beat_open_o[c] && (open_q[c] == OPEN_W'(1)));
    assign issue_open    = !grant[c] || tag_open[c];

`ifdef FORMAL
    held_req_m : assume property (@(posedge clk_i) disable iff (!rst_ni) held_req);
    held_beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni) held_beat);
    owed_beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni) owed_beat);
    req_len_m : assume property (@(posedge clk_i) disable iff (!rst_ni) req_len);
    grant_fetch_m : assume property (@(posedge clk_i) disable iff (!rst_ni) grant_fetch);
    entry_owed_m : assume property (@(posedge clk_i) disable iff (!rst_ni) entry_owed);

    open_limit_a : assert property (@(posedge clk_i) disable iff (!rst_ni) open_range);
    done_open_a : assert property (@(posedge clk_i) disable iff (!rst_ni) done_open);
    done_answered_a : assert property (@(posedge clk_i) disable iff (!rst_ni) done_answered);
    done_input_a : assert property (@(posedge clk_i) disable iff (!rst_ni) done_input);
    issue_open_a : assert property (@(posedge clk_i) disable iff (!rst_ni) issue_open);
`else
    held_req_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
      (req_valid_i[c] && !req_ready_o[c]) |=> (req_valid_i[c] && $stable(req_i[c])));
    held_beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_valid_i[c] && !beat_ready_o[c]) |=> (beat_valid_i[c] && $stable(beat_i[c])));
    owed_beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i[c] |-> (beat_open_o[c] && (beat_i[c].last == beat_last_o[c])));
    req_len_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] |-> (!beat_open_o[c] && (req_i[c].len != '0)));
    grant_fetch_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_grant_i[c] |-> (fetch_valid_o[c] && !pending_q[c]));
    entry_owed_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i[c] |-> pending_q[c]);

    open_limit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q[c] <= OPEN_W'(OPEN_MAX));
    done_open_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o[c] |-> (open_q[c] != '0));
    done_answered_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o[c] |-> head_answered[c]);
    done_input_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o[c] |-> !(beat_open_o[c] && (open_q[c] == OPEN_W'(1))));
    issue_open_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant[c] |-> tag_open[c]);
`endif
  end

  // each limit reached and holding back a burst or a request for a second cycle
  logic burst_held;
  logic burst_held_q;
  logic open_held;
  logic open_held_q;

  assign burst_held = (outstanding_q == COUNT_W'(OUTSTANDING)) &&
                      ((u_wr.burst_valid & ~u_wr.burst_drop) != '0);
  assign open_held  = req_valid_i[WR_CPL] && (open_q[WR_CPL] == OPEN_W'(OPEN_MAX));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_held_q <= 1'b0;
      open_held_q  <= 1'b0;
    end else begin
      burst_held_q <= burst_held;
      open_held_q  <= open_held;
    end
  end

  // the memory: one entry at a time from the read engine, and responses only to written bursts
  logic one_entry;
  logic b_owed;
  logic w_owned;
  logic w_last_beat;
  logic w_room;
  logic limit;
  logic comb_covered;

  assign one_entry    = ((entry_valid_i & (entry_valid_i - 1'b1)) == '0) &&
                        ((fetch_grant_i & (fetch_grant_i - 1'b1)) == '0);
  assign b_owed       = !bvalid_i || ((bid_i < AXI_ID_W'(CLIENTS)) && resp_allowed_o[b_client]);

  // the data channel follows its addresses, and the write limit holds
  assign w_owned      = !wvalid_o || (w_count_q != '0);
  assign w_last_beat  = !wvalid_o || (wlast == (w_index_q == w_head.len));
  assign w_room       = !aw_new || (w_count_q < COUNT_W'(QUEUE));
  assign limit        = (outstanding_q <= COUNT_W'(OUTSTANDING));
  assign comb_covered = comb_busy_o || ((open_q[WR_COMB] == '0) && (tag_count[WR_COMB] == '0));

`ifdef FORMAL
  one_entry_m : assume property (@(posedge clk_i) disable iff (!rst_ni) one_entry);
  b_owed_m : assume property (@(posedge clk_i) disable iff (!rst_ni) b_owed);

  // two write clients, the completion writer and the combining write-back
  two_clients_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (req_valid_i[WR_DEC_RESULT] == 1'b0) && (req_valid_i[WR_ENC_OUT] == 1'b0));

  w_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni) w_owned);
  w_beats_a : assert property (@(posedge clk_i) disable iff (!rst_ni) w_last_beat);
  w_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni) w_room);
  burst_limit_a : assert property (@(posedge clk_i) disable iff (!rst_ni) limit);
  comb_busy_a : assert property (@(posedge clk_i) disable iff (!rst_ni) comb_covered);

  both_issued_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_new && (tag_count[WR_CPL] != '0) && (tag_count[WR_COMB] != '0));
  interleaved_done_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_fire[WR_COMB] && (tag_count[WR_CPL] != '0) && (open_q[WR_COMB] > OPEN_W'(1)));
  error_done_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_fire[WR_CPL] && (done_status_o[WR_CPL] == ST_DMA_ERROR));
  burst_limit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    burst_held && burst_held_q);
  open_limit_c : cover property (@(posedge clk_i) disable iff (!rst_ni) open_held && open_held_q);
`else
  one_entry_m : assume property (@(posedge clk_i) disable iff (!rst_ni) one_entry);
  b_owed_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid_i |-> ((bid_i < AXI_ID_W'(CLIENTS)) && resp_allowed_o[b_client]));

  w_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid_o |-> (w_count_q != '0));
  w_beats_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid_o |-> (wlast == (w_index_q == w_head.len)));
  w_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_new |-> (w_count_q < COUNT_W'(QUEUE)));
  burst_limit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q <= COUNT_W'(OUTSTANDING));
  comb_busy_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((open_q[WR_COMB] != '0) || (tag_count[WR_COMB] != '0)) |-> comb_busy_o);
`endif

endmodule

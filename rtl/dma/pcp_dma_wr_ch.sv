`include "pcp_assert.svh"

module pcp_dma_wr_ch
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter int unsigned BUF_DEPTH = WR_BUF_DEPTH,
  parameter int unsigned OPEN_MAX = WR_OPEN_MAX,
  parameter int unsigned OUTSTANDING = WR_OUTSTANDING
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  // client
  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  dma_req_t     req_i,
  input  logic         beat_valid_i,
  output logic         beat_ready_o,
  input  dma_wr_beat_t beat_i,
  output logic         done_valid_o,
  input  logic         done_ready_i,
  output status_e      done_status_o,

  // scatter-list entry fetch
  output logic         fetch_valid_o,
  output addr_t        fetch_addr_o,
  input  logic         fetch_grant_i,
  input  logic         entry_valid_i,
  input  sg_entry_t    entry_i,
  input  logic         entry_err_i,

  // fully buffered burst to the address arbiter, dropped after an error
  output logic         burst_valid_o,
  output wr_addr_t     burst_o,
  output logic         burst_drop_o,
  input  logic         burst_grant_i,

  // buffered beats to the data channel
  output logic         data_valid_o,
  output wr_entry_t    data_o,
  input  logic         data_ready_i,

  // write response to the oldest issued burst of this client
  input  logic         resp_valid_i,
  input  logic         resp_err_i,

  output logic         busy_o
);

  localparam int unsigned ACC_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned FILL_W = $clog2(ACC_BYTES + 1);
  localparam int unsigned RING_W = $clog2(ACC_BYTES);
  localparam int unsigned COMPLETE_W = $clog2(WR_BURST_QUEUE + 1);

  // transfer slots, a power of two so that the ring indices wrap at the last slot
  localparam int unsigned SLOT_W = $clog2(OPEN_MAX);
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX + 1);
  localparam int unsigned XFER_BURSTS_W = $clog2(WR_BURST_QUEUE + OUTSTANDING + 1);
  localparam int unsigned ISSUED_W = $clog2(OUTSTANDING + 1);

  typedef logic [SLOT_W-1:0] slot_t;

  // write burst queued with the transfer it belongs to
  typedef struct packed {
    wr_addr_t burst;
    slot_t    slot;
  } queued_t;

  if (OPEN_MAX != (1 << SLOT_W)) begin : g_open_check
    $error("OPEN_MAX must be a power of two");
  end

  // transfers open, oldest at the head, and the one taking client beats
  slot_t        head_q;
  slot_t        tail_q;
  logic [OPEN_W-1:0] open_q;
  logic         input_q;
  slot_t        input_slot_q;
  status_e [OPEN_MAX-1:0] slot_status_q;
  logic [OPEN_MAX-1:0][XFER_BURSTS_W-1:0] slot_bursts_q;

  logic         start;
  logic         stopped;
  logic         input_end;
  logic         done_fire;
  logic         head_busy;

  queued_t      queued;
  logic         grant_drop;
  logic         grant_issue;
  logic         issued_ready;
  logic         issued_valid;
  slot_t        issued_slot;
  logic [ISSUED_W-1:0] issued_count;

  logic         piece_valid;
  logic         piece_ready;
  piece_t       piece;
  logic         walker_dma_error;
  logic         walker_sg_error;
  logic         walker_fail;
  logic         walker_idle;
  logic         split_valid;
  logic         split_ready;
  burst_t       split_burst;
  logic         split_idle;

  logic         shape_ready;
  logic         shape_valid;
  burst_shape_t shape;
  logic         shape_bypass;
  logic         head_valid;
  burst_shape_t head;
  logic         addr_ready;
  logic         addr_valid;
  logic [COMPLETE_W-1:0] complete_q;
  logic [COMPLETE_W-1:0] shape_count;
  logic [COMPLETE_W-1:0] addr_count;

  // realignment ring, filled a half at a time by client beats
  logic [ACC_BYTES-1:0][7:0] ring_q;
  logic [RING_W-1:0]         rd_pos_q;
  logic                      wr_half_q;
  logic [FILL_W-1:0]         fill_q;
  logic                      last_taken_q;

  // destination beat, decoded a cycle ahead of its emit
  logic                      dest_valid_q;
  beat_off_t                 dest_low_q;
  logic [FILL_W-1:0]         dest_used_q;
  logic [AXI_STRB_W-1:0]     dest_strb_q;
  logic                      dest_end_q;
  logic                      dest_final_q;
  burst_len_t                dest_left_q;
  beat_off_t                 dest_last_off_q;

  logic                      dest_free;
  logic                      dest_step;
  beat_off_t                 next_low;
  beat_off_t                 next_high;
  logic [FILL_W-1:0]         next_used;
  logic [AXI_STRB_W-1:0]     next_strb;

  logic                      buf_ready;
  logic                      emit;
  logic                      burst_end;
  logic [FILL_W-1:0]         fill_left;
  logic [FILL_W-1:0]         fill_after;
  logic                      room;
  logic                      drain;
  logic                      take_beat;
  logic                      append;
  logic [RING_W-1:0]         source_pos;
  wr_entry_t                 entry;

  // transfer state, with no request taken while the reset is held
  assign start       = req_valid_i && req_ready_o;
  assign req_ready_o = rst_ni && !input_q && (open_q != OPEN_W'(OPEN_MAX));
  assign stopped     = input_q && (slot_status_q[input_slot_q] != ST_OK);
  assign input_end   = input_q && walker_idle && split_idle && !shape_valid && !dest_valid_q &&
                       last_taken_q;
  assign busy_o      = (open_q != '0);

  // the head transfer reports once it takes no beats and every burst of it has ended
  assign head_busy     = input_q && (input_slot_q == head_q);
  assign done_valid_o  = (open_q != '0) && !head_busy && (slot_bursts_q[head_q] == '0);
  assign done_status_o = slot_status_q[head_q];
  assign done_fire     = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      open_q       <= '0;
      input_q      <= 1'b0;
      input_slot_q <= '0;
    end else begin
      if (start) begin
        tail_q       <= tail_q + 1'b1;
        input_q      <= 1'b1;
        input_slot_q <= tail_q;
      end else if (input_end) begin
        input_q <= 1'b0;
      end
      if (done_fire) begin
        head_q <= head_q + 1'b1;
      end
      open_q <= open_q + OPEN_W'(start) - OPEN_W'(done_fire);
    end
  end

  // status and bursts not yet ended, per open transfer
  for (genvar t = 0; t < int'(OPEN_MAX); t++) begin : g_slot
    logic input_hit;
    logic resp_hit;
    logic drop_hit;
    logic formed;

    assign input_hit = input_q && (input_slot_q == slot_t'(t));
    assign resp_hit  = resp_valid_i && (issued_slot == slot_t'(t));
    assign formed    = split_ready && input_hit;
    assign drop_hit  = grant_drop && (queued.slot == slot_t'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_status_q[t] <= ST_OK;
        slot_bursts_q[t] <= '0;
      end else if (start && (tail_q == slot_t'(t))) begin
        slot_status_q[t] <= ST_OK;
        slot_bursts_q[t] <= '0;
      end else begin
        slot_bursts_q[t] <= slot_bursts_q[t] + XFER_BURSTS_W'(formed) -
                            XFER_BURSTS_W'(drop_hit) - XFER_BURSTS_W'(resp_hit);
        if (slot_status_q[t] == ST_OK) begin
          if ((input_hit && walker_dma_error) || (resp_hit && resp_err_i)) begin
            slot_status_q[t] <= ST_DMA_ERROR;
          end else if (input_hit && walker_sg_error) begin
            slot_status_q[t] <= ST_SG_ERROR;
          end
        end
      end
    end
  end

  // pieces and bursts
  pcp_dma_sg u_sg (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start),
    .req_i         (req_i),
    .stop_i        (stopped),
    .fetch_valid_o (fetch_valid_o),
    .fetch_addr_o  (fetch_addr_o),
    .fetch_grant_i (fetch_grant_i),
    .entry_valid_i (entry_valid_i),
    .entry_i       (entry_i),
    .entry_err_i   (entry_err_i),
    .piece_valid_o (piece_valid),
    .piece_o       (piece),
    .piece_ready_i (piece_ready),
    .dma_error_o   (walker_dma_error),
    .sg_error_o    (walker_sg_error),
    .fail_o        (walker_fail),
    .idle_o        (walker_idle)
  );

  pcp_dma_split u_split (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start || stopped),
    .piece_valid_i (piece_valid),
    .piece_ready_o (piece_ready),
    .piece_i       (piece),
    .burst_valid_o (split_valid),
    .burst_ready_i (split_ready),
    .burst_o       (split_burst),
    .idle_o        (split_idle)
  );

  assign split_ready = split_valid && !stopped && shape_ready && addr_ready;

  pcp_fifo #(
    .data_t (burst_shape_t),
    .DEPTH  (WR_BURST_QUEUE)
  ) u_shape (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (split_ready && !shape_bypass),
    .in_ready_o  (shape_ready),
    .in_data_i   (split_burst.shape),
    .out_valid_o (shape_valid),
    .out_ready_i (dest_free),
    .out_data_o  (shape),
    .count_o     (shape_count)
  );

  pcp_fifo #(
    .data_t (queued_t),
    .DEPTH  (WR_BURST_QUEUE)
  ) u_addr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (split_ready),
    .in_ready_o  (addr_ready),
    .in_data_i   ('{burst: '{addr: split_burst.addr, len: split_burst.shape.len},
                    slot: input_slot_q}),
    .out_valid_o (addr_valid),
    .out_ready_i (burst_grant_i),
    .out_data_o  (queued),
    .count_o     (addr_count)
  );

  assign burst_o = queued.burst;

  // bursts whose every beat is in the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else begin
      complete_q <= complete_q + COMPLETE_W'(burst_end) - COMPLETE_W'(burst_grant_i);
    end
  end

  // A burst of a failed transfer takes no address and ends at its grant. No burst is granted in
  // the cycle in which a failed entry sets the status, so a burst of an older transfer waits that
  // cycle too.
  assign burst_valid_o = addr_valid && (complete_q != '0) && !walker_fail;
  assign burst_drop_o  = (slot_status_q[queued.slot] != ST_OK);
  assign grant_drop    = burst_grant_i && burst_drop_o;
  assign grant_issue   = burst_grant_i && !burst_drop_o;

  // transfers of the issued bursts, whose responses return in order on the client's id
  pcp_fifo #(
    .data_t (slot_t),
    .DEPTH  (OUTSTANDING)
  ) u_issued (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (grant_issue),
    .in_ready_o  (issued_ready),
    .in_data_i   (queued.slot),
    .out_valid_o (issued_valid),
    .out_ready_i (resp_valid_i),
    .out_data_o  (issued_slot),
    .count_o     (issued_count)
  );

  // next destination beat, from the head shape or the next beat of the same burst. A new shape
  // goes straight to a free destination beat while the queue is empty, so that the stage adds no
  // cycle to a transfer
  assign dest_free    = !dest_valid_q || burst_end;
  assign dest_step    = emit && !dest_end_q;
  assign shape_bypass = split_ready && !shape_valid && dest_free;
  assign head_valid   = shape_valid || split_ready;
  assign head         = shape_valid ? shape : split_burst.shape;

  always_comb begin
    if (dest_valid_q && !dest_end_q) begin
      next_low  = '0;
      next_high = (dest_left_q == burst_len_t'(1)) ? dest_last_off_q : '1;
    end else begin
      next_low  = head.first_off;
      next_high = (head.len == '0) ? head.last_off : '1;
    end
    next_used = FILL_W'(next_high) - FILL_W'(next_low) + 1'b1;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      next_strb[j] = (beat_off_t'(j) >= next_low) && (beat_off_t'(j) <= next_high);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_valid_q    <= 1'b0;
      dest_low_q      <= '0;
      dest_used_q     <= '0;
      dest_strb_q     <= '0;
      dest_end_q      <= 1'b0;
      dest_final_q    <= 1'b0;
      dest_left_q     <= '0;
      dest_last_off_q <= '0;
    end else if (dest_step) begin
      dest_low_q  <= next_low;
      dest_used_q <= next_used;
      dest_strb_q <= next_strb;
      dest_end_q  <= (dest_left_q == burst_len_t'(1));
      dest_left_q <= dest_left_q - 1'b1;
    end else if (dest_free) begin
      dest_valid_q <= head_valid;
      if (head_valid) begin
        dest_low_q      <= next_low;
        dest_used_q     <= next_used;
        dest_strb_q     <= next_strb;
        dest_end_q      <= (head.len == '0);
        dest_final_q    <= head.last;
        dest_left_q     <= head.len;
        dest_last_off_q <= head.last_off;
      end
    end
  end

  // emit and client beat, both from registered state alone
  assign emit       = input_q && dest_valid_q && (fill_q >= dest_used_q) && buf_ready;
  assign burst_end  = emit && dest_end_q;
  assign fill_left  = fill_q - dest_used_q;
  assign fill_after = emit ? fill_left : fill_q;
  assign room       = (fill_q <= FILL_W'(BEAT_BYTES)) || (emit && (fill_left <= FILL_W'(BEAT_BYTES)));
  assign drain      = stopped && !shape_valid && !dest_valid_q;
  assign take_beat  = input_q && !last_taken_q && (drain || room);
  assign append     = beat_valid_i && take_beat && !drain;
  assign beat_ready_o = take_beat;

  // destination beat read out of the ring
  assign source_pos = rd_pos_q - RING_W'(dest_low_q);

  always_comb begin
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      logic [RING_W-1:0] source;
      source               = source_pos + RING_W'(j);
      entry.data[8*j +: 8] = ring_q[source];
    end
    entry.strb = dest_strb_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q       <= '0;
      rd_pos_q     <= '0;
      wr_half_q    <= 1'b0;
      fill_q       <= '0;
      last_taken_q <= 1'b0;
    end else if (start) begin
      rd_pos_q     <= '0;
      wr_half_q    <= 1'b0;
      fill_q       <= '0;
      last_taken_q <= 1'b0;
    end else begin
      if (emit) begin
        rd_pos_q <= rd_pos_q + RING_W'(dest_used_q);
      end
      if (beat_valid_i && take_beat) begin
        last_taken_q <= beat_i.last;
      end
      if (append) begin
        if (wr_half_q) begin
          ring_q[ACC_BYTES-1:BEAT_BYTES] <= beat_i.data;
        end else begin
          ring_q[BEAT_BYTES-1:0] <= beat_i.data;
        end
        wr_half_q <= !wr_half_q;
        fill_q    <= fill_after + FILL_W'(BEAT_BYTES);
      end else begin
        fill_q <= fill_after;
      end
    end
  end

  pcp_dma_buf #(
    .DEPTH (BUF_DEPTH),
    .WIDTH ($bits(wr_entry_t))
  ) u_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (emit),
    .in_ready_o  (buf_ready),
    .in_data_i   (entry),
    .out_valid_o (data_valid_o),
    .out_ready_i (data_ready_i),
    .out_data_o  (data_o)
  );

  `PCP_ASSERT_HANDSHAKE(req_hs_a, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(beat_hs_a, beat_valid_i, beat_ready_o, beat_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(done_hs_a, done_valid_o, done_ready_i, done_status_o, clk_i, rst_ni)
  `PCP_ASSERT(req_len_a, start |-> (req_i.len != '0), clk_i, rst_ni)
  `PCP_ASSERT(fill_range_a, fill_q <= FILL_W'(ACC_BYTES), clk_i, rst_ni)
  `PCP_ASSERT(complete_range_a, complete_q <= COMPLETE_W'(WR_BURST_QUEUE), clk_i, rst_ni)
  `PCP_ASSERT(complete_count_a, complete_q + shape_count + COMPLETE_W'(dest_valid_q) == addr_count,
              clk_i, rst_ni)
  `PCP_ASSERT(final_data_a, (burst_end && dest_final_q) |-> last_taken_q, clk_i, rst_ni)
  `PCP_ASSERT(ring_half_a, RING_W'(rd_pos_q + RING_W'(fill_q)) == RING_W'(BEAT_BYTES * wr_half_q),
              clk_i, rst_ni)
  `PCP_ASSERT(dest_used_a, dest_valid_q |-> (dest_used_q == FILL_W'($countones(dest_strb_q))),
              clk_i, rst_ni)
  `PCP_ASSERT(dest_input_a, dest_valid_q |-> input_q, clk_i, rst_ni)
  `PCP_ASSERT(grant_valid_a, burst_grant_i |-> burst_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(open_range_a, open_q <= OPEN_W'(OPEN_MAX), clk_i, rst_ni)
  `PCP_ASSERT(open_ring_a, slot_t'(tail_q - head_q) == slot_t'(open_q), clk_i, rst_ni)
  `PCP_ASSERT(input_open_a, input_q |-> (open_q != '0) && (input_slot_q == slot_t'(tail_q - 1'b1)),
              clk_i, rst_ni)
  `PCP_ASSERT(issued_room_a, grant_issue |-> issued_ready, clk_i, rst_ni)
  `PCP_ASSERT(resp_issued_a, resp_valid_i |-> issued_valid, clk_i, rst_ni)
  `PCP_ASSERT(stop_a, walker_fail |=> stopped, clk_i, rst_ni)
  `PCP_ASSERT(idle_quiet_a, (open_q == '0) |-> (!input_q && !addr_valid && !issued_valid), clk_i,
              rst_ni)
  `PCP_ASSERT(idle_walker_a,
              (open_q == '0) |-> (walker_idle && split_idle && !shape_valid && !dest_valid_q),
              clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // every queued or issued burst is counted by its own transfer
  localparam int unsigned COUNTED_W = XFER_BURSTS_W + SLOT_W;

  logic [COUNTED_W-1:0] counted;
  logic [COUNTED_W-1:0] waiting;

  always_comb begin
    counted = '0;
    for (int t = 0; t < int'(OPEN_MAX); t++) begin
      counted += COUNTED_W'(slot_bursts_q[t]);
    end
  end

  assign waiting = COUNTED_W'(addr_count) + COUNTED_W'(issued_count);

  `PCP_ASSERT(bursts_sum_a, counted == waiting, clk_i, rst_ni)

  // a failed write response has set its transfer's status by the next grant
  slot_t resp_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_slot_q <= '0;
    end else begin
      resp_slot_q <= issued_slot;
    end
  end

  `PCP_ASSERT(resp_stop_a, (resp_valid_i && resp_err_i) |=> (slot_status_q[resp_slot_q] != ST_OK),
              clk_i, rst_ni)

  // done reports return in request order, one for each request
  logic [31:0] taken_q;
  logic [31:0] reported_q;
  logic [OPEN_MAX-1:0][31:0] sequence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q    <= '0;
      reported_q <= '0;
      sequence_q <= '0;
    end else begin
      if (start) begin
        taken_q            <= taken_q + 1'b1;
        sequence_q[tail_q] <= taken_q;
      end
      if (done_fire) begin
        reported_q <= reported_q + 1'b1;
      end
    end
  end

  `PCP_ASSERT(done_order_a, done_valid_o |-> (sequence_q[head_q] == reported_q), clk_i, rst_ni)
  `PCP_ASSERT(done_count_a, (taken_q - reported_q) == 32'(open_q), clk_i, rst_ni)
`endif

endmodule

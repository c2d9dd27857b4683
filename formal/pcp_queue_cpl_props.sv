// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_queue_cpl_props
  import pcp_pkg::*;
#(
  localparam int unsigned RECORDS  = 4,
  localparam int unsigned OPEN_MAX = 4,
  localparam int unsigned WQ_DEPTH = 8,
  localparam int unsigned WQ_W     = $clog2(WQ_DEPTH) + 1,
  localparam int unsigned SEQ_W    = $clog2(RECORDS)
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        cpl_en_i,
  input  ring_idx_t   cpl_cons_i,
  input  ring_log2_t  size_log2_i,
  input  addr_t       base_i,
  input  logic        dec_done_valid_i,
  input  logic [31:0] dec_tag_i,
  input  ring_idx_t   dec_index_i,
  input  logic        dec_buf_valid_i,
  input  logic        dec_buf_id_i,
  input  logic [1:0]  comb_pending_i,
  input  logic [1:0]  comb_written_i,
  input  logic [1:0]  comb_failed_i,
  input  logic        enc_done_valid_i,
  input  logic [31:0] enc_tag_i,
  input  ring_idx_t   enc_index_i,
  input  logic        wr_req_ready_i,
  input  logic        wr_beat_ready_i,
  input  logic        wr_done_valid_i,
  input  logic        wr_done_ok_i,
  output logic        dec_done_ready_o,
  output logic        enc_done_ready_o,
  output logic        wr_req_valid_o,
  output logic        wr_beat_valid_o,
  output logic        wr_done_ready_o,
  output ring_idx_t   cpl_prod_o,
  output logic        complete_o,
  output logic        cpl_written_o,
  output logic        cpl_error_o,
  output logic        cpl_halt_o
);

  queue_cfg_t   cfg;
  dec_token_t   dec_done;
  enc_done_t    enc_done;
  dma_req_t     wr_req;
  dma_wr_beat_t wr_beat;
  status_e      wr_done_status;
  logic         dec_close;
  logic         enc_close;
  logic         dec_free;
  logic         enc_free;
  ring_idx_t    free_index;
  retire_t      retire;
  logic         busy;
  logic         ring_full;

  always_comb begin
    cfg                    = '0;
    cfg.cpl_en             = cpl_en_i;
    cfg.cpl_ring.base      = base_i;
    cfg.cpl_ring.size_log2 = size_log2_i;
    cfg.cpl_cons           = cpl_cons_i;

    dec_done                = '0;
    dec_done.job.tag        = dec_tag_i;
    dec_done.job.ring_index = dec_index_i;
    dec_done.buf_valid      = dec_buf_valid_i;
    dec_done.buf_id         = dec_buf_id_i;

    enc_done                = '0;
    enc_done.job.tag        = enc_tag_i;
    enc_done.job.ring_index = enc_index_i;
  end

  status_e [1:0] comb_status;

  assign wr_done_status = wr_done_ok_i ? ST_OK : ST_DMA_ERROR;
  assign comb_status    = {comb_failed_i[1] ? ST_DMA_ERROR : ST_OK,
                           comb_failed_i[0] ? ST_DMA_ERROR : ST_OK};

  pcp_queue_cpl #(
    .RECORDS  (RECORDS),
    .OPEN_MAX (OPEN_MAX)
  ) u_cpl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .dec_done_valid_i (dec_done_valid_i),
    .dec_done_ready_o (dec_done_ready_o),
    .dec_done_i       (dec_done),
    .comb_pending_i   (comb_pending_i),
    .comb_written_i   (comb_written_i),
    .comb_status_i    (comb_status),
    .enc_done_valid_i (enc_done_valid_i),
    .enc_done_ready_o (enc_done_ready_o),
    .enc_done_i       (enc_done),
    .dec_close_o      (dec_close),
    .enc_close_o      (enc_close),
    .dec_free_o       (dec_free),
    .enc_free_o       (enc_free),
    .free_index_o     (free_index),
    .retire_o         (retire),
    .cpl_prod_o       (cpl_prod_o),
    .cpl_halt_o       (cpl_halt_o),
    .cpl_written_o    (cpl_written_o),
    .cpl_error_o      (cpl_error_o),
    .ring_full_o      (ring_full),
    .busy_o           (busy),
    .wr_req_valid_o   (wr_req_valid_o),
    .wr_req_ready_i   (wr_req_ready_i),
    .wr_req_o         (wr_req),
    .wr_beat_valid_o  (wr_beat_valid_o),
    .wr_beat_ready_i  (wr_beat_ready_i),
    .wr_beat_o        (wr_beat),
    .wr_done_valid_i  (wr_done_valid_i),
    .wr_done_ready_o  (wr_done_ready_o),
    .wr_done_status_i (wr_done_status)
  );

  logic unused_out;

  assign unused_out = ^{retire.slots, busy, ring_full, wr_req.sg};

  // ring geometry
  logic [RING_IDX_W:0] ring_size;
  ring_idx_t           ring_mask;

  assign ring_size = (RING_IDX_W + 1)'(1) << size_log2_i;
  assign ring_mask = ring_idx_t'(ring_size - 1'b1);

  // records taken and not yet counted, by sequence; tag and ring index identify each one
  logic [31:0]      taken_tag_q   [RECORDS];
  logic             taken_enc_q   [RECORDS];
  logic             taken_bv_q    [RECORDS];
  logic             taken_bid_q   [RECORDS];
  ring_idx_t        taken_index_q [RECORDS];
  logic [SEQ_W-1:0] take_ptr_q;
  logic [SEQ_W:0]   held_q;
  ring_idx_t        counted_q;
  logic             take;
  logic [31:0]      take_tag;
  ring_idx_t        take_index;

  assign take       = dec_done_ready_o || enc_done_ready_o;
  assign take_tag   = dec_done_ready_o ? dec_tag_i : enc_tag_i;
  assign take_index = dec_done_ready_o ? dec_index_i : enc_index_i;

  // record writes from the cycle their request is raised until their response, in order
  ring_idx_t   wq_index_q [WQ_DEPTH];
  logic [1:0]  wq_epoch_q [WQ_DEPTH];
  logic [WQ_W-1:0] wq_head_q;
  logic [WQ_W-1:0] wq_sent_q;
  logic [WQ_W-1:0] wq_done_q;
  logic [WQ_W-1:0] wq_tail_q;
  logic [1:0]  epoch_q;
  logic        req_open_q;
  logic        beat_second_q;
  ring_idx_t   next_index_q;
  logic        halt_q;
  logic        send_enabled_q;
  ring_idx_t   cons_q;

  logic        new_req;
  ring_idx_t   req_index;
  logic        req_hs;
  logic        beat_hs;
  logic        resp_hs;
  logic        resp_current;
  logic        counted;
  logic        failed;
  ring_idx_t   front_index;
  ring_idx_t   beat_index;
  ring_idx_t   beat_offset;
  ring_idx_t   beat_held_offset;
  logic [31:0] beat_tag;
  ring_idx_t   beat_ring_index;

  assign req_hs      = wr_req_valid_o && wr_req_ready_i;
  assign beat_hs     = wr_beat_valid_o && wr_beat_ready_i;
  assign resp_hs     = wr_done_valid_i && wr_done_ready_o;
  assign new_req     = wr_req_valid_o && !req_open_q;
  assign req_index   = ring_idx_t'((wr_req.addr - base_i) >> $clog2(CPL_BYTES)) & ring_mask;
  assign front_index = wq_index_q[wq_head_q[WQ_W-2:0]];
  assign resp_current = (wq_epoch_q[wq_head_q[WQ_W-2:0]] == epoch_q);
  assign counted     = resp_hs && resp_current && wr_done_ok_i;
  assign failed      = resp_hs && resp_current && !wr_done_ok_i;

  // the record a first beat carries, found by its ring index among those held
  assign beat_index       = wq_index_q[wq_done_q[WQ_W-2:0]];
  assign beat_offset      = (beat_index - counted_q) & ring_mask;
  assign beat_held_offset = ring_idx_t'(held_q);
  assign beat_tag         = wr_beat.data[31:0];
  assign beat_ring_index  = wr_beat.data[95:80];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_ptr_q     <= '0;
      held_q         <= '0;
      counted_q      <= '0;
      wq_head_q      <= '0;
      wq_sent_q      <= '0;
      wq_done_q      <= '0;
      wq_tail_q      <= '0;
      epoch_q        <= '0;
      req_open_q     <= 1'b0;
      beat_second_q  <= 1'b0;
      next_index_q   <= '0;
      halt_q         <= 1'b0;
      send_enabled_q <= 1'b0;
      cons_q         <= '0;
    end else begin
      if (take) begin
        take_ptr_q <= take_ptr_q + 1'b1;
      end
      held_q    <= held_q + (SEQ_W + 1)'(take) - (SEQ_W + 1)'(counted);
      if (counted) begin
        counted_q <= counted_q + 1'b1;
      end

      if (new_req) begin
        wq_tail_q    <= wq_tail_q + 1'b1;
        next_index_q <= (req_index + 1'b1) & ring_mask;
      end
      if (failed) begin
        epoch_q      <= epoch_q + 1'b1;
        next_index_q <= counted_q & ring_mask;
      end
      req_open_q <= wr_req_valid_o && !wr_req_ready_i;
      if (req_hs) begin
        wq_sent_q <= wq_sent_q + 1'b1;
      end
      if (beat_hs) begin
        beat_second_q <= !wr_beat.last;
      end
      if (beat_hs && wr_beat.last) begin
        wq_done_q <= wq_done_q + 1'b1;
      end
      if (resp_hs) begin
        wq_head_q <= wq_head_q + 1'b1;
      end

      halt_q         <= cpl_en_i && (halt_q || failed);
      send_enabled_q <= cpl_en_i && !halt_q && !failed;
      cons_q         <= cpl_cons_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      taken_tag_q[take_ptr_q]   <= take_tag;
      taken_index_q[take_ptr_q] <= take_index;
      taken_enc_q[take_ptr_q]   <= enc_done_ready_o;
      taken_bv_q[take_ptr_q]    <= dec_done_ready_o && dec_buf_valid_i;
      taken_bid_q[take_ptr_q]   <= dec_done_ready_o && dec_buf_id_i;
    end
    if (new_req) begin
      wq_index_q[wq_tail_q[WQ_W-2:0]] <= req_index;
      wq_epoch_q[wq_tail_q[WQ_W-2:0]] <= epoch_q;
    end
  end

  // done tokens and the ring's settings as last seen
  logic        dec_wait_q;
  logic [31:0] dec_tag_q;
  ring_idx_t   dec_index_q;
  logic        dec_buf_valid_q;
  logic        dec_buf_id_q;
  logic        enc_wait_q;
  logic [31:0] enc_tag_q;
  ring_idx_t   enc_index_q;
  ring_log2_t  size_log2_q;
  addr_t       base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_wait_q <= 1'b0;
      enc_wait_q <= 1'b0;
    end else begin
      dec_wait_q <= dec_done_valid_i && !dec_done_ready_o;
      enc_wait_q <= enc_done_valid_i && !enc_done_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_tag_q       <= dec_tag_i;
    dec_index_q     <= dec_index_i;
    dec_buf_valid_q <= dec_buf_valid_i;
    dec_buf_id_q    <= dec_buf_id_i;
    enc_tag_q       <= enc_tag_i;
    enc_index_q     <= enc_index_i;
    size_log2_q     <= size_log2_i;
    base_q          <= base_i;
  end

  logic [SEQ_W-1:0] beat_seq;
  logic [SEQ_W-1:0] count_ptr;
  logic [WQ_W-1:0]  wq_open;
  logic [WQ_W-1:0]  wq_complete;
  logic             beat_first;
  logic             take_room;
  logic [31:0]      expect_tag;
  ring_idx_t        expect_index;

  assign count_ptr   = take_ptr_q - SEQ_W'(held_q);
  assign beat_seq    = count_ptr + SEQ_W'(beat_offset);
  assign expect_tag   = taken_tag_q[beat_seq];
  assign expect_index = taken_index_q[beat_seq];
  assign wq_open     = wq_tail_q - wq_head_q;
  assign wq_complete = wq_done_q - wq_head_q;
  assign beat_first  = beat_hs && !beat_second_q;
  assign take_room   = cpl_en_i && !halt_q && (held_q < (SEQ_W + 1)'(RECORDS)) &&
                       ((RING_IDX_W + 1)'(ring_idx_t'(counted_q + ring_idx_t'(held_q) - cpl_cons_i))
                        < ring_size);

  assign complete_o = (wq_complete != '0);

  // the job tables hear of each counted record once: its ring index, and for a decode job the
  // retire of its channel buffer in the next cycle
  logic      front_enc;
  logic      front_bv;
  logic      front_bid;
  ring_idx_t front_ring_index;
  logic      retire_due_q;
  logic      retire_bv_q;
  logic      retire_bid_q;
  logic      free_ok;
  logic      retire_ok;

  assign front_enc        = taken_enc_q[count_ptr];
  assign front_bv         = taken_bv_q[count_ptr];
  assign front_bid        = taken_bid_q[count_ptr];
  assign front_ring_index = taken_index_q[count_ptr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_due_q <= 1'b0;
      retire_bv_q  <= 1'b0;
      retire_bid_q <= 1'b0;
    end else begin
      retire_due_q <= counted && !front_enc;
      retire_bv_q  <= front_bv;
      retire_bid_q <= front_bid;
    end
  end

  assign free_ok   = (dec_free == (counted && !front_enc)) && (enc_free == (counted && front_enc)) &&
                     (!counted || (free_index == front_ring_index));
  assign retire_ok = (retire.valid == retire_due_q) &&
                     (!retire_due_q || ((retire.buf_valid == retire_bv_q) &&
                                        (!retire_bv_q || (retire.buf_id == retire_bid_q))));

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // software keeps the ring's place and size, and moves CPL_CONS up to CPL_PROD one at a time
  ring_m : assume property (@(posedge clk_i)
    (size_log2_i >= ring_log2_t'(1)) && (size_log2_i <= ring_log2_t'(3)) &&
    (base_i[$clog2(CPL_BYTES)-1:0] == '0));
  ring_stable_m : assume property (@(posedge clk_i)
    !started_q || ((size_log2_i == size_log2_q) && (base_i == base_q)));
  cons_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    ((cpl_cons_i == cons_q) || (cpl_cons_i == cons_q + 1'b1)) &&
    ((RING_IDX_W + 1)'(ring_idx_t'(counted_q - cpl_cons_i)) <= ring_size));

  // done tokens wait for their ready; a response comes only for a write whose beats were sent
  dec_hold_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !(dec_wait_q) || (dec_done_valid_i && (dec_tag_i == dec_tag_q) &&
                      (dec_index_i == dec_index_q) && (dec_buf_valid_i == dec_buf_valid_q) &&
                      (dec_buf_id_i == dec_buf_id_q)));
  enc_hold_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !(enc_wait_q) || (enc_done_valid_i && (enc_tag_i == enc_tag_q) &&
                      (enc_index_i == enc_index_q)));
  resp_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !wr_done_valid_i || (wq_complete != '0));

  // records are written at their own ring index, in the order taken
  req_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !new_req || ((req_index == next_index_q) && send_enabled_q));
  req_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !new_req || (((req_index - counted_q) & ring_mask) < ring_idx_t'(held_q)));
  beat_issued_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wr_beat_valid_o || (wq_done_q != wq_sent_q));
  beat_record_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !beat_first || ((beat_offset < beat_held_offset) && (beat_tag == expect_tag) &&
                    (beat_ring_index == expect_index)));
  open_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_open <= WQ_W'(OPEN_MAX));

  // a record is counted once, at CPL_PROD, by its own OKAY with no failure since its write
  count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cpl_written_o == counted) && (cpl_error_o == failed) && (cpl_prod_o == counted_q));
  count_place_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !counted || ((front_index == (counted_q & ring_mask)) && (held_q != '0)));
  resp_taken_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wr_done_valid_i || wr_done_ready_o);
  halt_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_halt_o == halt_q);
  take_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take || take_room);

  free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_ok && retire_ok);
  comb_done_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dec_done_ready_o || !dec_buf_valid_i || !comb_pending_i[dec_buf_id_i]);

  four_open_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (wq_open == WQ_W'(OPEN_MAX)) && resp_hs);
  full_ring_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q == (SEQ_W + 1)'(RECORDS)) && (size_log2_i == ring_log2_t'(2)) &&
    (cpl_cons_i == counted_q) && (counted_q != '0));
  fail_behind_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    resp_hs && !resp_current && wr_done_ok_i && !cpl_en_i);
  fail_disabled_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    failed && !cpl_en_i && (wq_open >= WQ_W'(3)));
  rewrite_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    counted && (epoch_q == 2'd2));
`else
  ring_m : assume property (@(posedge clk_i)
    (size_log2_i >= ring_log2_t'(1)) && (size_log2_i <= ring_log2_t'(3)) &&
    (base_i[$clog2(CPL_BYTES)-1:0] == '0));
  ring_stable_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    $stable(size_log2_i) && $stable(base_i));
  cons_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    ((cpl_cons_i == cons_q) || (cpl_cons_i == cons_q + 1'b1)) &&
    ((RING_IDX_W + 1)'(ring_idx_t'(counted_q - cpl_cons_i)) <= ring_size));
  dec_hold_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (dec_done_valid_i && !dec_done_ready_o) |=>
    (dec_done_valid_i && $stable(dec_tag_i) && $stable(dec_index_i) &&
     $stable(dec_buf_valid_i) && $stable(dec_buf_id_i)));
  enc_hold_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (enc_done_valid_i && !enc_done_ready_o) |=>
    (enc_done_valid_i && $stable(enc_tag_i) && $stable(enc_index_i)));
  resp_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    wr_done_valid_i |-> (wq_complete != '0));

  req_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_req |-> ((req_index == next_index_q) && send_enabled_q));
  req_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_req |-> (((req_index - counted_q) & ring_mask) < ring_idx_t'(held_q)));
  beat_issued_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_beat_valid_o |-> (wq_done_q != wq_sent_q));
  beat_record_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_first |-> ((beat_offset < beat_held_offset) && (beat_tag == expect_tag) &&
                    (beat_ring_index == expect_index)));
  open_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_open <= WQ_W'(OPEN_MAX));
  count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cpl_written_o == counted) && (cpl_error_o == failed) && (cpl_prod_o == counted_q));
  count_place_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    counted |-> ((front_index == (counted_q & ring_mask)) && (held_q != '0)));
  resp_taken_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_done_valid_i |-> wr_done_ready_o);
  halt_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_halt_o == halt_q);
  take_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> take_room);
  free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_ok && retire_ok);
  comb_done_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dec_done_ready_o && dec_buf_valid_i) |-> !comb_pending_i[dec_buf_id_i]);
`endif

  // inductive strengthening on the writer's state
  localparam int unsigned POS_W = SEQ_W + 1;

  logic [POS_W-1:0] rtl_held;
  logic [POS_W-1:0] rtl_flight;
  logic [POS_W-1:0] rtl_drop;
  logic             pending_new;
  logic             records_ok;
  logic             queue_ok;
  logic             send_ok;
  ring_idx_t        newest_index;
  ring_idx_t        newest_offset;
  ring_idx_t        stale_first;
  ring_idx_t        stale_offset;

  assign rtl_held    = POS_W'(u_cpl.tail_q - u_cpl.head_q);
  assign rtl_flight  = POS_W'(u_cpl.issue_q - u_cpl.head_q);
  assign rtl_drop    = POS_W'(u_cpl.drop_q);
  assign pending_new = (u_cpl.state_q == 2'd1) && !req_open_q;
  assign newest_index  = wq_index_q[3'(wq_tail_q - 1'b1)];
  assign stale_first   = wq_index_q[3'(wq_head_q)];
  assign stale_offset  = (stale_first - counted_q) & ring_mask;
  assign newest_offset = (newest_index - counted_q) & ring_mask;

  always_comb begin
    records_ok = 1'b1;
    for (int unsigned e = 0; e < RECORDS; e++) begin
      if ((SEQ_W'(SEQ_W'(e) - SEQ_W'(u_cpl.head_q)) < SEQ_W'(held_q)) || (held_q == POS_W'(RECORDS)))
      begin
        if ((u_cpl.info_q[e].encode != taken_enc_q[e]) ||
            (!taken_enc_q[e] && ((u_cpl.info_q[e].buf_valid != taken_bv_q[e]) ||
                                 (taken_bv_q[e] && (u_cpl.info_q[e].buf_id != taken_bid_q[e])))) ||
            (u_cpl.record_q[e].tag != taken_tag_q[e]) ||
            (u_cpl.record_q[e].ring_index != taken_index_q[e])) begin
          records_ok = 1'b0;
        end
      end
    end

    queue_ok = ((rtl_drop == '0) ||
                ((stale_offset != '0) &&
                 (stale_offset + ring_idx_t'(rtl_drop) <= ring_idx_t'(held_q)))) &&
               (WQ_W'(wq_open) + WQ_W'(pending_new) == WQ_W'(rtl_flight) + WQ_W'(rtl_drop)) &&
               (next_index_q == ((counted_q + ring_idx_t'(rtl_flight) -
                                  ring_idx_t'(pending_new)) & ring_mask));
    for (int unsigned i = 0; i < WQ_DEPTH; i++) begin
      logic [WQ_W-1:0] at;
      at = wq_head_q + WQ_W'(i);
      if (WQ_W'(i) < wq_open) begin
        if (POS_W'(i) < rtl_drop) begin
          if ((wq_epoch_q[at[WQ_W-2:0]] == epoch_q) ||
              (wq_index_q[at[WQ_W-2:0]] != ((stale_first + ring_idx_t'(i)) & ring_mask)))
          begin
            queue_ok = 1'b0;
          end
        end else begin
          if ((wq_epoch_q[at[WQ_W-2:0]] != epoch_q) ||
              (wq_index_q[at[WQ_W-2:0]] != ((counted_q + ring_idx_t'(i) - ring_idx_t'(rtl_drop))
                                            & ring_mask))) begin
            queue_ok = 1'b0;
          end
        end
      end
    end

    unique case (u_cpl.state_q)
      2'd0: send_ok = (wq_sent_q == wq_tail_q) && (wq_done_q == wq_tail_q) && !beat_second_q;
      2'd1: send_ok = (wq_done_q == wq_sent_q) && !beat_second_q &&
                      (req_open_q ? ((wq_sent_q + 1'b1 == wq_tail_q) && (req_index == newest_index))
                                  : ((wq_sent_q == wq_tail_q) && (req_index == next_index_q)));
      2'd2: send_ok = (wq_sent_q == wq_tail_q) && (wq_done_q + 1'b1 == wq_tail_q) &&
                      !beat_second_q;
      default: send_ok = (wq_sent_q == wq_tail_q) && (wq_done_q + 1'b1 == wq_tail_q) &&
                         beat_second_q;
    endcase
    if ((u_cpl.state_q != 2'd0) && !pending_new &&
        (u_cpl.send_q != SEQ_W'(u_cpl.head_q + SEQ_W'(newest_offset)))) begin
      send_ok = 1'b0;
    end
    if (pending_new && (u_cpl.send_q != SEQ_W'(u_cpl.head_q + SEQ_W'(rtl_flight) - 1'b1))) begin
      send_ok = 1'b0;
    end
  end

  state_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_cpl.retire_q.valid == retire_due_q) && (u_cpl.prod_q == counted_q) && (u_cpl.halt_q == halt_q) && (rtl_held == held_q) &&
    (u_cpl.take_index_q == counted_q + ring_idx_t'(held_q)) && (u_cpl.raise_q == pending_new) &&
    (u_cpl.send_index_q + ring_idx_t'(u_cpl.raise_q) == counted_q + ring_idx_t'(rtl_flight)) &&
    (take_ptr_q == SEQ_W'(u_cpl.tail_q)) && (held_q <= POS_W'(RECORDS)) &&
    (rtl_flight <= held_q) && ((RING_IDX_W + 1)'(held_q) <= ring_size) &&
    ((RING_IDX_W + 1)'(ring_idx_t'(counted_q + ring_idx_t'(held_q) - cons_q)) <= ring_size) &&
    (rtl_flight + rtl_drop <= POS_W'(OPEN_MAX)) && (wq_complete <= wq_open) &&
    (!pending_new || (rtl_flight != '0)) &&
    ((rtl_drop == '0) || (rtl_drop < held_q)));
  records_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    records_ok);
  queue_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_ok && send_ok);

endmodule

`include "pcp_assert.svh"

module pcp_queue_fetch
  import pcp_pkg::*;
#(
  parameter int unsigned FETCH_MAX = 4,
  localparam int unsigned FETCH_W = $clog2(FETCH_MAX + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  queue_cfg_t         cfg_i,

  // free places in each ring's prefetch queue and job table, and a queue running dry
  input  logic [FETCH_W-1:0] dec_room_i,
  input  logic [FETCH_W-1:0] enc_room_i,
  input  logic               dec_low_i,
  input  logic               enc_low_i,
  input  job_id_t            dec_id_i,
  input  job_id_t            enc_id_i,

  // checked descriptors
  output logic               push_valid_o,
  output logic               push_encode_o,
  output enc_token_t         push_token_o,

  output ring_idx_t          dec_cons_o,
  output ring_idx_t          enc_cons_o,
  output logic               dec_halt_o,
  output logic               enc_halt_o,
  output logic               dec_error_o,
  output logic               enc_error_o,
  output logic               busy_o,

  // dma read client
  output logic               rd_req_valid_o,
  input  logic               rd_req_ready_i,
  output dma_req_t           rd_req_o,
  output logic               rd_cancel_o,
  input  logic               rd_beat_valid_i,
  output logic               rd_beat_ready_o,
  input  dma_rd_beat_t       rd_beat_i
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned DEC = 0;
  localparam int unsigned ENC = 1;
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam int unsigned DESC_ALIGN_LOG2 = $clog2(DESC_BYTES);

  localparam int unsigned UPPER_W = RING_IDX_W - FETCH_W;
  localparam int unsigned SLOT_W = RING_SLOT_W;

  typedef logic [$clog2(DESC_BEATS)-1:0] beat_cnt_t;
  typedef logic [FETCH_W-1:0] fetch_cnt_t;
  typedef logic [UPPER_W-1:0] upper_t;

  ring_idx_t  cons_q      [RINGS];
  upper_t     cons_next_q [RINGS];
  logic       halt_q      [RINGS];
  logic       error       [RINGS];
  logic       eligible    [RINGS];
  logic       enabled     [RINGS];
  ring_idx_t  prod        [RINGS];
  ring_cfg_t  ring        [RINGS];
  fetch_cnt_t room        [RINGS];
  logic       low         [RINGS];
  fetch_cnt_t wanted      [RINGS];
  fetch_cnt_t count       [RINGS];
  ring_idx_t  ring_mask   [RINGS];
  ring_idx_t  ring_slot   [RINGS];
  addr_t      ring_addr   [RINGS];

  logic       busy_q;
  logic       ring_q;
  logic       last_q;
  logic       req_valid_q;
  dma_req_t   req_q;
  fetch_cnt_t left_q;
  logic       retry_q;
  beat_cnt_t  beat_cnt_q;
  desc_t      desc_q;
  logic       desc_valid_q;

  logic       pick;
  logic       ring_sel;
  fetch_cnt_t fetch_count;
  logic       issue;
  logic       several;
  ring_idx_t  slot_mask;
  ring_idx_t  slot;
  addr_t      fetch_addr;
  logic       beat_hs;
  logic       data_beat;
  logic       desc_done;
  logic       read_error;
  job_t       check_job;
  status_e    check_status;
  logic       unused_cfg;

  assign enabled[DEC]  = cfg_i.dec_en;
  assign enabled[ENC]  = cfg_i.enc_en;
  assign prod[DEC]     = cfg_i.dec_prod;
  assign prod[ENC]     = cfg_i.enc_prod;
  assign ring[DEC]     = cfg_i.dec_ring;
  assign ring[ENC]     = cfg_i.enc_ring;
  assign room[DEC]     = dec_room_i;
  assign room[ENC]     = enc_room_i;
  assign low[DEC]      = dec_low_i;
  assign low[ENC]      = enc_low_i;
  assign unused_cfg    = ^{cfg_i.cpl_en, cfg_i.cpl_ring, cfg_i.cpl_cons};

  // descriptors per ring: what the producer index and the ring's end allow, then what fits
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic       borrow;
      logic       near;
      fetch_cnt_t span;
      ring_idx_t  to_end;
      fetch_cnt_t limit;

      // the upper bits of PROD are compared with those of CONS and of CONS plus one, held in a
      // register, to keep a subtractor off the PROD path; PROD - CONS is below 2^FETCH_W only
      // when one of them matches
      {borrow, span} = {1'b0, prod[r][FETCH_W-1:0]} - {1'b0, cons_q[r][FETCH_W-1:0]};
      near           = borrow ? (prod[r][RING_IDX_W-1:FETCH_W] == cons_next_q[r])
                              : (prod[r][RING_IDX_W-1:FETCH_W] == cons_q[r][RING_IDX_W-1:FETCH_W]);
      limit          = (near && (span < fetch_cnt_t'(FETCH_MAX))) ? span : fetch_cnt_t'(FETCH_MAX);

      ring_mask[r] = ring_idx_t'(((RING_IDX_W + 1)'(1) << ring[r].size_log2) - 1'b1);
      ring_slot[r] = cons_q[r] & ring_mask[r];
      ring_addr[r] = ring_entry_addr(ring[r].base, {SLOT_W'(ring_slot[r]), DESC_ALIGN_LOG2'(0)});
      to_end       = ~cons_q[r] & ring_mask[r];

      wanted[r] = ((to_end[RING_IDX_W-1:FETCH_W] == '0) && (to_end[FETCH_W-1:0] < limit)) ?
                  to_end[FETCH_W-1:0] + 1'b1 : limit;
      count[r]  = (room[r] < wanted[r]) ? room[r] : wanted[r];

      // a partial burst waits until the queue runs low, so that bursts stay long
      eligible[r] = enabled[r] && !cfg_i.stop && !halt_q[r] && (count[r] != '0) &&
                    ((count[r] == wanted[r]) || low[r]);
    end
  end

  // one transfer at a time, the rings taking turns
  assign pick  = eligible[ENC] && (!eligible[DEC] || !last_q);
  assign issue = !busy_q && !desc_valid_q && (retry_q || eligible[DEC] || eligible[ENC]);

  // the dma drops the beats it still buffers when a later beat fails, so a failed transfer of
  // several descriptors is followed by one of its first lost descriptor alone, and only a
  // failed transfer of one descriptor halts the ring
  assign ring_sel    = retry_q ? ring_q : pick;
  assign fetch_count = retry_q ? fetch_cnt_t'(1) : count[pick];

  assign slot_mask  = ring_mask[ring_sel];
  assign slot       = ring_slot[ring_sel];
  assign fetch_addr = ring_addr[ring_sel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      ring_q      <= 1'b0;
      last_q      <= 1'b1;
      req_valid_q <= 1'b0;
      req_q       <= '0;
      left_q      <= '0;
      retry_q     <= 1'b0;
    end else begin
      if (issue) begin
        busy_q      <= 1'b1;
        ring_q      <= ring_sel;
        last_q      <= ring_sel;
        req_valid_q <= 1'b1;
        req_q.addr  <= fetch_addr;
        req_q.len   <= 32'(fetch_count) << DESC_ALIGN_LOG2;
        req_q.sg    <= 1'b0;
        left_q      <= fetch_count;
        retry_q     <= 1'b0;
      end else begin
        if (read_error && several) begin
          retry_q <= 1'b1;
        end
        if (rd_req_ready_i) begin
          req_valid_q <= 1'b0;
        end
        if (desc_done) begin
          left_q <= left_q - 1'b1;
        end
        if (beat_hs && rd_beat_i.last) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  assign several = (req_q.len > 32'(DESC_BYTES));

  assign rd_req_valid_o  = req_valid_q;
  assign rd_req_o        = req_q;
  assign rd_cancel_o     = 1'b0;
  assign rd_beat_ready_o = busy_q;

  // descriptor assembly; a failed transfer ends with an empty beat, and the descriptor it cut
  // short is dropped
  assign beat_hs    = rd_beat_valid_i && rd_beat_ready_o;
  assign read_error = beat_hs && rd_beat_i.last && (rd_beat_i.status != ST_OK);
  assign data_beat  = beat_hs && (rd_beat_i.bytes != '0);
  assign desc_done  = data_beat && (beat_cnt_q == beat_cnt_t'(DESC_BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_cnt_q   <= '0;
      desc_q       <= '0;
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= desc_done;
      if (read_error) begin
        beat_cnt_q <= '0;
      end else if (data_beat) begin
        beat_cnt_q <= beat_cnt_q + 1'b1;
        desc_q     <= {rd_beat_i.data, desc_q[$bits(desc_t)-1:AXI_DATA_W]};
      end
    end
  end

  // check and hand over
  pcp_queue_check u_check (
    .desc_i    (desc_q),
    .encode_i  (ring_q),
    .pack_en_i (cfg_i.pack_en),
    .job_o     (check_job),
    .status_o  (check_status)
  );

  always_comb begin
    push_token_o                = '0;
    push_token_o.job            = check_job;
    push_token_o.job.id         = ring_q ? enc_id_i : dec_id_i;
    push_token_o.job.ring_index = cons_q[ring_q];
    push_token_o.status         = check_status;
  end

  assign push_valid_o  = desc_valid_q;
  assign push_encode_o = ring_q;

  // consumer index, one step per descriptor, and halt, cleared with the enable
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      error[r] = read_error && !several && (ring_q == 1'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < RINGS; r++) begin
        cons_q[r]      <= '0;
        cons_next_q[r] <= upper_t'(1);
        halt_q[r]      <= 1'b0;
      end
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        halt_q[r] <= enabled[r] && (halt_q[r] || error[r]);
        if (desc_valid_q && (ring_q == 1'(r))) begin
          cons_q[r] <= cons_q[r] + 1'b1;
          if (&cons_q[r][FETCH_W-1:0]) begin
            cons_next_q[r] <= cons_next_q[r] + 1'b1;
          end
        end
      end
    end
  end

  assign dec_cons_o  = cons_q[DEC];
  assign enc_cons_o  = cons_q[ENC];
  assign dec_halt_o  = halt_q[DEC];
  assign enc_halt_o  = halt_q[ENC];
  assign dec_error_o = error[DEC];
  assign enc_error_o = error[ENC];
  assign busy_o      = busy_q || desc_valid_q || retry_q;

  // assertions
  `PCP_ASSERT_HANDSHAKE(rd_req_a, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(rd_beat_a, rd_beat_valid_i, rd_beat_ready_o, rd_beat_i, clk_i, rst_ni)
  `PCP_ASSERT(beat_in_transfer_a, rd_beat_valid_i |-> busy_q && !req_valid_q, clk_i, rst_ni)
  `PCP_ASSERT(full_beat_a, data_beat |-> rd_beat_i.bytes == 5'(BEAT_BYTES), clk_i, rst_ni)
  `PCP_ASSERT(descriptor_expected_a, desc_done |-> left_q != '0, clk_i, rst_ni)
  `PCP_ASSERT(whole_transfer_a,
              beat_hs && rd_beat_i.last && !read_error |-> desc_done && (left_q == fetch_cnt_t'(1)),
              clk_i, rst_ni)
  `PCP_ASSERT(push_room_a, push_valid_o |-> room[ring_q] != '0, clk_i, rst_ni)
  `PCP_ASSERT(error_beat_empty_a, read_error |-> rd_beat_i.bytes == '0, clk_i, rst_ni)
  `PCP_ASSERT(issue_fits_a, issue |-> (fetch_count <= room[ring_sel]) && (fetch_count != '0),
              clk_i, rst_ni)
  `PCP_ASSERT(pick_fits_a, issue && !retry_q |-> count[pick] <= wanted[pick], clk_i, rst_ni)
  `PCP_ASSERT(retry_after_several_a, retry_q |-> several && !busy_q, clk_i, rst_ni)
  `PCP_ASSERT(
    request_len_a,
    rd_req_valid_o |-> (rd_req_o.len != '0) && (rd_req_o.len <= 32'(FETCH_MAX * DESC_BYTES)) && (rd_req_o.len[DESC_ALIGN_LOG2-1:0] == '0),
    clk_i, rst_ni)
  `PCP_ASSERT(request_in_ring_a,
              issue |-> (32'(slot) + 32'(fetch_count)) <= (32'(slot_mask) + 32'd1), clk_i, rst_ni)
  `PCP_ASSERT(
    frames_range_a,
    push_valid_o && cfg_i.pack_en && (desc_q.frames >= 8'(FRAMES_MAX)) |-> push_token_o.status == ST_INVALID,
    clk_i, rst_ni)
  `PCP_ASSERT(
    one_frame_accepted_a,
    push_valid_o && (push_token_o.status == ST_OK) && cfg_i.pack_en && (desc_q.frames != '0) |-> (ring_q ? PACK_ENC_EN : PACK_DEC_EN),
    clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(beat_valid_known_a, rd_beat_valid_i, clk_i, rst_ni)
  `PCP_ASSERT(dec_cons_next_a, cons_next_q[DEC] == cons_q[DEC][RING_IDX_W-1:FETCH_W] + 1'b1, clk_i,
              rst_ni)
  `PCP_ASSERT(enc_cons_next_a, cons_next_q[ENC] == cons_q[ENC][RING_IDX_W-1:FETCH_W] + 1'b1, clk_i,
              rst_ni)

endmodule

`include "pcp_assert.svh"

// fifo fill levels are not needed here
/* verilator lint_off PINCONNECTEMPTY */

module pcp_enc_xform
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  input  logic         in_valid_i,
  output logic         in_ready_o,
  input  enc_uword_t   in_i,

  // jobs whose status is no longer OK, and frames that will write nothing
  input  logic [JOB_SLOTS-1:0] stop_i,
  output logic [JOB_SLOTS-1:0] dropped_o,
  input  logic         drop_clear_i,
  input  job_id_t      drop_clear_id_i,

  output logic         out_valid_o,
  input  logic         out_ready_i,
  output enc_xword_t   out_o
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned INFLIGHT_W = $clog2(2 * PASS_LAT + OUT_DEPTH + 2);
  localparam int unsigned REMAIN_W = XSTAGES + 2;
  localparam int unsigned MASK_DEPTH = FRAME_WORDS;
  localparam int unsigned MASK_PTR_W = $clog2(MASK_DEPTH);
  localparam int unsigned MASK_CNT_W = $clog2(MASK_DEPTH + 1);
  localparam int unsigned AHEAD_DEPTH = 4;
  localparam int unsigned AHEAD_CNT_W = $clog2(AHEAD_DEPTH + 1);

  logic                   step;
  logic                   take;
  logic                   take_word;
  logic                   take_fill;
  logic                   admit;
  logic [JOB_SLOTS-1:0]   stop_q;
  logic                   in_stop;
  logic                   in_sof;
  logic                   filling;
  logic                   skip_frame;
  job_id_t                entry_id_q;
  words_log2_t            entry_log2_q;
  word_idx_t              entry_left_q;
  word_idx_t              entry_left_d;
  logic                   out_space;
  logic [SPAN_W-1:0]      count_q;
  logic                   boundary_q;
  logic [INFLIGHT_W-1:0]  inflight_q;
  logic [REMAIN_W-1:0]    remain_q;
  logic [REMAIN_W-1:0]    remain_d;
  words_log2_t            remain_stages_q;
  logic [REMAIN_W-1:0]    in_latency;
  words_log2_t            in_words_log2;
  words_log2_t            in_stages;
  words_log2_t            stages_q;

  enc_slot_t              pass1_slot_in;
  lane_word_t             pass1_word_in;
  enc_slot_t              pass1_slot;
  lane_word_t             pass1_word;
  lane_word_t             pass2_word_in;
  enc_slot_t              pass2_slot;
  lane_word_t             pass2_word;

  logic [MASK_PTR_W-1:0]  mask_wr_q;
  logic [MASK_PTR_W-1:0]  mask_rd_q;
  logic [MASK_CNT_W-1:0]  mask_stored_q;
  logic                   mask_rd_issue;
  logic                   mask_rd_pending_q;
  lane_word_t             mask_ram;
  logic                   ahead_ready;
  logic                   ahead_valid;
  logic                   ahead_pop;
  lane_word_t             ahead_head;
  logic [AHEAD_CNT_W-1:0] ahead_count;

  words_log2_t            unused_stages;
  logic [WORD_IDX_W-1:0]  end_left_q;
  logic                   end_eof;
  enc_xword_t             out_in;
  logic                   out_push;

  logic                   frame_push;
  logic                   frame_ready;
  logic                   frame_valid;
  job_id_t                frame_id;
  logic                   frame_pop;
  logic                   end_drop;
  logic                   end_drop_q;
  logic                   end_dropped;
  logic [JOB_SLOTS-1:0]   dropped_q;
  logic [JOB_SLOTS-1:0]   open_q;
  logic                   in_fire;
  logic [INFLIGHT_W-1:0]  pass1_words_q;

  // stopped jobs, a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      stop_q <= stop_i;
    end
  end

  // a stopped frame is filled out with zero words, one a step, so the frames ahead never wait
  // for its reads, and the input words of stopped frames are thrown away
  assign in_stop    = stop_q[in_i.id];
  assign filling    = !boundary_q && stop_q[entry_id_q];
  assign skip_frame = in_valid_i && in_stop && in_i.sof;
  assign in_sof     = in_i.sof && !filling;

  // every part moves one word a step, and idle slots enter only between frames
  assign step       = out_space && ((in_valid_i && !in_stop) || filling ||
                                    (boundary_q && inflight_q != '0));
  assign in_ready_o = in_stop || (out_space && admit && !filling);
  assign take_word  = step && in_valid_i && !in_stop && !filling && admit;
  assign take_fill  = step && filling;
  assign take       = take_word || take_fill;

  // fewest stages whose two-pass delay 2 * (2^stages - 1) covers the steps the last word still needs
  function automatic words_log2_t stages_for(logic [REMAIN_W-1:0] remain);
    logic [REMAIN_W-1:0] half;
    words_log2_t         stages;
    half   = (remain + 1'b1) >> 1;
    stages = '0;
    for (int b = 0; b < REMAIN_W; b++) begin
      if (half[b]) begin
        stages = words_log2_t'(b + 1);
      end
    end
    return stages;
  endfunction

  // a frame never overtakes the one before it, so a shorter frame either takes the longer delay
  // or, below 2^PAD_LOG2 words, waits for the passes to drain
  assign in_words_log2 = frame_words_log2(in_i.n_log2);
  assign admit         = !in_i.sof || (in_words_log2 >= remain_stages_q)
                      || (32'(in_words_log2) >= PAD_LOG2);

  always_comb begin
    in_stages = stages_q;
    if (in_sof) begin
      in_stages = (in_words_log2 >= remain_stages_q) ? in_words_log2 : remain_stages_q;
    end
  end

  assign in_latency = REMAIN_W'(((REMAIN_W)'(1) << in_stages) - 1'b1) << 1;
  assign remain_d   = take ? in_latency : ((remain_q != '0) ? remain_q - 1'b1 : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      boundary_q      <= 1'b1;
      inflight_q      <= '0;
      remain_q        <= '0;
      remain_stages_q <= '0;
      stages_q        <= '0;
    end else begin
      if (step) begin
        count_q         <= count_q + 1'b1;
        remain_q        <= remain_d;
        remain_stages_q <= stages_for(remain_d);
      end
      if (take) begin
        boundary_q <= (entry_left_d == '0);
        stages_q   <= in_stages;
      end
      inflight_q <= inflight_q + INFLIGHT_W'(take) - INFLIGHT_W'(step && pass2_slot.valid);
    end
  end

  // words of the entering frame still to come, with filler counted
  always_comb begin
    entry_left_d = entry_left_q;
    if (take_word && in_i.sof) begin
      entry_left_d = word_idx_t'(((WORD_IDX_W + 1)'(1) << in_words_log2) - 1'b1);
    end else if (take) begin
      entry_left_d = entry_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_id_q    <= '0;
      entry_log2_q  <= '0;
      entry_left_q  <= '0;
      pass1_words_q <= '0;
    end else begin
      if (take_word && in_i.sof) begin
        entry_id_q   <= in_i.id;
        entry_log2_q <= in_words_log2;
      end
      entry_left_q  <= entry_left_d;
      pass1_words_q <= pass1_words_q + INFLIGHT_W'(take) - INFLIGHT_W'(step && pass1_slot.valid);
    end
  end

  // first pass
  assign pass1_slot_in = '{
      valid: take,
      sof: take_word && in_i.sof,
      words_log2: take_fill ? entry_log2_q : in_words_log2,
      stages: in_stages
    };
  assign pass1_word_in = take_word ? in_i.word : '0;

  pcp_enc_pass u_pass1 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step),
    .count_i (count_q),
    .slot_i  (pass1_slot_in),
    .word_i  (pass1_word_in),
    .slot_o  (pass1_slot),
    .word_o  (pass1_word)
  );

  // mask words wait in a ram beside the first pass, with a few read ahead into flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_wr_q         <= '0;
      mask_rd_q         <= '0;
      mask_stored_q     <= '0;
      mask_rd_pending_q <= 1'b0;
    end else begin
      if (take) begin
        mask_wr_q <= mask_wr_q + 1'b1;
      end
      if (mask_rd_issue) begin
        mask_rd_q <= mask_rd_q + 1'b1;
      end
      mask_stored_q     <= mask_stored_q + MASK_CNT_W'(take) - MASK_CNT_W'(mask_rd_issue);
      mask_rd_pending_q <= mask_rd_issue;
    end
  end

  assign mask_rd_issue = (mask_stored_q != '0)
                      && (32'(ahead_count) + 32'(mask_rd_pending_q) < AHEAD_DEPTH + 32'(ahead_pop));

  pcp_ram_1r1w #(
    .DEPTH   (MASK_DEPTH),
    .WIDTH   (LANES),
    .OUT_REG (1'b0)
  ) u_mask_ram (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_en_i   (take),
    .wr_addr_i (mask_wr_q),
    .wr_data_i (take_word ? in_i.mask : '1),
    .rd_en_i   (mask_rd_issue),
    .rd_addr_i (mask_rd_q),
    .rd_data_o (mask_ram)
  );

  assign ahead_pop = step && pass1_slot.valid;

  pcp_fifo #(
    .data_t (lane_word_t),
    .DEPTH  (AHEAD_DEPTH)
  ) u_mask_ahead (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (mask_rd_pending_q),
    .in_ready_o  (ahead_ready),
    .in_data_i   (mask_ram),
    .out_valid_o (ahead_valid),
    .out_ready_i (ahead_pop),
    .out_data_o  (ahead_head),
    .count_o     (ahead_count)
  );

  // frozen positions zeroed between the passes
  assign pass2_word_in = pass1_slot.valid ? (pass1_word & ~ahead_head) : '0;

  pcp_enc_pass u_pass2 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step),
    .count_i (count_q),
    .slot_i  (pass1_slot),
    .word_i  (pass2_word_in),
    .slot_o  (pass2_slot),
    .word_o  (pass2_word)
  );

  // output words
  assign unused_stages = pass2_slot.stages;

  assign end_eof = pass2_slot.sof ? (pass2_slot.words_log2 == '0) : (end_left_q == WORD_IDX_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_left_q <= '0;
    end else if (step && pass2_slot.valid) begin
      if (pass2_slot.sof) begin
        end_left_q <= WORD_IDX_W'(((WORD_IDX_W + 1)'(1) << pass2_slot.words_log2) - 1'b1);
      end else begin
        end_left_q <= end_left_q - 1'b1;
      end
    end
  end

  assign out_in = '{word: pass2_word, sof: pass2_slot.sof, eof: end_eof};

  // jobs of the frames in the passes, in order
  assign frame_push = take_word && in_i.sof;
  assign frame_pop  = step && pass2_slot.valid && end_eof;

  pcp_fifo #(
    .data_t (job_id_t),
    .DEPTH  (JOB_SLOTS)
  ) u_frames (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (frame_push),
    .in_ready_o  (frame_ready),
    .in_data_i   (in_i.id),
    .out_valid_o (frame_valid),
    .out_ready_i (frame_pop),
    .out_data_o  (frame_id),
    .count_o     ()
  );

  // a frame stopped by the time its first word leaves is dropped whole at the end of the passes
  assign end_drop = pass2_slot.sof ? stop_q[frame_id] : end_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_drop_q <= 1'b0;
    end else if (step && pass2_slot.valid && pass2_slot.sof) begin
      end_drop_q <= stop_q[frame_id];
    end
  end

  assign out_push    = step && pass2_slot.valid && !end_drop;
  assign end_dropped = frame_pop && end_drop;

  // a dropped frame is shown to the packer and the writer only once its last input word is in,
  // because its job id must not be reused while words of the job are still on the way here
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      open_q    <= '0;
    end else begin
      for (int id = 0; id < JOB_SLOTS; id++) begin
        if (drop_clear_i && drop_clear_id_i == job_id_t'(id)) begin
          dropped_q[id] <= 1'b0;
        end
        if ((skip_frame && in_i.id == job_id_t'(id)) || (end_dropped && frame_id == job_id_t'(id)))
        begin
          dropped_q[id] <= 1'b1;
        end
        if (in_fire && in_i.id == job_id_t'(id)) begin
          open_q[id] <= !in_i.eof;
        end
      end
    end
  end

  assign dropped_o = dropped_q & ~open_q;

  pcp_fifo #(
    .data_t (enc_xword_t),
    .DEPTH  (OUT_DEPTH)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (out_push),
    .in_ready_o  (out_space),
    .in_data_i   (out_in),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_o),
    .count_o     ()
  );

  `PCP_ASSERT_HANDSHAKE(in_hs_a, in_valid_i, in_ready_o, in_i, clk_i, rst_ni)
  `PCP_ASSERT(frame_contiguous_a, !(step && !take) || boundary_q, clk_i, rst_ni)
  `PCP_ASSERT(sof_at_boundary_a, !take_word || (in_i.sof == boundary_q), clk_i, rst_ni)
  `PCP_ASSERT(eof_at_count_a, !take_word || (in_i.eof == (entry_left_d == '0)), clk_i, rst_ni)
  `PCP_ASSERT(admit_inside_frame_a, !(in_valid_i && !in_i.sof) || admit, clk_i, rst_ni)
  `PCP_ASSERT(pad_only_long_a,
              !take_word || (in_stages == in_words_log2) || (32'(in_words_log2) >= PAD_LOG2),
              clk_i, rst_ni)
  `PCP_ASSERT(fill_inside_frame_a, !take_fill || (in_stages == stages_q), clk_i, rst_ni)
  `PCP_ASSERT(rest_of_stopped_frame_a, !(in_valid_i && !in_i.sof && boundary_q) || in_stop, clk_i,
              rst_ni)
  `PCP_ASSERT(never_enters_stopped_a, !(take_word && in_i.sof && stop_q[in_i.id]), clk_i, rst_ni)
  `PCP_ASSERT(mask_words_in_pass1_a,
              32'(mask_stored_q) + 32'(mask_rd_pending_q) + 32'(ahead_count) == 32'(pass1_words_q),
              clk_i, rst_ni)
  `PCP_ASSERT(frame_room_a, !frame_push || frame_ready, clk_i, rst_ni)
  `PCP_ASSERT(frame_known_a, !(step && pass2_slot.valid) || frame_valid, clk_i, rst_ni)
  `PCP_ASSERT(frame_id_a, !(frame_push && frame_valid && !frame_pop) || (in_i.id != frame_id),
              clk_i, rst_ni)
  `PCP_ASSERT(drop_sticky_a,
              !(step && pass2_slot.valid && end_drop_q && !pass2_slot.sof) || stop_q[frame_id],
              clk_i, rst_ni)
  `PCP_ASSERT(dropped_once_a,
              !(skip_frame && dropped_q[in_i.id]) && !(end_dropped && dropped_q[frame_id]), clk_i,
              rst_ni)
  `PCP_ASSERT(drop_clear_set_a, !drop_clear_i || dropped_o[drop_clear_id_i], clk_i, rst_ni)
  `PCP_ASSERT(one_open_frame_a, $countones(open_q) <= 1, clk_i, rst_ni)
  `PCP_ASSERT(stages_range_a, !take || (32'(in_stages) <= XSTAGES), clk_i, rst_ni)
  `PCP_ASSERT(inflight_range_a, 32'(inflight_q) <= 2 * PASS_LAT, clk_i, rst_ni)
  `PCP_ASSERT(out_needs_inflight_a, !(step && pass2_slot.valid) || (inflight_q != '0), clk_i,
              rst_ni)
  `PCP_ASSERT(mask_room_a, !take || (32'(mask_stored_q) < MASK_DEPTH), clk_i, rst_ni)
  `PCP_ASSERT(mask_present_a, !ahead_pop || ahead_valid, clk_i, rst_ni)
  `PCP_ASSERT(ahead_room_a, !mask_rd_pending_q || ahead_ready, clk_i, rst_ni)
  `PCP_ASSERT(out_order_a, !(step && pass2_slot.valid && !pass2_slot.sof) || (end_left_q != '0),
              clk_i, rst_ni)
  `PCP_ASSERT(out_frame_whole_a,
              !(step && pass2_slot.valid && pass2_slot.sof) || (end_left_q == '0), clk_i, rst_ni)
  `PCP_ASSERT(remain_stages_a, remain_stages_q == stages_for(remain_q), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(step_known_a, step, clk_i, rst_ni)

endmodule

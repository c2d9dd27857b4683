`include "pcp_assert.svh"

module pcp_llr_split
  import pcp_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // job shape, held from the token's load to the end of the job
  input  logic [3:0]                         n_log2_i,
  input  logic [15:0]                        e_len_i,
  input  logic                               puncture_i,
  input  frames_t                            frames_i,
  output logic [31:0]                        in_len_o,

  // back to the first chunk of the first frame
  input  logic                               restart_i,

  // a chunk is taken, with the input beat when it needs one
  input  logic                               go_i,
  input  beat_t                              beat_i,
  output logic                               pending_o,
  output logic                               need_beat_o,

  // the chunk on offer and where it goes
  output logic [BEAT_BYTES-1:0][CH_W-1:0]    chunk_llr_o,
  output logic [N_MAX_LOG2-5:0]              chunk_idx_o,
  output frames_t                            chunk_frame_o,
  output logic                               chunk_last_o,
  output logic                               chunk_half_o,
  output logic [N_MAX_LOG2-6:0]              chunk_slot_o,
  output logic                               chunk_tail_o,

  // transmitted positions of every frame, first to end - 1
  output logic [N_MAX_LOG2:0]                sent_first_o,
  output logic [N_MAX_LOG2:0]                sent_end_o
);

  localparam int unsigned CHUNK = BEAT_BYTES;
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK);
  localparam int unsigned CHUNK_IDX_W = N_MAX_LOG2 - CHUNK_LOG2;
  localparam int unsigned SLOT_W = CHUNK_IDX_W - 1;
  localparam int unsigned POS_W = N_MAX_LOG2 + 2;
  localparam int unsigned RUN_W = POS_W + 1;
  localparam int unsigned SHIFT_W = CHUNK_LOG2 + 1;
  localparam int unsigned LEN_W = FRAMES_LOG2 + 17;

  if (CHUNK_LOG2 != 4) begin : g_chunk_check
    $error("pcp_llr_split expects beats of sixteen bytes");
  end

  // job shape
  logic [POS_W-1:0]       length;
  logic [POS_W-1:0]       start_next;
  logic [CHUNK_IDX_W:0]   chunks_total;
  logic [CHUNK_IDX_W:0]   half_chunks;
  logic [FRAMES_LOG2:0]   frame_count;
  logic [LEN_W-1:0]       in_len_q;
  logic [POS_W-1:0]       start_pos;
  logic [POS_W-1:0]       end_pos;
  logic [RUN_W-1:0]       wrap_step_q;

  assign length       = POS_W'(1) << n_log2_i;
  assign start_next   = puncture_i ? length - POS_W'(e_len_i) : '0;
  assign chunks_total = (CHUNK_IDX_W + 1)'(1) << (n_log2_i - 4'(CHUNK_LOG2));
  assign half_chunks  = chunks_total >> 1;
  assign frame_count  = {1'b0, frames_i} + 1'b1;

  // The request and the first chunk come at least two cycles after the token is loaded, so the
  // sums of the shape are registered to keep them off the chunk's path.
  always_ff @(posedge clk_i) begin
    in_len_q    <= LEN_W'(frame_count) * LEN_W'(e_len_i);
    start_pos   <= start_next;
    end_pos     <= start_next + POS_W'(e_len_i);
    wrap_step_q <= RUN_W'(e_len_i) - RUN_W'(length) + RUN_W'(CHUNK);
  end

  assign in_len_o     = 32'(in_len_q);
  assign sent_first_o = (N_MAX_LOG2 + 1)'(start_pos);
  assign sent_end_o   = (N_MAX_LOG2 + 1)'(end_pos);

  // chunk of the frame
  logic [CHUNK_IDX_W:0]   chunk_q;
  frames_t                frame_q;
  logic [SLOT_W-1:0]      base_q;
  logic [RUN_W-1:0]       run_q;
  beat_t                  prev_q;
  logic [POS_W-1:0]       chunk_pos;
  logic                   last_frame;
  logic                   frame_end;
  logic                   wrap;
  logic                   chunk_sent;
  logic [CHUNK_LOG2-1:0]  first_lane;
  logic [CHUNK_LOG2-1:0]  last_lane;

  assign chunk_pos  = POS_W'({chunk_q, CHUNK_LOG2'(0)});
  assign last_frame = (frame_q == frames_i);
  assign frame_end  = (chunk_q + 1'b1 == chunks_total);
  assign wrap       = frame_end && !last_frame;
  assign chunk_sent = (chunk_pos + POS_W'(CHUNK) > start_pos) && (chunk_pos < end_pos);
  assign first_lane = (chunk_pos >= start_pos) ? '0 : CHUNK_LOG2'(start_pos);
  assign last_lane  = (chunk_pos + POS_W'(CHUNK) <= end_pos) ? '1 : CHUNK_LOG2'(end_pos - 1'b1);

  assign pending_o = (chunk_q < chunks_total);

  // A chunk's bytes follow the last byte taken and span at most sixteen, so they lie in the beat
  // before the next one of the stream and in that next one, which the chunk takes when it needs
  // it. The lead is the stream offset of lane 0 from the start of that next beat, so each lane's
  // byte is picked modulo 32. run_q holds the lead before the punctured head is taken off.
  logic [RUN_W-1:0]       lead;
  logic [RUN_W-1:0]       last_lead;
  logic [RUN_W-1:0]       run_step;
  logic [SHIFT_W-1:0]     shift;
  beat_t                  cur_beat;
  logic [2*CHUNK-1:0][7:0] pair;

  assign lead        = run_q - RUN_W'(start_pos);
  assign last_lead   = lead + RUN_W'(last_lane);
  assign need_beat_o = chunk_sent && !last_lead[RUN_W-1];
  assign shift       = SHIFT_W'(lead) + SHIFT_W'(CHUNK);
  assign cur_beat    = need_beat_o ? beat_i : '0;
  assign pair        = {cur_beat, prev_q};
  assign run_step    = (wrap ? wrap_step_q : RUN_W'(CHUNK)) - (need_beat_o ? RUN_W'(CHUNK) : '0);

  // rate recovery
  always_comb begin
    for (int j = 0; j < CHUNK; j++) begin
      logic [POS_W-1:0]  pos;
      logic signed [7:0] value;
      pos   = chunk_pos + POS_W'(j);
      value = pair[SHIFT_W'(shift+SHIFT_W'(j))];
      if (pos >= start_pos && pos < end_pos) begin
        if (value > 8'sd31) begin
          chunk_llr_o[j] = CH_W'(31);
        end else if (value < -8'sd31) begin
          chunk_llr_o[j] = CH_W'(-31);
        end else begin
          chunk_llr_o[j] = CH_W'(value);
        end
      end else begin
        chunk_llr_o[j] = puncture_i ? CH_W'(0) : CH_W'(31);
      end
    end
  end

  // place in the halves, each frame from its own base
  logic [CHUNK_IDX_W:0] in_half;

  assign chunk_half_o  = (chunk_q >= half_chunks);
  assign in_half       = chunk_half_o ? chunk_q - half_chunks : chunk_q;
  assign chunk_idx_o   = chunk_q[CHUNK_IDX_W-1:0];
  assign chunk_frame_o = frame_q;
  assign chunk_last_o  = frame_end;
  assign chunk_slot_o  = base_q + SLOT_W'(in_half);
  assign chunk_tail_o  = last_frame && (in_half + 1'b1 == half_chunks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      frame_q <= '0;
      base_q  <= '0;
      run_q   <= '0;
      prev_q  <= '0;
    end else if (restart_i) begin
      chunk_q <= '0;
      frame_q <= '0;
      base_q  <= '0;
      run_q   <= '0;
      prev_q  <= '0;
    end else if (go_i) begin
      run_q <= run_q + run_step;
      if (wrap) begin
        chunk_q <= '0;
        frame_q <= frame_q + 1'b1;
        base_q  <= base_q + SLOT_W'(half_chunks);
      end else begin
        chunk_q <= chunk_q + 1'b1;
      end
      if (need_beat_o) begin
        prev_q <= beat_i;
      end
    end
  end

  // checks, with byte and beat counts kept for them
  logic [LEN_W-1:0]     total_q;
  logic [15:0]          frame_bytes_q;
  logic [LEN_W-1:0]     beats_q;
  logic [LEN_W-1:0]     end_beat_q;
  logic [POS_W-1:0]     sent_before;
  logic [POS_W-1:0]     sent_lo;
  logic [POS_W-1:0]     sent_hi;
  logic [CHUNK_LOG2:0]  chunk_bytes;
  logic [LEN_W-1:0]     total_next;
  logic [LEN_W-1:0]     beats_next;
  logic [RUN_W-1:0]     first_lead;
  logic [RUN_W-1:0]     run_expect;

  assign sent_before = (chunk_pos > end_pos) ? end_pos : sent_lo;
  assign sent_lo     = (chunk_pos > start_pos) ? chunk_pos : start_pos;
  assign sent_hi     = (chunk_pos + POS_W'(CHUNK) < end_pos) ? chunk_pos + POS_W'(CHUNK) : end_pos;
  assign chunk_bytes = chunk_sent ? (CHUNK_LOG2 + 1)'(sent_hi - sent_lo) : '0;
  assign total_next  = total_q + LEN_W'(chunk_bytes);
  assign beats_next  = beats_q + LEN_W'(need_beat_o);
  assign first_lead  = lead + RUN_W'(first_lane);
  assign run_expect  = RUN_W'(total_q) - RUN_W'(frame_bytes_q) + RUN_W'(chunk_pos) -
                       RUN_W'(beats_q << CHUNK_LOG2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q       <= '0;
      frame_bytes_q <= '0;
      beats_q       <= '0;
      end_beat_q    <= '0;
    end else if (restart_i) begin
      total_q       <= '0;
      frame_bytes_q <= '0;
      beats_q       <= '0;
      end_beat_q    <= '0;
    end else if (go_i) begin
      total_q       <= total_next;
      frame_bytes_q <= wrap ? '0 : frame_bytes_q + 16'(chunk_bytes);
      beats_q       <= beats_next;
      if (frame_end) begin
        end_beat_q <= beats_next;
      end
    end
  end

  `PCP_ASSERT(go_pending_a, !go_i || pending_o, clk_i, rst_ni)
  `PCP_ASSERT(frame_range_a, !go_i || (frame_q <= frames_i), clk_i, rst_ni)
  `PCP_ASSERT(
    window_a,
    !(go_i && chunk_sent) || (!first_lead[RUN_W-1] || (first_lead >= -RUN_W'(CHUNK))) && (last_lead[RUN_W-1] || (last_lead < RUN_W'(CHUNK))),
    clk_i, rst_ni)
  `PCP_ASSERT(frame_bytes_a, !(go_i && frame_end) || (frame_bytes_q + 16'(chunk_bytes) == e_len_i),
              clk_i, rst_ni)
  `PCP_ASSERT(frame_sent_a, !go_i || (frame_bytes_q == 16'(sent_before - start_pos)), clk_i, rst_ni)
  `PCP_ASSERT(run_a, !go_i || (run_q == run_expect), clk_i, rst_ni)
  `PCP_ASSERT(
    beats_a,
    ((beats_q << CHUNK_LOG2) >= total_q) && ((beats_q << CHUNK_LOG2) < total_q + LEN_W'(CHUNK)),
    clk_i, rst_ni)
  `PCP_ASSERT(job_bytes_a, !(go_i && frame_end && last_frame) || (total_next == in_len_q), clk_i,
              rst_ni)

  `PCP_COVER(two_bounds_c, go_i && frame_end && (frame_q != '0) && (beats_next == end_beat_q),
             clk_i, rst_ni)
  `PCP_COVER(frame_crosses_c, go_i && need_beat_o && (frame_q != '0) && first_lead[RUN_W-1], clk_i,
             rst_ni)
  `PCP_COVER(
    last_mid_beat_c,
    go_i && frame_end && last_frame && (frame_q != '0) && (total_next[CHUNK_LOG2-1:0] != '0),
    clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

// fifo fill levels are not needed here
/* verilator lint_off PINCONNECTEMPTY */

module pcp_enc_pack
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic          dispatch_i,
  input  job_id_t       dispatch_id_i,

  output job_id_t       job_id_o,
  input  logic [3:0]    job_n_log2_i,
  input  logic [15:0]   job_e_i,
  input  logic          job_puncture_i,
  input  logic          job_dropped_i,

  input  logic          in_valid_i,
  output logic          in_ready_o,
  input  enc_xword_t    in_i,

  output logic          out_valid_o,
  input  logic          out_ready_i,
  output dma_wr_beat_t  out_o
);

  localparam int unsigned BEAT_DEPTH = 8;
  localparam int unsigned BUF_W = 2 * BEAT_W;
  localparam int unsigned COUNT_W = $clog2(BUF_W + 1);
  localparam int unsigned KEEP_W = CLEAR_W;

  logic                 id_valid;
  logic                 id_ready;
  logic                 id_pop;
  logic [15:0]          base_q;
  logic                 inside_q;

  logic                 range_valid_q;
  logic [16:0]          keep_lo_q;
  logic [16:0]          keep_hi_q;
  logic [KEEP_W-1:0]    lo;
  logic [KEEP_W-1:0]    hi;

  logic                 s1_valid_q;
  logic                 s1_ready;
  lane_word_t           s1_word_q;
  logic [KEEP_W-1:0]    s1_lo_q;
  logic [KEEP_W-1:0]    s1_hi_q;
  logic                 s1_eof_q;

  logic                 s2_valid_q;
  logic                 s2_ready;
  lane_word_t           s2_bits_q;
  logic [KEEP_W-1:0]    s2_keep_q;
  logic                 s2_eof_q;
  lane_word_t           kept;

  logic [BUF_W-1:0]     buf_q;
  logic [COUNT_W-1:0]   count_q;
  logic                 flush_q;
  logic                 emit;
  logic                 emit_last;
  logic                 accept;
  logic                 beat_space;
  logic [COUNT_W-1:0]   after_emit;
  logic [BUF_W-1:0]     shifted;
  dma_wr_beat_t         beat_in;

  pcp_fifo #(
    .data_t (job_id_t),
    .DEPTH  (JOB_SLOTS)
  ) u_ids (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (dispatch_i),
    .in_ready_o  (id_ready),
    .in_data_i   (dispatch_id_i),
    .out_valid_o (id_valid),
    .out_ready_i (id_pop),
    .out_data_o  (job_id_o),
    .count_o     ()
  );

  // job range, [N - E, N) with puncturing and [0, E) otherwise
  // it is taken from the table a cycle after the head id changes, which keeps the table read off
  // the word path at the cost of one idle cycle between back-to-back jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_q <= 1'b0;
    end else if (id_pop) begin
      range_valid_q <= 1'b0;
    end else if (id_valid) begin
      range_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!range_valid_q) begin
      keep_lo_q <= job_puncture_i ? (17'(1) << job_n_log2_i) - 17'(job_e_i) : '0;
      keep_hi_q <= job_puncture_i ? (17'(1) << job_n_log2_i) : 17'(job_e_i);
    end
  end

  // s0: the transmitted positions of this word
  always_comb begin
    logic [16:0] base;
    base = in_i.sof ? '0 : 17'(base_q);
    lo   = '0;
    hi   = '0;
    if (keep_lo_q > base) begin
      lo = (keep_lo_q - base >= 17'(LANES)) ? KEEP_W'(LANES) : KEEP_W'(keep_lo_q - base);
    end
    if (keep_hi_q > base) begin
      hi = (keep_hi_q - base >= 17'(LANES)) ? KEEP_W'(LANES) : KEEP_W'(keep_hi_q - base);
    end
  end

  // a job whose frame was dropped has no words here and is passed over
  assign in_ready_o = id_valid && range_valid_q && !job_dropped_i && s1_ready;
  assign id_pop     = (in_valid_i && in_ready_o && in_i.eof) || (id_valid && job_dropped_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q   <= '0;
      inside_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      base_q   <= (in_i.sof ? 16'd0 : base_q) + 16'(LANES);
      inside_q <= !in_i.eof;
    end
  end

  assign s1_ready = !s1_valid_q || s2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= in_valid_i && in_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      s1_word_q <= in_i.word;
      s1_lo_q   <= lo;
      s1_hi_q   <= (hi > lo) ? hi : lo;
      s1_eof_q  <= in_i.eof;
    end
  end

  // s1: cut the kept positions down to the bottom of the word
  assign kept = (s1_word_q >> s1_lo_q) & ~(lane_word_t'('1) << (s1_hi_q - s1_lo_q));

  assign s2_ready = !s2_valid_q || accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_ready && s1_valid_q) begin
      s2_bits_q <= kept;
      s2_keep_q <= s1_hi_q - s1_lo_q;
      s2_eof_q  <= s1_eof_q;
    end
  end

  // s2: pack into beats, a full beat leaving only once more bits are known to follow it
  assign emit      = beat_space && ((count_q > COUNT_W'(BEAT_W)) || (flush_q && count_q != '0));
  assign emit_last = flush_q && (count_q <= COUNT_W'(BEAT_W));
  assign after_emit = emit ? (emit_last ? '0 : count_q - COUNT_W'(BEAT_W)) : count_q;
  assign accept    = s2_valid_q && !flush_q && (32'(count_q) + LANES <= BUF_W);
  assign shifted   = emit ? (emit_last ? '0 : (buf_q >> BEAT_W)) : buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q   <= '0;
      count_q <= '0;
      flush_q <= 1'b0;
    end else begin
      if (accept) begin
        buf_q   <= shifted | (BUF_W'(s2_bits_q) << after_emit);
        count_q <= after_emit + COUNT_W'(s2_keep_q);
        flush_q <= s2_eof_q;
      end else begin
        buf_q   <= shifted;
        count_q <= after_emit;
        if (emit && emit_last) begin
          flush_q <= 1'b0;
        end
      end
    end
  end

  assign beat_in = '{data: buf_q[BEAT_W-1:0], last: emit_last};

  pcp_fifo #(
    .data_t (dma_wr_beat_t),
    .DEPTH  (BEAT_DEPTH)
  ) u_beats (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (emit),
    .in_ready_o  (beat_space),
    .in_data_i   (beat_in),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_o),
    .count_o     ()
  );

  `PCP_ASSERT(dispatch_room_a, !dispatch_i || id_ready, clk_i, rst_ni)
  `PCP_ASSERT(range_has_head_a, !range_valid_q || id_valid, clk_i, rst_ni)
  `PCP_ASSERT(dropped_not_started_a, !(id_valid && job_dropped_i) || !inside_q, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(out_hs_a, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `PCP_ASSERT(count_range_a, 32'(count_q) <= BUF_W, clk_i, rst_ni)
  `PCP_ASSERT(buffer_clean_a, (buf_q & ({BUF_W{1'b1}} << count_q)) == '0, clk_i, rst_ni)
  `PCP_ASSERT(flush_has_bits_a, !flush_q || (count_q != '0), clk_i, rst_ni)
  `PCP_ASSERT(e_range_a, !id_valid || (job_e_i != '0 && 32'(job_e_i) <= (1 << job_n_log2_i)),
              clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(in_valid_known_a, in_valid_i, clk_i, rst_ni)

endmodule

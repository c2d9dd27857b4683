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

  output logic         out_valid_o,
  input  logic         out_ready_i,
  output enc_xword_t   out_o
);

  localparam int unsigned OUT_DEPTH    = 4;
  localparam int unsigned MASK_DEPTH   = FRAME_WORDS;
  localparam int unsigned DELAY_ADDR_W = $clog2(MASK_DEPTH);
  localparam int unsigned INFLIGHT_W   = $clog2(2 * PASS_LAT + OUT_DEPTH + 2);

  // a frame start seen at one tap and due at the next
  typedef struct packed {
    step_count_t stamp;
    logic [3:0]  n_log2;
  } marker_t;

  logic                    step;
  logic                    take;
  logic                    out_space;
  step_count_t             count_q;
  logic                    boundary_q;
  logic [INFLIGHT_W-1:0]   inflight_q;
  word_idx_t               idx_q;
  word_idx_t               idx_in;

  lane_word_t              pass1_in;
  logic [XSTAGES-1:0]      pass1_en;
  lane_word_t              pass1_out;
  lane_word_t              mask_delayed;
  lane_word_t              mask_ram;
  lane_word_t              pass2_in;
  logic [XSTAGES-1:0]      pass2_en;
  lane_word_t              pass2_out;
  logic [DELAY_ADDR_W-1:0] mask_rd_addr;
  lane_word_t              mask_pipe_q [PASS_REGS];

  logic                    mid_push;
  marker_t                 mid_in;
  logic                    mid_valid;
  logic                    mid_ready;
  marker_t                 mid_head;
  logic                    mid_hit;
  logic                    mid_valid_word;
  word_idx_t               mid_idx;
  logic [15:0]             mid_left_q;
  word_idx_t               mid_idx_q;

  logic                    end_push;
  marker_t                 end_in;
  logic                    end_valid;
  logic                    end_ready;
  marker_t                 end_head;
  logic                    end_hit;
  logic                    end_valid_word;
  logic                    end_eof;
  logic [15:0]             end_left_q;

  enc_xword_t              out_in;

  // every part moves one word a step, and idle slots enter only between frames
  assign step       = out_space && (in_valid_i || (boundary_q && inflight_q != '0));
  assign in_ready_o = out_space;
  assign take       = step && in_valid_i;

  assign idx_in = in_i.sof ? '0 : idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      boundary_q <= 1'b1;
      idx_q      <= '0;
      inflight_q <= '0;
    end else begin
      if (step) begin
        count_q <= count_q + 1'b1;
      end
      if (take) begin
        boundary_q <= in_i.eof;
        idx_q      <= idx_in + 1'b1;
      end
      inflight_q <= inflight_q + INFLIGHT_W'(take) - INFLIGHT_W'(step && end_valid_word);
    end
  end

  // first pass
  assign pass1_in = take ? in_i.word : '0;
  assign pass1_en = take ? idx_in : '0;

  pcp_enc_pass u_pass1 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step),
    .count_i (count_q[SPAN_W-1:0]),
    .word_i  (pass1_in),
    .en_i    (pass1_en),
    .word_o  (pass1_out)
  );

  // mask delay line beside the first pass
  assign mask_rd_addr = count_q[DELAY_ADDR_W-1:0] + DELAY_ADDR_W'(2);

  pcp_ram_1r1w #(
    .DEPTH   (MASK_DEPTH),
    .WIDTH   (LANES),
    .OUT_REG (1'b0)
  ) u_mask_delay (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_en_i   (step),
    .wr_addr_i (count_q[DELAY_ADDR_W-1:0]),
    .wr_data_i (in_i.mask),
    .rd_en_i   (step),
    .rd_addr_i (mask_rd_addr),
    .rd_data_o (mask_ram)
  );

  always_ff @(posedge clk_i) begin
    if (step) begin
      mask_pipe_q[0] <= mask_ram;
      for (int r = 1; r < PASS_REGS; r++) begin
        mask_pipe_q[r] <= mask_pipe_q[r-1];
      end
    end
  end

  assign mask_delayed = mask_pipe_q[PASS_REGS-1];

  // frozen positions zeroed between the passes
  assign pass2_in = mid_valid_word ? (pass1_out & ~mask_delayed) : '0;
  assign pass2_en = mid_valid_word ? mid_idx : '0;

  pcp_enc_pass u_pass2 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step),
    .count_i (count_q[SPAN_W-1:0]),
    .word_i  (pass2_in),
    .en_i    (pass2_en),
    .word_o  (pass2_out)
  );

  // frame starts at the middle tap
  assign mid_push = take && in_i.sof;
  assign mid_in   = '{stamp: count_q + step_count_t'(PASS_LAT), n_log2: in_i.n_log2};

  pcp_fifo #(
    .data_t (marker_t),
    .DEPTH  (JOB_SLOTS)
  ) u_mid_markers (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (mid_push),
    .in_ready_o  (mid_ready),
    .in_data_i   (mid_in),
    .out_valid_o (mid_valid),
    .out_ready_i (step && mid_hit),
    .out_data_o  (mid_head),
    .count_o     ()
  );

  assign mid_hit = mid_valid && (mid_head.stamp == count_q);

  assign mid_valid_word = mid_hit || (mid_left_q != '0);
  assign mid_idx        = mid_hit ? '0 : mid_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_left_q <= '0;
      mid_idx_q  <= '0;
    end else if (step) begin
      if (mid_hit) begin
        mid_left_q <= frame_words(mid_head.n_log2) - 1'b1;
        mid_idx_q  <= word_idx_t'(1);
      end else if (mid_left_q != '0) begin
        mid_left_q <= mid_left_q - 1'b1;
        mid_idx_q  <= mid_idx_q + 1'b1;
      end
    end
  end

  // frame starts at the output
  assign end_push = step && mid_hit;
  assign end_in   = '{stamp: count_q + step_count_t'(PASS_LAT), n_log2: mid_head.n_log2};

  pcp_fifo #(
    .data_t (marker_t),
    .DEPTH  (JOB_SLOTS)
  ) u_end_markers (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (end_push),
    .in_ready_o  (end_ready),
    .in_data_i   (end_in),
    .out_valid_o (end_valid),
    .out_ready_i (step && end_hit),
    .out_data_o  (end_head),
    .count_o     ()
  );

  assign end_hit = end_valid && (end_head.stamp == count_q);

  assign end_valid_word = end_hit || (end_left_q != '0);
  assign end_eof        = end_hit ? (frame_words(end_head.n_log2) == 16'd1) : (end_left_q == 16'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_left_q <= '0;
    end else if (step) begin
      if (end_hit) begin
        end_left_q <= frame_words(end_head.n_log2) - 1'b1;
      end else if (end_left_q != '0) begin
        end_left_q <= end_left_q - 1'b1;
      end
    end
  end

  // output words
  assign out_in = '{word: pass2_out, sof: end_hit, eof: end_eof};

  pcp_fifo #(
    .data_t (enc_xword_t),
    .DEPTH  (OUT_DEPTH)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (step && end_valid_word),
    .in_ready_o  (out_space),
    .in_data_i   (out_in),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_o),
    .count_o     ()
  );

  `PCP_ASSERT_HANDSHAKE(in_hs_a, in_valid_i, in_ready_o, in_i, clk_i, rst_ni)
  `PCP_ASSERT(mid_room_a, !mid_push || mid_ready, clk_i, rst_ni)
  `PCP_ASSERT(end_room_a, !end_push || end_ready, clk_i, rst_ni)
  `PCP_ASSERT(mid_frame_gap_a, !mid_hit || (mid_left_q == '0), clk_i, rst_ni)
  `PCP_ASSERT(end_frame_gap_a, !end_hit || (end_left_q == '0), clk_i, rst_ni)
  `PCP_ASSERT(frame_contiguous_a, !(step && !in_valid_i) || boundary_q, clk_i, rst_ni)
  `PCP_ASSERT(sof_at_boundary_a, !take || (in_i.sof == boundary_q), clk_i, rst_ni)
  `PCP_ASSERT(inflight_range_a, 32'(inflight_q) <= 2 * PASS_LAT + 2, clk_i, rst_ni)
  `PCP_ASSERT(out_needs_inflight_a, !(step && end_valid_word) || (inflight_q != '0), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(step_known_a, step, clk_i, rst_ni)

endmodule

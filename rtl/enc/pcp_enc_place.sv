`include "pcp_assert.svh"

// fifo fill levels are not needed here
/* verilator lint_off PINCONNECTEMPTY */

module pcp_enc_place
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic          dispatch_i,
  input  job_id_t       dispatch_id_i,

  output job_id_t       job_id_o,
  input  logic [3:0]    job_n_log2_i,
  input  logic [15:0]   job_k_i,

  input  logic          mask_valid_i,
  output logic          mask_ready_o,
  input  beat_t         mask_i,

  input  logic          piece_valid_i,
  output logic          piece_ready_o,
  input  enc_piece_t    piece_i,

  output logic          out_valid_o,
  input  logic          out_ready_i,
  output enc_uword_t    out_o,

  output enc_report_t   report_o
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned GSUM_W = $clog2(GROUP + 1);
  localparam int unsigned SUB_W = (WORDS_PER_BEAT > 1) ? $clog2(WORDS_PER_BEAT) : 1;

  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [3:0]  n_log2;
    logic [15:0] k;
    job_id_t     id;
  } frame_t;

  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [3:0]  n_log2;
    job_id_t     id;
  } word_tag_t;

  typedef logic [LANES-1:0][PREFIX_W-1:0] prefix_t;

  // word extraction
  logic                 id_valid;
  logic                 id_ready;
  logic                 id_pop;
  logic [15:0]          words;
  word_idx_t            word_q;
  logic [SUB_W-1:0]     sub_q;
  logic                 s0_fire;
  lane_word_t           s0_mask;
  lane_word_t           unused_lanes;
  frame_t               s0_frame;

  logic                 s1_valid_q;
  lane_word_t           s1_mask_q;
  frame_t               s1_frame_q;
  logic                 s1_ready;

  // clear-bit prefix counts
  logic [LANES-1:0][LOCAL_W-1:0] local_d;
  logic [GROUPS-1:0][GSUM_W-1:0] gsum_d;
  logic                 s2_valid_q;
  lane_word_t           s2_mask_q;
  frame_t               s2_frame_q;
  logic [LANES-1:0][LOCAL_W-1:0] s2_local_q;
  logic [GROUPS-1:0][GSUM_W-1:0] s2_gsum_q;
  logic                 s2_ready;

  prefix_t              prefix_d;
  logic [CLEAR_W-1:0]   clear_d;
  logic                 s3_valid_q;
  lane_word_t           s3_mask_q;
  frame_t               s3_frame_q;
  prefix_t              s3_prefix_q;
  logic [CLEAR_W-1:0]   s3_clear_q;
  logic                 s3_ready;

  // information bits
  lane_word_t           window;
  logic                 s3_fire;
  logic                 s4_valid_q;
  lane_word_t           s4_mask_q;
  word_tag_t            s4_tag_q;
  prefix_t              s4_prefix_q;
  lane_word_t           s4_window_q;
  logic                 s4_ready;

  lane_word_t           placed;
  logic                 out_valid_q;
  enc_uword_t           out_q;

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

  // s0: mask words out of the beats, lanes above N frozen
  assign words   = frame_words(job_n_log2_i);
  assign s0_fire = id_valid && mask_valid_i && s1_ready;

  always_comb begin
    unused_lanes = '0;
    for (int j = 0; j < LANES; j++) begin
      if (j >= (1 << job_n_log2_i)) begin
        unused_lanes[j] = 1'b1;
      end
    end
    s0_mask = mask_i[sub_q*LANES +: LANES] | unused_lanes;
    s0_frame.sof    = (word_q == '0);
    s0_frame.eof    = (16'(word_q) == words - 1'b1);
    s0_frame.n_log2 = job_n_log2_i;
    s0_frame.k      = job_k_i;
    s0_frame.id     = job_id_o;
  end

  assign mask_ready_o = s0_fire && (s0_frame.eof || (32'(sub_q) == WORDS_PER_BEAT - 1));
  assign id_pop       = s0_fire && s0_frame.eof;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      sub_q  <= '0;
    end else if (s0_fire) begin
      word_q <= s0_frame.eof ? '0 : word_q + 1'b1;
      sub_q  <= mask_ready_o ? '0 : sub_q + 1'b1;
    end
  end

  assign s1_ready = !s1_valid_q || s2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= s0_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_fire) begin
      s1_mask_q  <= s0_mask;
      s1_frame_q <= s0_frame;
    end
  end

  // s1: counts inside groups of eight lanes, a log-depth scan
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0][GSUM_W-1:0] scan;
      for (int i = 0; i < GROUP; i++) begin
        scan[i] = GSUM_W'(!s1_mask_q[g*GROUP+i]);
      end
      for (int d = 1; d < GROUP; d = d * 2) begin
        for (int i = GROUP - 1; i >= d; i--) begin
          scan[i] = scan[i] + scan[i-d];
        end
      end
      local_d[g*GROUP] = '0;
      for (int i = 1; i < GROUP; i++) begin
        local_d[g*GROUP+i] = LOCAL_W'(scan[i-1]);
      end
      gsum_d[g] = scan[GROUP-1];
    end
  end

  assign s2_ready = !s2_valid_q || s3_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_ready && s1_valid_q) begin
      s2_mask_q  <= s1_mask_q;
      s2_frame_q <= s1_frame_q;
      s2_local_q <= local_d;
      s2_gsum_q  <= gsum_d;
    end
  end

  // s2: group offsets by a log-depth scan, so prefix_d[j] counts the clear lanes below j
  always_comb begin
    logic [GROUPS-1:0][CLEAR_W-1:0] scan;
    for (int g = 0; g < GROUPS; g++) begin
      scan[g] = CLEAR_W'(s2_gsum_q[g]);
    end
    for (int d = 1; d < GROUPS; d = d * 2) begin
      for (int g = GROUPS - 1; g >= d; g--) begin
        scan[g] = scan[g] + scan[g-d];
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP; i++) begin
        prefix_d[g*GROUP+i] = PREFIX_W'(s2_local_q[g*GROUP+i]);
        if (g > 0) begin
          prefix_d[g*GROUP+i] = PREFIX_W'(scan[g-1]) + PREFIX_W'(s2_local_q[g*GROUP+i]);
        end
      end
    end
    clear_d = scan[GROUPS-1];
  end

  assign s3_ready = !s3_valid_q || s3_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (s3_ready) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_ready && s2_valid_q) begin
      s3_mask_q   <= s2_mask_q;
      s3_frame_q  <= s2_frame_q;
      s3_prefix_q <= prefix_d;
      s3_clear_q  <= clear_d;
    end
  end

  // s3: take this word's information bits from the stream
  pcp_enc_align u_align (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .word_valid_i  (s3_valid_q),
    .word_ready_i  (s4_ready),
    .word_fire_o   (s3_fire),
    .word_sof_i    (s3_frame_q.sof),
    .word_eof_i    (s3_frame_q.eof),
    .word_k_i      (s3_frame_q.k),
    .word_id_i     (s3_frame_q.id),
    .word_clear_i  (s3_clear_q),
    .window_o      (window),
    .piece_valid_i (piece_valid_i),
    .piece_ready_o (piece_ready_o),
    .piece_i       (piece_i),
    .report_o      (report_o)
  );

  assign s4_ready = !s4_valid_q || !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (s4_ready) begin
      s4_valid_q <= s3_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_fire) begin
      s4_mask_q   <= s3_mask_q;
      s4_tag_q    <= '{
          sof: s3_frame_q.sof,
          eof: s3_frame_q.eof,
          n_log2: s3_frame_q.n_log2,
          id: s3_frame_q.id
        };
      s4_prefix_q <= s3_prefix_q;
      s4_window_q <= window;
    end
  end

  // s4: expand, lane j takes stream bit prefix[j] when it is clear
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_word_t below;
      below     = s4_window_q & ~(lane_word_t'('1) << (j + 1));
      placed[j] = !s4_mask_q[j] && below[s4_prefix_q[j]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!out_valid_q || out_ready_i) begin
      out_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q && (!out_valid_q || out_ready_i)) begin
      out_q.word   <= placed;
      out_q.mask   <= s4_mask_q;
      out_q.sof    <= s4_tag_q.sof;
      out_q.eof    <= s4_tag_q.eof;
      out_q.n_log2 <= s4_tag_q.n_log2;
      out_q.id     <= s4_tag_q.id;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  `PCP_ASSERT(dispatch_room_a, !dispatch_i || id_ready, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(out_hs_a, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `PCP_ASSERT(n_range_a,
              !id_valid || (32'(job_n_log2_i) >= N_MIN_LOG2 && 32'(words) <= FRAME_WORDS), clk_i,
              rst_ni)
  `PCP_ASSERT(k_range_a, !id_valid || (job_k_i != '0 && 32'(job_k_i) <= (1 << job_n_log2_i)),
              clk_i, rst_ni)
  `PCP_ASSERT(prefix_bound_a, !s3_valid_q || (32'(s3_clear_q) <= LANES), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(mask_valid_known_a, mask_valid_i, clk_i, rst_ni)

endmodule

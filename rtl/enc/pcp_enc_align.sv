`include "pcp_assert.svh"

module pcp_enc_align
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  // one mask word with its clear-lane count
  input  logic                word_valid_i,
  input  logic                word_ready_i,
  output logic                word_fire_o,
  input  logic                word_sof_i,
  input  logic                word_eof_i,
  input  logic [15:0]         word_k_i,
  input  job_id_t             word_id_i,
  input  logic [CLEAR_W-1:0]  word_clear_i,
  output lane_word_t          window_o,

  input  logic                piece_valid_i,
  output logic                piece_ready_o,
  input  enc_piece_t          piece_i,

  output enc_report_t         report_o
);

  localparam int unsigned BUF_W = 2 * BEAT_W;
  localparam int unsigned COUNT_W = $clog2(BUF_W + 1);

  logic [BUF_W-1:0]    buf_q;
  logic [COUNT_W-1:0]  count_q;
  logic [15:0]         left_q;
  logic [15:0]         clear_sum_q;
  logic                drop_q;
  logic [15:0]         drop_left_q;

  logic [15:0]         left;
  logic [15:0]         clear_sum;
  logic [CLEAR_W-1:0]  take;
  logic [CLEAR_W-1:0]  drop;
  logic [CLEAR_W-1:0]  consume;
  logic [15:0]         surplus;
  logic                append;
  logic [BUF_W-1:0]    filled;
  enc_report_t         report_q;

  // a frame owns exactly K stream bits, and a word takes at most what is left of them
  assign left      = word_sof_i ? word_k_i : left_q;
  assign clear_sum = (word_sof_i ? 16'd0 : clear_sum_q) + 16'(word_clear_i);
  assign take      = (left < 16'(word_clear_i)) ? CLEAR_W'(left) : word_clear_i;
  assign surplus   = left - 16'(take);

  assign word_fire_o = word_valid_i && word_ready_i && !drop_q && (count_q >= COUNT_W'(take));
  assign window_o    = buf_q[LANES-1:0] & ~(lane_word_t'('1) << take);

  // bits a wrong mask left unused are dropped before the next frame
  always_comb begin
    drop = CLEAR_W'(LANES);
    if (drop_left_q < 16'(drop)) begin
      drop = CLEAR_W'(drop_left_q);
    end
    if (COUNT_W'(drop) > count_q) begin
      drop = CLEAR_W'(count_q);
    end
  end

  always_comb begin
    consume = '0;
    if (word_fire_o) begin
      consume = take;
    end else if (drop_q) begin
      consume = drop;
    end
  end

  // the piece goes above the bits held, and the word's bits leave from the bottom
  assign append        = piece_valid_i && (32'(count_q) + 32'(piece_i.bits) <= BUF_W);
  assign piece_ready_o = append;
  assign filled        = append ? (buf_q | (BUF_W'(piece_i.data) << count_q)) : buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q       <= '0;
      count_q     <= '0;
      left_q      <= '0;
      clear_sum_q <= '0;
      drop_q      <= 1'b0;
      drop_left_q <= '0;
    end else begin
      buf_q   <= filled >> consume;
      count_q <= count_q + (append ? COUNT_W'(piece_i.bits) : '0) - COUNT_W'(consume);
      if (word_fire_o) begin
        left_q      <= surplus;
        clear_sum_q <= clear_sum;
        if (word_eof_i && surplus != '0) begin
          drop_q      <= 1'b1;
          drop_left_q <= surplus;
        end
      end else if (drop_q) begin
        drop_left_q <= drop_left_q - 16'(drop);
        if (drop_left_q == 16'(drop)) begin
          drop_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q.valid  <= word_fire_o && word_eof_i && (clear_sum != word_k_i);
      report_q.id     <= word_id_i;
      report_q.status <= ST_INVALID;
    end
  end

  assign report_o = report_q;

  `PCP_ASSERT(count_range_a, 32'(count_q) <= BUF_W, clk_i, rst_ni)
  `PCP_ASSERT(consume_held_a, 32'(consume) <= 32'(count_q), clk_i, rst_ni)
  `PCP_ASSERT(buffer_clean_a, (buf_q & ({BUF_W{1'b1}} << count_q)) == '0, clk_i, rst_ni)
  `PCP_ASSERT(piece_bits_range_a, !piece_valid_i || (32'(piece_i.bits) <= BEAT_W), clk_i, rst_ni)
  `PCP_ASSERT(piece_clean_a,
              !piece_valid_i || ((piece_i.data & ({BEAT_W{1'b1}} << piece_i.bits)) == '0), clk_i,
              rst_ni)
  `PCP_ASSERT(drop_progress_a, !drop_q || (drop_left_q != '0), clk_i, rst_ni)
  `PCP_ASSERT(take_bound_a, !word_valid_i || (32'(take) <= LANES), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(piece_valid_known_a, piece_valid_i, clk_i, rst_ni)

endmodule

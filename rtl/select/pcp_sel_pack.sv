`include "pcp_assert.svh"

module pcp_sel_pack
  import pcp_pkg::*;
#(
  localparam int unsigned CNT_W = LANES_LOG2 + 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // payload length of the job or pass about to start, taken at clear
  input  logic               clear_i,
  input  logic [15:0]        payload_len_i,

  // information bits of one word, low end first
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  logic [LANES-1:0]   in_bits_i,
  input  logic [CNT_W-1:0]   in_count_i,
  input  logic               in_end_i,

  // emit the partial last word
  input  logic               tail_i,
  output logic               empty_o,

  // payload words, out_bits_o valid bits in the low end
  output logic               out_valid_o,
  input  logic               out_ready_i,
  output logic [LANES-1:0]   out_word_o,
  output logic [CNT_W-1:0]   out_bits_o,
  output logic               out_end_o,

  // the last CRC_MAX information bits, the newest in the top bit, and those of the frame that
  // ends with the output word
  output logic [CRC_MAX-1:0] window_o,
  output logic [CRC_MAX-1:0] out_window_o
);

  logic [15:0]            left_q;
  logic [15:0]            payload_len_q;
  logic                   owe_q;
  logic                   out_end_q;
  logic [CRC_MAX-1:0]     out_window_q;
  logic [CRC_MAX-1:0]     window_d;
  logic                   spill;
  logic                   owe_emit;
  logic [2*LANES-1:0]     acc_q;
  logic [LANES_LOG2-1:0]  fill_q;
  logic                   out_valid_q;
  logic [LANES-1:0]       out_word_q;
  logic [CNT_W-1:0]       out_bits_q;
  logic [CRC_MAX-1:0]     window_q;

  logic                   accept;
  logic [CNT_W-1:0]       pay_cnt;
  logic [LANES-1:0]       pay_bits;
  logic [2*LANES-1:0]     sum;
  logic [CNT_W:0]         fill_new;
  logic                   full_word;
  logic                   tail_emit;

  // a frame's last word that overflows a full word leaves its remainder owed for the next cycle
  assign in_ready_o = (!out_valid_q || out_ready_i) && !owe_q;
  assign accept     = in_valid_i && in_ready_o;
  assign tail_emit  = tail_i && !in_valid_i && in_ready_o && (fill_q != '0);
  assign owe_emit   = owe_q && (!out_valid_q || out_ready_i);
  assign window_d   = CRC_MAX'({in_bits_i, window_q} >> in_count_i);

  // payload bits of this word
  // The input bits from in_count_i up are clear, so the mask and the full-word test take the
  // remaining length and the input count apart. This keeps their compare off the fifo read path.
  assign pay_cnt = (left_q < 16'(in_count_i)) ? CNT_W'(left_q) : in_count_i;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      pay_bits[x] = in_bits_i[x] && (16'(x) < left_q);
    end
  end

  assign sum       = acc_q | ((2*LANES)'(pay_bits) << fill_q);
  assign fill_new  = (CNT_W + 1)'(fill_q) + (CNT_W + 1)'(pay_cnt);
  assign full_word = ((CNT_W + 1)'(fill_q) + (CNT_W + 1)'(in_count_i) >= (CNT_W + 1)'(LANES)) &&
                     (17'(fill_q) + 17'(left_q) >= 17'(LANES));
  assign spill     = full_word && (fill_new != (CNT_W + 1)'(LANES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q        <= '0;
      payload_len_q <= '0;
      acc_q         <= '0;
      fill_q        <= '0;
      out_valid_q   <= 1'b0;
      out_end_q     <= 1'b0;
      owe_q         <= 1'b0;
      window_q      <= '0;
    end else if (clear_i) begin
      left_q        <= payload_len_i;
      payload_len_q <= payload_len_i;
      acc_q         <= '0;
      fill_q        <= '0;
      out_valid_q   <= 1'b0;
      out_end_q     <= 1'b0;
      owe_q         <= 1'b0;
      window_q      <= '0;
    end else begin
      if (out_valid_q && out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (accept) begin
        left_q   <= in_end_i ? payload_len_q : left_q - 16'(pay_cnt);
        window_q <= window_d;
        if (full_word) begin
          out_valid_q <= 1'b1;
          out_end_q   <= in_end_i && !spill;
          owe_q       <= in_end_i && spill;
          acc_q       <= sum >> LANES;
          fill_q      <= LANES_LOG2'(fill_new - (CNT_W + 1)'(LANES));
        end else if (in_end_i) begin
          out_valid_q <= 1'b1;
          out_end_q   <= 1'b1;
          acc_q       <= '0;
          fill_q      <= '0;
        end else begin
          acc_q  <= sum;
          fill_q <= LANES_LOG2'(fill_new);
        end
      end else if (tail_emit || owe_emit) begin
        out_valid_q <= 1'b1;
        out_end_q   <= owe_q;
        owe_q       <= 1'b0;
        acc_q       <= '0;
        fill_q      <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && (full_word || in_end_i)) begin
      out_word_q   <= sum[LANES-1:0];
      out_bits_q   <= full_word ? CNT_W'(LANES) : CNT_W'(fill_new);
      out_window_q <= window_d;
    end else if (tail_emit || owe_emit) begin
      out_word_q   <= acc_q[LANES-1:0];
      out_bits_q   <= CNT_W'(fill_q);
      out_window_q <= window_q;
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_word_o   = out_word_q;
  assign out_bits_o   = out_bits_q;
  assign out_end_o    = out_end_q;
  assign out_window_o = out_window_q;
  assign empty_o      = (fill_q == '0) && !out_valid_q && !owe_q;
  assign window_o     = window_q;

  `PCP_ASSERT(in_ready_a, !in_valid_i || in_ready_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(out_hs_a, out_valid_o && !clear_i, out_ready_i, {out_word_o, out_bits_o},
                        clk_i, rst_ni)
  `PCP_ASSERT(acc_clean_a, (acc_q >> fill_q) == '0, clk_i, rst_ni)
  `PCP_ASSERT(count_range_a, !in_valid_i || in_count_i <= CNT_W'(LANES), clk_i, rst_ni)
  `PCP_ASSERT(bits_above_count_clear_a, !in_valid_i || (in_bits_i >> in_count_i) == '0, clk_i,
              rst_ni)
  `PCP_ASSERT(out_bits_clean_a, !out_valid_o || (out_word_o >> out_bits_o) == '0, clk_i, rst_ni)
  `PCP_ASSERT(owe_holds_rest_a, !owe_q || fill_q != '0, clk_i, rst_ni)
  `PCP_COVER(frame_spill_c, accept && in_end_i && spill, clk_i, rst_ni)
  `PCP_COVER(frame_end_empty_c, accept && in_end_i && !full_word && fill_new == '0, clk_i, rst_ni)

endmodule

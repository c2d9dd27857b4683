`include "pcp_assert.svh"

module pcp_enc_stage
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
#(
  parameter int unsigned SPAN_LOG2 = 1,
  localparam int unsigned COUNT_W = (SPAN_LOG2 > 0) ? SPAN_LOG2 : 1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         step_i,
  input  logic [COUNT_W-1:0] count_i,
  input  lane_word_t   word_i,
  input  logic         en_i,
  output lane_word_t   word_o
);

  localparam int unsigned SPAN = 1 << SPAN_LOG2;

  lane_word_t held;

  // the word SPAN steps back, into which a word with this stage's index bit set folds
  if (SPAN_LOG2 == 0) begin : g_reg
    lane_word_t held_q;
    logic       unused_count;

    assign unused_count = ^count_i;

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        held_q <= word_i;
      end
    end

    assign held = held_q;
  end else begin : g_ram
    logic [SPAN_LOG2-1:0] next_count;

    assign next_count = count_i + 1'b1;

    // unregistered read, so the data stays aligned to steps across stalls
    pcp_ram_1r1w #(
      .DEPTH   (SPAN),
      .WIDTH   (LANES),
      .OUT_REG (1'b0)
    ) u_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (step_i),
      .wr_addr_i (count_i),
      .wr_data_i (word_i),
      .rd_en_i   (step_i),
      .rd_addr_i (next_count),
      .rd_data_o (held)
    );
  end

  assign word_o = held ^ (en_i ? word_i : '0);

  `PCP_ASSERT_KNOWN(step_known_a, step_i, clk_i, rst_ni)
  `PCP_ASSERT(en_known_a, !step_i || !$isunknown(en_i), clk_i, rst_ni)

endmodule

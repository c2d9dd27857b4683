`include "pcp_assert.svh"

module pcp_enc_pass
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                step_i,
  input  logic [SPAN_W-1:0]   count_i,
  input  enc_slot_t           slot_i,
  input  lane_word_t          word_i,
  output enc_slot_t           slot_o,
  output lane_word_t          word_o
);

  lane_word_t inword;
  enc_slot_t  head_slot_q;
  lane_word_t head_word_q;
  enc_slot_t  slot [XSTAGES+1];
  lane_word_t word [XSTAGES+1];

  // stages inside the word
  always_comb begin
    inword = word_i;
    for (int s = 0; s < LANES_LOG2; s++) begin
      for (int j = 0; j < LANES; j++) begin
        if (((j >> s) & 1) == 0) begin
          inword[j] = inword[j] ^ inword[j+(1<<s)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q <= '0;
    end else if (step_i) begin
      head_slot_q <= slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      head_word_q <= inword;
    end
  end

  assign slot[0] = head_slot_q;
  assign word[0] = head_word_q;

  // stages across words, a register after every XGROUP of them
  for (genvar t = 0; t < XSTAGES; t++) begin : g_stage
    localparam int unsigned COUNT_W = (t > 0) ? t : 1;

    enc_slot_t  folded_slot;
    lane_word_t folded_word;

    pcp_enc_stage #(
      .SPAN_LOG2(t)
    ) u_stage (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .step_i  (step_i),
      .count_i (count_i[COUNT_W-1:0]),
      .slot_i  (slot[t]),
      .word_i  (word[t]),
      .slot_o  (folded_slot),
      .word_o  (folded_word)
    );

    if ((t + 1) % XGROUP == 0 || t == XSTAGES - 1) begin : g_reg
      enc_slot_t  slot_q;
      lane_word_t word_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_q <= '0;
        end else if (step_i) begin
          slot_q <= folded_slot;
        end
      end

      always_ff @(posedge clk_i) begin
        if (step_i) begin
          word_q <= folded_word;
        end
      end

      assign slot[t+1] = slot_q;
      assign word[t+1] = word_q;
    end else begin : g_wire
      assign slot[t+1] = folded_slot;
      assign word[t+1] = folded_word;
    end
  end

  assign slot_o = slot[XSTAGES];
  assign word_o = word[XSTAGES];

  `PCP_ASSERT_KNOWN(step_known_a, step_i, clk_i, rst_ni)
  `PCP_ASSERT(frame_fits_a, !(step_i && slot_i.valid) || (32'(slot_i.words_log2) <= XSTAGES),
              clk_i, rst_ni)

endmodule

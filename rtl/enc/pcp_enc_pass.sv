`include "pcp_assert.svh"

module pcp_enc_pass
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                step_i,
  input  logic [SPAN_W-1:0]   count_i,
  input  lane_word_t          word_i,
  input  logic [XSTAGES-1:0]  en_i,
  output lane_word_t          word_o
);

  lane_word_t inword;
  lane_word_t head_q;
  lane_word_t node [XSTAGES+1];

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

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      head_q <= inword;
    end
  end

  assign node[0] = head_q;

  // stages across words, a register after every XGROUP of them
  for (genvar t = 0; t < XSTAGES; t++) begin : g_stage
    localparam int unsigned OFFSET  = 1 + (1 << t) - 1 + t / XGROUP;
    localparam int unsigned COUNT_W = (t > 0) ? t : 1;

    logic [OFFSET-1:0] en_q;
    lane_word_t        folded;

    // the enable travels beside the word to this stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q <= '0;
      end else if (step_i) begin
        en_q <= OFFSET'({en_q, en_i[t]});
      end
    end

    pcp_enc_stage #(
      .SPAN_LOG2 (t)
    ) u_stage (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .step_i  (step_i),
      .count_i (count_i[COUNT_W-1:0]),
      .word_i  (node[t]),
      .en_i    (en_q[OFFSET-1]),
      .word_o  (folded)
    );

    if ((t + 1) % XGROUP == 0 || t == XSTAGES - 1) begin : g_reg
      lane_word_t folded_q;

      always_ff @(posedge clk_i) begin
        if (step_i) begin
          folded_q <= folded;
        end
      end

      assign node[t+1] = folded_q;
    end else begin : g_wire
      assign node[t+1] = folded;
    end
  end

  assign word_o = node[XSTAGES];

  if (1 + FRAME_WORDS - 1 + (XSTAGES + XGROUP - 1) / XGROUP != PASS_LAT) begin : g_latency_check
    $error("pcp_enc_pass: latency does not match PASS_LAT");
  end

  `PCP_ASSERT_KNOWN(step_known_a, step_i, clk_i, rst_ni)

endmodule

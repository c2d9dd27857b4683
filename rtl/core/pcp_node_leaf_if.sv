`include "pcp_assert.svh"

module pcp_node_leaf_if
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  // each unit reads only the beat fields that concern it
  // verilator lint_off UNUSEDSIGNAL
  input  beat_ctl_t beat_c3_i,
  // verilator lint_on UNUSEDSIGNAL
  input  llr_vec_t  opnd_a_i,
  input  llr_vec_t  opnd_b_i,

  output bwr_t      bwr_o
);

  logic [LANES-1:0] left;
  logic [LANES-1:0] frame_lanes;

  // The information bit is the hard decision of f, the frozen bit is zero. That decision is the
  // xor of the operand signs, except that f is zero (a positive decision) when either is zero.
  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      left[j]        = (opnd_a_i[j][ALPHA_W-1] ^ opnd_b_i[j][ALPHA_W-1]) && opnd_a_i[j] != '0
                       && opnd_b_i[j] != '0;
      frame_lanes[j] = beat_c3_i.pack ? (j <= 32'(beat_c3_i.span)) : (j == 0);
    end
  end

  always_comb begin
    bwr_o         = '0;
    bwr_o.pack    = beat_c3_i.pack;
    bwr_o.path    = beat_c3_i.path;
    bwr_o.span    = beat_c3_i.span;
    bwr_o.valid_l = beat_c3_i.valid && (beat_c3_i.op == OP_LEAF_IF);
    bwr_o.stage   = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      bwr_o.data_l[j] = frame_lanes[j] && left[j];
    end
  end

  `PCP_ASSERT(leaf_if_stage_a, !bwr_o.valid_l || beat_c3_i.stage == stage_t'(1), clk_i, rst_ni)
  `PCP_ASSERT(leaf_if_span_a, !bwr_o.valid_l || !beat_c3_i.pack || 32'(beat_c3_i.span) < LANES,
              clk_i, rst_ni)
  `PCP_COVER(leaf_if_packed_c, bwr_o.valid_l && beat_c3_i.pack, clk_i, rst_ni)

endmodule

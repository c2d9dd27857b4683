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
  input  llr_t      opnd_a_i,
  input  llr_t      opnd_b_i,

  output bwr_t      bwr_o
);

  llr_t left;

  // the information bit is the hard decision of f, the frozen bit is zero
  assign left = f_llr(opnd_a_i, opnd_b_i);

  always_comb begin
    bwr_o           = '0;
    bwr_o.valid_l   = beat_c3_i.valid && (beat_c3_i.op == OP_LEAF_IF);
    bwr_o.stage     = '0;
    bwr_o.data_l[0] = left[ALPHA_W-1];
  end

  `PCP_ASSERT(leaf_if_stage_a, !bwr_o.valid_l || beat_c3_i.stage == stage_t'(1), clk_i, rst_ni)

endmodule

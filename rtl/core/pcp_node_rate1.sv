`include "pcp_assert.svh"

module pcp_node_rate1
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

  // hard decisions of rate-1 and SPC nodes, stored as the two halves of one stage
  always_comb begin
    bwr_o         = '0;
    bwr_o.pack    = beat_c3_i.pack;
    bwr_o.path    = beat_c3_i.path;
    bwr_o.span    = beat_c3_i.span;
    bwr_o.valid_l = beat_c3_i.valid && (beat_c3_i.op inside {OP_RATE1, OP_SPC});
    bwr_o.valid_r = bwr_o.valid_l;
    bwr_o.stage   = beat_c3_i.stage - 1'b1;
    bwr_o.word    = beat_c3_i.word;
    for (int unsigned j = 0; j < LANES; j++) begin
      bwr_o.data_r[j] = opnd_b_i[j][ALPHA_W-1];
      bwr_o.data_l[j] = opnd_a_i[j][ALPHA_W-1] ^ opnd_b_i[j][ALPHA_W-1];
    end
  end

  `PCP_ASSERT(rate1_stage_a, !bwr_o.valid_l || beat_c3_i.stage != '0, clk_i, rst_ni)
  `PCP_ASSERT(
    rate1_packed_beat_a,
    !(bwr_o.valid_l && beat_c3_i.pack) || (beat_c3_i.stage <= stage_t'(LANES_LOG2) && beat_c3_i.word == '0 && 32'(beat_c3_i.span) < (2 * LANES) >> beat_c3_i.stage && 32'(beat_c3_i.path) + 32'(beat_c3_i.span) < L_MAX),
    clk_i, rst_ni)
  `PCP_ASSERT(rate1_unpacked_span_a, !(bwr_o.valid_l && !beat_c3_i.pack) || beat_c3_i.span == '0,
              clk_i, rst_ni)

  for (genvar m = 1; m <= LANES_LOG2; m++) begin : g_cover_stage
    `PCP_COVER(
      rate1_packed_stage_c,
      bwr_o.valid_l && beat_c3_i.op == OP_RATE1 && beat_c3_i.pack && beat_c3_i.stage == stage_t'(m),
      clk_i, rst_ni)
  end

endmodule

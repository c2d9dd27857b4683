`include "pcp_assert.svh"

module pcp_node_repspc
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

  // partial sums of the node in c4
  output bwr_t      bwr_o
);

  localparam int unsigned HALF = 4;
  localparam int unsigned REP_W = ALPHA_W + 2;

  logic                     valid_q;
  logic                     pack_q;
  path_t                    path_q;
  path_t                    span_q;
  logic                     rep_q;
  logic signed [REP_W-1:0]  rep_sum;
  llr_t                     right_zero [HALF];
  llr_t                     right_one [HALF];
  logic [HALF-1:0]          hard_zero_q;
  logic [HALF-1:0]          hard_one_q;
  logic [ALPHA_W-1:0]       mag_zero_q [HALF];
  logic [ALPHA_W-1:0]       mag_one_q [HALF];
  logic [HALF-1:0]          hard;
  logic [HALF-1:0]          spc;
  logic [ALPHA_W-1:0]       mag [HALF];
  logic [1:0]               weak_low;
  logic [1:0]               weak_high;
  logic [1:0]               weakest;

  // c3: repetition decision of the left half
  always_comb begin
    rep_sum = '0;
    for (int unsigned i = 0; i < HALF; i++) begin
      rep_sum = rep_sum + REP_W'(f_llr(opnd_a_i[i], opnd_b_i[i]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= beat_c3_i.valid && beat_c3_i.op == OP_REPSPC;
    end
  end

  // right half for either decision, so that c4 only selects
  always_comb begin
    for (int unsigned i = 0; i < HALF; i++) begin
      right_zero[i] = g_llr(opnd_a_i[i], opnd_b_i[i], 1'b0);
      right_one[i]  = g_llr(opnd_a_i[i], opnd_b_i[i], 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    pack_q <= beat_c3_i.pack;
    path_q <= beat_c3_i.path;
    span_q <= beat_c3_i.span;
    rep_q  <= rep_sum[REP_W-1];
    for (int unsigned i = 0; i < HALF; i++) begin
      hard_zero_q[i] <= right_zero[i][ALPHA_W-1];
      hard_one_q[i]  <= right_one[i][ALPHA_W-1];
      mag_zero_q[i]  <= right_zero[i][ALPHA_W-1] ? ALPHA_W'(-right_zero[i])
                                                 : ALPHA_W'(right_zero[i]);
      mag_one_q[i]   <= right_one[i][ALPHA_W-1] ? ALPHA_W'(-right_one[i])
                                                : ALPHA_W'(right_one[i]);
    end
  end

  // c4: single parity check of the right half
  always_comb begin
    hard = rep_q ? hard_one_q : hard_zero_q;
    for (int unsigned i = 0; i < HALF; i++) begin
      mag[i] = rep_q ? mag_one_q[i] : mag_zero_q[i];
    end
    weak_low  = (mag[1] < mag[0]) ? 2'd1 : 2'd0;
    weak_high = (mag[3] < mag[2]) ? 2'd3 : 2'd2;
    weakest   = (mag[weak_high] < mag[weak_low]) ? weak_high : weak_low;
    spc = hard;
    if (^hard) begin
      spc[weakest] = ~spc[weakest];
    end
  end

  always_comb begin
    bwr_o         = '0;
    bwr_o.pack    = pack_q;
    bwr_o.path    = path_q;
    bwr_o.span    = span_q;
    bwr_o.valid_l = valid_q;
    bwr_o.valid_r = valid_q;
    bwr_o.stage   = stage_t'(2);
    bwr_o.data_l  = LANES'({HALF{rep_q}});
    bwr_o.data_r  = LANES'(spc);
  end

  `PCP_ASSERT(repspc_stage_a,
              !(beat_c3_i.valid && beat_c3_i.op == OP_REPSPC) || beat_c3_i.stage == stage_t'(3),
              clk_i, rst_ni)

endmodule

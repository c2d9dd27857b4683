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

  // every group of four lanes decodes one frame of a packed beat
  localparam int unsigned HALF = 4;
  localparam int unsigned GROUPS = LANES / HALF;
  localparam int unsigned REP_W = ALPHA_W + 2;

  logic                    valid_q;
  logic                    pack_q;
  path_t                   path_q;
  path_t                   span_q;
  logic [GROUPS-1:0]       rep_q;
  logic [LANES-1:0]        hard_zero_q;
  logic [LANES-1:0]        hard_one_q;
  logic [ALPHA_W-1:0]      mag_zero_q [LANES];
  logic [ALPHA_W-1:0]      mag_one_q [LANES];
  logic signed [REP_W-1:0] rep_sum [GROUPS];
  llr_vec_t                right_zero;
  llr_vec_t                right_one;

  // c3: repetition decision of each left half
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      rep_sum[g] = '0;
      for (int unsigned i = 0; i < HALF; i++) begin
        rep_sum[g] = rep_sum[g] + REP_W'(f_llr(opnd_a_i[HALF*g+i], opnd_b_i[HALF*g+i]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= beat_c3_i.valid && beat_c3_i.op == OP_REPSPC;
    end
  end

  // right halves for either decision, so that c4 only selects
  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      right_zero[j] = g_llr(opnd_a_i[j], opnd_b_i[j], 1'b0);
      right_one[j]  = g_llr(opnd_a_i[j], opnd_b_i[j], 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    pack_q <= beat_c3_i.pack;
    path_q <= beat_c3_i.path;
    span_q <= beat_c3_i.span;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      rep_q[g] <= rep_sum[g][REP_W-1];
    end
    for (int unsigned j = 0; j < LANES; j++) begin
      hard_zero_q[j] <= right_zero[j][ALPHA_W-1];
      hard_one_q[j]  <= right_one[j][ALPHA_W-1];
      mag_zero_q[j]  <= right_zero[j][ALPHA_W-1] ? ALPHA_W'(-right_zero[j])
                                                 : ALPHA_W'(right_zero[j]);
      mag_one_q[j]   <= right_one[j][ALPHA_W-1] ? ALPHA_W'(-right_one[j])
                                                : ALPHA_W'(right_one[j]);
    end
  end

  // c4: single parity check of each right half under either decision, then the select
  logic [HALF-1:0]   spc [GROUPS];
  logic [GROUPS-1:0] group_on;
  logic [GROUPS-1:0] group_odd;

  function automatic logic [HALF-1:0] parity_check(input logic [HALF-1:0] hard,
                                                   input logic [HALF-1:0][ALPHA_W-1:0] mag);
    logic [1:0]      weak_low;
    logic [1:0]      weak_high;
    logic [1:0]      weakest;
    logic [HALF-1:0] bits;

    weak_low  = (mag[1] < mag[0]) ? 2'd1 : 2'd0;
    weak_high = (mag[3] < mag[2]) ? 2'd3 : 2'd2;
    weakest   = (mag[weak_high] < mag[weak_low]) ? weak_high : weak_low;
    bits      = hard;
    if (^hard) begin
      bits[weakest] = ~bits[weakest];
    end
    return bits;
  endfunction

  always_comb begin
    logic [HALF-1:0]              hard_zero;
    logic [HALF-1:0]              hard_one;
    logic [HALF-1:0][ALPHA_W-1:0] mag_zero;
    logic [HALF-1:0][ALPHA_W-1:0] mag_one;

    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned i = 0; i < HALF; i++) begin
        hard_zero[i] = hard_zero_q[HALF*g+i];
        hard_one[i]  = hard_one_q[HALF*g+i];
        mag_zero[i]  = mag_zero_q[HALF*g+i];
        mag_one[i]   = mag_one_q[HALF*g+i];
      end
      spc[g]       = rep_q[g] ? parity_check(hard_one, mag_one) : parity_check(hard_zero, mag_zero);
      group_odd[g] = rep_q[g] ? ^hard_one : ^hard_zero;
      group_on[g]  = 32'(g) <= (pack_q ? 32'(span_q) : 0);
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
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned i = 0; i < HALF; i++) begin
        bwr_o.data_l[HALF*g+i] = group_on[g] && rep_q[g];
        bwr_o.data_r[HALF*g+i] = group_on[g] && spc[g][i];
      end
    end
  end

`ifdef PCP_ASSERTIONS_ON
  // reference of each frame of a beat over its own four lanes, one beat behind
  logic [LANES-1:0] ref_left;
  logic [LANES-1:0] ref_right;
  logic [LANES-1:0] ref_left_q;
  logic [LANES-1:0] ref_right_q;
  logic [LANES-1:0] checked_lanes;
  logic             packed_beat;
  logic             parity_mixed;

  always_comb begin
    int                    sum;
    logic                  rep;
    logic                  odd;
    logic [LANES_LOG2-1:0] weakest;
    llr_t                  right;
    logic [MAG_W-1:0]      mag;
    logic [MAG_W-1:0]      weakest_mag;

    for (int unsigned g = 0; g < GROUPS; g++) begin
      sum = 0;
      for (int unsigned j = HALF * g; j < HALF * (g + 1); j++) begin
        sum = sum + int'(f_llr(opnd_a_i[j], opnd_b_i[j]));
      end
      rep         = sum < 0;
      odd         = 1'b0;
      weakest     = LANES_LOG2'(HALF * g);
      weakest_mag = '1;
      for (int unsigned j = HALF * g; j < HALF * (g + 1); j++) begin
        right        = g_llr(opnd_a_i[j], opnd_b_i[j], rep);
        mag          = MAG_W'(right[ALPHA_W-1] ? -right : right);
        ref_left[j]  = rep;
        ref_right[j] = right[ALPHA_W-1];
        odd          = odd ^ right[ALPHA_W-1];
        if (mag < weakest_mag) begin
          weakest     = LANES_LOG2'(j);
          weakest_mag = mag;
        end
      end
      if (odd) begin
        ref_right[weakest] = !ref_right[weakest];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ref_left_q  <= ref_left;
    ref_right_q <= ref_right;
  end

  always_comb begin
    parity_mixed = 1'b0;
    for (int unsigned j = 0; j < LANES; j++) begin
      checked_lanes[j] = group_on[j/HALF];
    end
    for (int unsigned g = 0; g + 1 < GROUPS; g++) begin
      if (group_on[g+1] && group_odd[g] != group_odd[g+1]) begin
        parity_mixed = 1'b1;
      end
    end
  end

  assign packed_beat = beat_c3_i.valid && beat_c3_i.op == OP_REPSPC && beat_c3_i.pack;

  `PCP_ASSERT(
    repspc_groups_a,
    !valid_q || ((bwr_o.data_l ^ ref_left_q) & checked_lanes) == '0 && ((bwr_o.data_r ^ ref_right_q) & checked_lanes) == '0,
    clk_i, rst_ni)
  `PCP_ASSERT(repspc_lanes_in_span_a,
              !valid_q || ((bwr_o.data_l | bwr_o.data_r) & ~checked_lanes) == '0, clk_i, rst_ni)
  `PCP_COVER(repspc_packed_c, packed_beat, clk_i, rst_ni)
  `PCP_COVER(repspc_packed_full_c, packed_beat && 32'(beat_c3_i.span) == GROUPS - 1, clk_i, rst_ni)
  `PCP_COVER(repspc_parity_mixed_c, valid_q && pack_q && parity_mixed, clk_i, rst_ni)
`endif

  `PCP_ASSERT(repspc_stage_a,
              !(beat_c3_i.valid && beat_c3_i.op == OP_REPSPC) || beat_c3_i.stage == stage_t'(3),
              clk_i, rst_ni)
  `PCP_ASSERT(
    repspc_packed_beat_a,
    !(beat_c3_i.valid && beat_c3_i.op == OP_REPSPC && beat_c3_i.pack) || (32'(beat_c3_i.span) < GROUPS && 32'(beat_c3_i.path) + 32'(beat_c3_i.span) < L_MAX),
    clk_i, rst_ni)
  `PCP_ASSERT(repspc_unpacked_span_a, !(valid_q && !pack_q) || span_q == '0, clk_i, rst_ni)

endmodule

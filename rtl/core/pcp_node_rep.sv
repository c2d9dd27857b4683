`include "pcp_assert.svh"

module pcp_node_rep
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

  // decision of the last REP node of each slot, valid from c8 of its last beat
  output rep_tab_t  sign_o
);

  // Lane j of both halves is summed first, so that level u of the tree holds the sums of
  // aligned groups of 2^u lanes. A packed beat of stage m takes its frames from level m - 1.
  localparam int unsigned LL = LANES_LOG2;
  localparam int unsigned W0 = ALPHA_W + 1;
  localparam int unsigned R0 = LANES;
  localparam int unsigned R1 = LANES / 2;
  localparam int unsigned R2 = LANES / 4;
  localparam int unsigned R3 = (LANES >= 8) ? LANES / 8 : 1;
  localparam int unsigned R4 = (LANES >= 16) ? LANES / 16 : 1;
  localparam int unsigned R5 = (LANES >= 32) ? LANES / 32 : 1;
  localparam int unsigned GROUPS = (LANES < L_MAX) ? LANES : L_MAX;

  if (LANES < 4 || LANES > 64) begin : g_lanes_check
    $error("pcp_node_rep needs 4 to 64 lanes");
  end

  typedef struct packed {
    logic   valid;
    logic   first;
    logic   last;
    logic   pack;
    stage_t stage;
    path_t  path;
    path_t  span;
  } tag_t;

  tag_t tag_q [4];

  logic signed [W0-1:0]   lvl0 [R0];
  logic signed [W0+0:0]   lvl1 [R1];
  logic signed [W0+1:0]   lvl2 [R2];
  logic signed [W0+2:0]   lvl3 [R3];
  logic signed [W0+3:0]   lvl4 [R4];
  logic signed [W0+4:0]   lvl5 [R5];
  logic signed [W0+5:0]   lvl6;
  logic signed [W0-1:0]   lvl0_q [R0];
  logic signed [W0+1:0]   lvl2_q [R2];
  logic signed [W0+3:0]   lvl4_q [R4];
  logic signed [W0+5:0]   lvl6_q;
  logic [LANES-1:0]       group_sign_c4;
  logic [LANES-1:0]       group_sign_c5;
  logic [LANES-1:0]       group_sign_c6;
  logic [LANES-1:0]       group_sign_c4_q;
  logic [LANES-1:0]       group_sign_c5_q;
  logic [LANES-1:0]       group_sign_c6_q;
  logic [LANES-1:0]       lanes;
  stage_t                 level_c4;
  stage_t                 level_c5;
  stage_t                 level_c6;

  // c3: lanes of an unpacked node, and the pair of each lane
  assign lanes = beat_c3_i.pack ? '1 : half_lanes(beat_c3_i.stage);

  always_comb begin
    for (int unsigned j = 0; j < R0; j++) begin
      lvl0[j] = lanes[j] ? W0'(opnd_a_i[j]) + W0'(opnd_b_i[j]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < 4; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[0] <= '{
        valid: beat_c3_i.valid && beat_c3_i.op == OP_REP,
        first: beat_c3_i.first,
        last: beat_c3_i.last,
        pack: beat_c3_i.pack,
        stage: beat_c3_i.stage,
        path: beat_c3_i.path,
        span: beat_c3_i.span
      };
      for (int unsigned k = 1; k < 4; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // c4: levels 1 and 2
  assign level_c4 = tag_q[0].stage - 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < R1; i++) begin
      lvl1[i] = (W0 + 1)'(lvl0_q[2*i]) + (W0 + 1)'(lvl0_q[2*i+1]);
    end
    for (int unsigned i = 0; i < R2; i++) begin
      lvl2[i] = (W0 + 2)'(lvl1[2*i]) + (W0 + 2)'(lvl1[2*i+1]);
    end

    group_sign_c4 = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (level_c4 == stage_t'(0)) begin
        group_sign_c4[k] = lvl0_q[k][W0-1];
      end
      if (level_c4 == stage_t'(1) && k < R1) begin
        group_sign_c4[k] = lvl1[k][W0];
      end
      if (level_c4 == stage_t'(2) && k < R2) begin
        group_sign_c4[k] = lvl2[k][W0+1];
      end
    end
  end

  // c5: levels 3 and 4
  assign level_c5 = tag_q[1].stage - 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < R3; i++) begin
      lvl3[i] = (2 * i + 1 < R2) ? (W0 + 3)'(lvl2_q[2*i]) + (W0 + 3)'(lvl2_q[2*i+1])
                                 : (W0 + 3)'(lvl2_q[2*i]);
    end
    for (int unsigned i = 0; i < R4; i++) begin
      lvl4[i] = (2 * i + 1 < R3) ? (W0 + 4)'(lvl3[2*i]) + (W0 + 4)'(lvl3[2*i+1])
                                 : (W0 + 4)'(lvl3[2*i]);
    end

    group_sign_c5 = group_sign_c4_q;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (level_c5 == stage_t'(3) && k < R3) begin
        group_sign_c5[k] = lvl3[k][W0+2];
      end
      if (level_c5 == stage_t'(4) && k < R4) begin
        group_sign_c5[k] = lvl4[k][W0+3];
      end
    end
  end

  // c6: levels 5 and 6
  assign level_c6 = tag_q[2].stage - 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < R5; i++) begin
      lvl5[i] = (2 * i + 1 < R4) ? (W0 + 5)'(lvl4_q[2*i]) + (W0 + 5)'(lvl4_q[2*i+1])
                                 : (W0 + 5)'(lvl4_q[2*i]);
    end
    lvl6 = (R5 > 1) ? (W0 + 6)'(lvl5[0]) + (W0 + 6)'(lvl5[R5-1]) : (W0 + 6)'(lvl5[0]);

    group_sign_c6 = group_sign_c5_q;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (level_c6 == stage_t'(5) && k < R5) begin
        group_sign_c6[k] = lvl5[k][W0+4];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lvl0_q          <= lvl0;
    lvl2_q          <= lvl2;
    lvl4_q          <= lvl4;
    lvl6_q          <= lvl6;
    group_sign_c4_q <= group_sign_c4;
    group_sign_c5_q <= group_sign_c5;
    group_sign_c6_q <= group_sign_c6;
  end

  // c7: sum over the beats of an unpacked node, group signs of a packed beat
  logic signed [SUM_W-1:0] acc_q;
  logic signed [SUM_W-1:0] acc;
  logic                    last_valid_q;
  logic [L_MAX-1:0]        group_sign;
  logic [L_MAX-1:0]        slot_sign;
  logic [L_MAX-1:0]        slot_write;
  logic [L_MAX-1:0]        span_slots;
  rep_tab_t                sign_q;

  assign acc = (tag_q[3].first ? SUM_W'(0) : acc_q) + SUM_W'(lvl6_q);

  always_comb begin
    group_sign = '0;
    for (int unsigned k = 0; k < GROUPS; k++) begin
      group_sign[k] = group_sign_c6_q[k];
    end

    // slot s takes group s - path
    slot_sign = group_sign;
    for (int unsigned b = 0; b < PATH_W; b++) begin
      if (tag_q[3].path[b]) begin
        slot_sign = (slot_sign << (1 << b)) | (slot_sign >> (L_MAX - (1 << b)));
      end
    end

    for (int unsigned s = 0; s < L_MAX; s++) begin
      if (tag_q[3].pack) begin
        slot_write[s] = PATH_W'(s) >= tag_q[3].path
                        && (PATH_W + 1)'(s) <= (PATH_W + 1)'(tag_q[3].path) + tag_q[3].span;
      end else begin
        slot_write[s] = tag_q[3].last && PATH_W'(s) == tag_q[3].path;
        slot_sign[s]  = acc[SUM_W-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= tag_q[3].valid && !tag_q[3].last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      sign_q <= '0;
    end else if (tag_q[3].valid) begin
      acc_q <= acc;
      for (int unsigned s = 0; s < L_MAX; s++) begin
        if (slot_write[s]) begin
          sign_q[s] <= slot_sign[s];
        end
      end
    end
  end

  assign sign_o = sign_q;

  // slots path to path + span, for the checks
  assign span_slots = ((L_MAX'(2) << tag_q[3].span) - 1'b1) << tag_q[3].path;

`ifdef PCP_ASSERTIONS_ON
  // reference sums of each frame of a beat, over its own lanes only
  logic signed [SUM_W-1:0] ref_sum [LANES];
  logic signed [SUM_W-1:0] ref_sum_q [4][LANES];
  int unsigned             ref_level;
  logic                    ref_match;
  logic                    packed_beat;

  always_comb begin
    ref_level = beat_c3_i.pack ? 32'(beat_c3_i.stage) - 1 : LL;
    for (int unsigned k = 0; k < LANES; k++) begin
      ref_sum[k] = '0;
    end
    for (int unsigned j = 0; j < LANES; j++) begin
      if (beat_c3_i.valid && beat_c3_i.op == OP_REP
          && (beat_c3_i.pack || j < (1 << (32'(beat_c3_i.stage) - 1)))) begin
        ref_sum[j>>ref_level] = ref_sum[j>>ref_level] + SUM_W'(opnd_a_i[j]) + SUM_W'(opnd_b_i[j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ref_sum_q[0] <= ref_sum;
    for (int unsigned k = 1; k < 4; k++) begin
      ref_sum_q[k] <= ref_sum_q[k-1];
    end
  end

  always_comb begin
    ref_match = 1'b1;
    if (tag_q[3].pack) begin
      for (int unsigned k = 0; k < GROUPS; k++) begin
        if (k <= 32'(tag_q[3].span) && group_sign_c6_q[k] != ref_sum_q[3][k][SUM_W-1]) begin
          ref_match = 1'b0;
        end
      end
    end else if (SUM_W'(lvl6_q) != ref_sum_q[3][0]) begin
      ref_match = 1'b0;
    end
  end

  assign packed_beat = beat_c3_i.valid && beat_c3_i.op == OP_REP && beat_c3_i.pack;

  for (genvar m = 1; m <= LL; m++) begin : g_cover_stage
    `PCP_COVER(rep_packed_stage_c, packed_beat && beat_c3_i.stage == stage_t'(m), clk_i, rst_ni)
  end

  `PCP_COVER(
    rep_packed_signs_differ_c,
    tag_q[3].valid && tag_q[3].pack && tag_q[3].span != '0 && group_sign_c6_q[0] != group_sign_c6_q[1],
    clk_i, rst_ni)
  `PCP_ASSERT(rep_group_sums_a, !tag_q[3].valid || ref_match, clk_i, rst_ni)
`endif

  `PCP_ASSERT(rep_beats_ordered_a, !(tag_q[3].valid && !tag_q[3].first) || last_valid_q, clk_i,
              rst_ni)
  `PCP_ASSERT(
    rep_packed_beat_a,
    !(beat_c3_i.valid && beat_c3_i.op == OP_REP && beat_c3_i.pack) || (beat_c3_i.first && beat_c3_i.last && beat_c3_i.stage != '0 && beat_c3_i.stage <= stage_t'(LL) && 32'(beat_c3_i.span) < (2 * LANES) >> beat_c3_i.stage && 32'(beat_c3_i.path) + 32'(beat_c3_i.span) < L_MAX),
    clk_i, rst_ni)
  `PCP_ASSERT(rep_writes_in_span_a, !tag_q[3].valid || (slot_write & ~span_slots) == '0, clk_i,
              rst_ni)
  `PCP_COVER(rep_multi_beat_c, tag_q[3].valid && tag_q[3].last && !tag_q[3].first, clk_i, rst_ni)

endmodule

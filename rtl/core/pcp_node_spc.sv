`include "pcp_assert.svh"

module pcp_node_spc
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

  // parity correction of the last SPC node of each slot, valid from c8 of its last beat
  output spc_tab_t  flip_o
);

  // four register stages pick the weakest of 2*LANES values, by 2 and then by 4 over padded groups
  localparam int unsigned N0 = 2 * LANES;
  localparam int unsigned N1 = LANES;
  localparam int unsigned N2 = (N1 + 3) / 4;
  localparam int unsigned N3 = (N2 + 3) / 4;
  localparam logic [MAG_W-1:0] MAG_NONE = '1;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    logic [POS_W-1:0] pos;
  } cand_t;

  typedef struct packed {
    logic      valid;
    logic      first;
    logic      last;
    stage_t    stage;
    beat_idx_t word;
    path_t     path;
  } tag_t;

  tag_t             tag_q [4];
  cand_t            value [N0];
  logic [N0-1:0]    hard;
  cand_t            min1_q [N1];
  cand_t            min2_q [N2];
  cand_t            min3_q [N3];
  cand_t            min4_q;
  logic [N1-1:0]    par1_q;
  logic [N2-1:0]    par2_q;
  logic [N3-1:0]    par3_q;
  logic             par4_q;
  logic [LANES-1:0] lanes;

  logic [MAG_W+IDX_W-1:0] best_q;
  logic                   odd_q;
  spc_tab_t               flip_q;

  // ties go to the left operand, which holds the lower index
  function automatic cand_t weaker(input cand_t left, input cand_t right);
    return (right.mag < left.mag) ? right : left;
  endfunction

  // c3: magnitudes of the valid lanes, first level
  assign lanes = half_lanes(beat_c3_i.stage);

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      value[j].pos         = POS_W'(j);
      value[LANES + j].pos = POS_W'(LANES + j);
      value[j].mag         = lanes[j] ? MAG_W'(opnd_a_i[j][ALPHA_W-1] ? -opnd_a_i[j] : opnd_a_i[j])
                                      : MAG_NONE;
      value[LANES + j].mag = lanes[j] ? MAG_W'(opnd_b_i[j][ALPHA_W-1] ? -opnd_b_i[j] : opnd_b_i[j])
                                      : MAG_NONE;
      hard[j]              = lanes[j] && opnd_a_i[j][ALPHA_W-1];
      hard[LANES + j]      = lanes[j] && opnd_b_i[j][ALPHA_W-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < 4; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[0] <= '{
        valid: beat_c3_i.valid && beat_c3_i.op == OP_SPC,
        first: beat_c3_i.first,
        last: beat_c3_i.last,
        stage: beat_c3_i.stage,
        word: beat_c3_i.word,
        path: beat_c3_i.path
      };
      for (int unsigned k = 1; k < 4; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // pairwise tree over a group, so the lower index stays on the left at every level
  function automatic cand_t weakest4(input cand_t c0, input cand_t c1, input cand_t c2,
                                     input cand_t c3);
    return weaker(weaker(c0, c1), weaker(c2, c3));
  endfunction

  // groups padded with a candidate that never wins
  cand_t            pad1 [4*N2];
  cand_t            pad2 [4*N3];
  cand_t            pad3 [4];
  logic [4*N2-1:0]  ppar1;
  logic [4*N3-1:0]  ppar2;
  logic [3:0]       ppar3;

  always_comb begin
    for (int unsigned i = 0; i < 4 * N2; i++) begin
      pad1[i]  = (i < N1) ? min1_q[i] : '{mag: MAG_NONE, pos: '0};
      ppar1[i] = (i < N1) && par1_q[i];
    end
    for (int unsigned i = 0; i < 4 * N3; i++) begin
      pad2[i]  = (i < N2) ? min2_q[i] : '{mag: MAG_NONE, pos: '0};
      ppar2[i] = (i < N2) && par2_q[i];
    end
    for (int unsigned i = 0; i < 4; i++) begin
      pad3[i]  = (i < N3) ? min3_q[i] : '{mag: MAG_NONE, pos: '0};
      ppar3[i] = (i < N3) && par3_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    // c3
    for (int unsigned i = 0; i < N1; i++) begin
      min1_q[i] <= weaker(value[2*i], value[2*i+1]);
      par1_q[i] <= hard[2*i] ^ hard[2*i+1];
    end

    // c4
    for (int unsigned i = 0; i < N2; i++) begin
      min2_q[i] <= weakest4(pad1[4*i], pad1[4*i+1], pad1[4*i+2], pad1[4*i+3]);
      par2_q[i] <= ^ppar1[4*i +: 4];
    end

    // c5
    for (int unsigned i = 0; i < N3; i++) begin
      min3_q[i] <= weakest4(pad2[4*i], pad2[4*i+1], pad2[4*i+2], pad2[4*i+3]);
      par3_q[i] <= ^ppar2[4*i +: 4];
    end

    // c6
    min4_q <= weakest4(pad3[0], pad3[1], pad3[2], pad3[3]);
    par4_q <= ^ppar3;
  end

  // c7: weakest position of the node across beats, lowest index on a tie
  logic [IDX_W-1:0]       cand_idx;
  logic [MAG_W+IDX_W-1:0] cand_key;
  logic                   cand_wins;
  logic                   odd;
  logic [IDX_W-1:0]       best_idx;

  always_comb begin
    logic [IDX_W-1:0] half;

    half      = IDX_W'(1) << (tag_q[3].stage - 1'b1);
    cand_idx  = (min4_q.pos[LANES_LOG2] ? half : '0) + (IDX_W'(tag_q[3].word) << LANES_LOG2)
                + IDX_W'(min4_q.pos[LANES_LOG2-1:0]);
    cand_key  = {min4_q.mag, cand_idx};
    cand_wins = tag_q[3].first || (cand_key < best_q);
    odd       = (tag_q[3].first ? 1'b0 : odd_q) ^ par4_q;
    best_idx  = cand_wins ? cand_idx : best_q[IDX_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
      odd_q  <= 1'b0;
      flip_q <= '0;
    end else if (tag_q[3].valid) begin
      odd_q <= odd;
      if (cand_wins) begin
        best_q <= cand_key;
      end
      if (tag_q[3].last) begin
        flip_q[tag_q[3].path] <= '{odd: odd, idx: best_idx};
      end
    end
  end

  assign flip_o = flip_q;

  `PCP_ASSERT(spc_stage_a, !(beat_c3_i.valid && beat_c3_i.op == OP_SPC) || beat_c3_i.stage >= 2,
              clk_i, rst_ni)
  `PCP_COVER(spc_odd_c, tag_q[3].valid && tag_q[3].last && (odd_q ^ par4_q), clk_i, rst_ni)

endmodule

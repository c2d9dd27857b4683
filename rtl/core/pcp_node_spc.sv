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

  // Lane j of both halves is paired first, so that level u of the tree holds the weakest
  // position and the parity of aligned groups of 2^u lanes. The pairs break the index order of
  // the lanes, so every later level compares whole (magnitude, position) keys.
  localparam int unsigned LL = LANES_LOG2;
  localparam int unsigned R0 = LANES;
  localparam int unsigned R1 = LANES / 2;
  localparam int unsigned R2 = LANES / 4;
  localparam int unsigned R3 = (LANES >= 8) ? LANES / 8 : 1;
  localparam int unsigned R4 = (LANES >= 16) ? LANES / 16 : 1;
  localparam int unsigned R5 = (LANES >= 32) ? LANES / 32 : 1;
  localparam int unsigned GROUPS = (R1 < L_MAX) ? R1 : L_MAX;
  localparam logic [MAG_W-1:0] MAG_NONE = '1;

  if (LANES < 4 || LANES > 64) begin : g_lanes_check
    $error("pcp_node_spc needs 4 to 64 lanes");
  end

  // position is {second half, lane}
  typedef struct packed {
    logic [MAG_W-1:0] mag;
    logic [POS_W-1:0] pos;
  } cand_t;

  // one frame of a packed beat, index within the frame's node
  typedef struct packed {
    logic          odd;
    logic [LL-1:0] idx;
  } group_t;

  typedef struct packed {
    logic      valid;
    logic      first;
    logic      last;
    logic      pack;
    stage_t    stage;
    beat_idx_t word;
    path_t     path;
    path_t     span;
  } tag_t;

  function automatic cand_t weaker(input cand_t left, input cand_t right);
    return (right < left) ? right : left;
  endfunction

  function automatic group_t group_of(input logic [POS_W-1:0] pos, input logic odd,
                                      input int unsigned level);
    group_t group;
    group.odd = odd;
    group.idx = LL'((32'(pos[LL]) << level) | (32'(pos[LL-1:0]) & ((1 << level) - 1)));
    return group;
  endfunction

  tag_t             tag_q [4];
  logic [LANES-1:0] lanes;
  cand_t            cand_a [R0];
  cand_t            cand_b [R0];
  logic [R0-1:0]    hard_a;
  logic [R0-1:0]    hard_b;

  cand_t            lvl0 [R0];
  cand_t            lvl1 [R1];
  cand_t            lvl2 [R2];
  cand_t            lvl3 [R3];
  cand_t            lvl4 [R4];
  cand_t            lvl5 [R5];
  cand_t            lvl6;
  logic [R0-1:0]    par0;
  logic [R1-1:0]    par1;
  logic [R2-1:0]    par2;
  logic [R3-1:0]    par3;
  logic [R4-1:0]    par4;
  logic [R5-1:0]    par5;
  logic             par6;
  cand_t            lvl0_q [R0];
  cand_t            lvl2_q [R2];
  cand_t            lvl4_q [R4];
  cand_t            lvl6_q;
  logic [R0-1:0]    par0_q;
  logic [R2-1:0]    par2_q;
  logic [R4-1:0]    par4_q;
  logic             par6_q;
  group_t           group_c4 [R1];
  group_t           group_c5 [R1];
  group_t           group_c6 [R1];
  group_t           group_c4_q [R1];
  group_t           group_c5_q [R1];
  group_t           group_c6_q [R1];
  int unsigned      level_c4;
  int unsigned      level_c5;
  int unsigned      level_c6;

  // c3: magnitudes of the lanes in use, and the pair of each lane
  assign lanes = beat_c3_i.pack ? '1 : half_lanes(beat_c3_i.stage);

  always_comb begin
    for (int unsigned j = 0; j < R0; j++) begin
      cand_a[j].pos = POS_W'(j);
      cand_b[j].pos = POS_W'(LANES + j);
      cand_a[j].mag = lanes[j] ? MAG_W'(opnd_a_i[j][ALPHA_W-1] ? -opnd_a_i[j] : opnd_a_i[j])
                               : MAG_NONE;
      cand_b[j].mag = lanes[j] ? MAG_W'(opnd_b_i[j][ALPHA_W-1] ? -opnd_b_i[j] : opnd_b_i[j])
                               : MAG_NONE;
      hard_a[j]     = lanes[j] && opnd_a_i[j][ALPHA_W-1];
      hard_b[j]     = lanes[j] && opnd_b_i[j][ALPHA_W-1];

      // the first half holds the lower index, so magnitudes alone decide here
      lvl0[j] = (cand_b[j].mag < cand_a[j].mag) ? cand_b[j] : cand_a[j];
      par0[j] = hard_a[j] ^ hard_b[j];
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
        pack: beat_c3_i.pack,
        stage: beat_c3_i.stage,
        word: beat_c3_i.word,
        path: beat_c3_i.path,
        span: beat_c3_i.span
      };
      for (int unsigned k = 1; k < 4; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // c4: levels 1 and 2
  assign level_c4 = 32'(tag_q[0].stage) - 1;

  always_comb begin
    for (int unsigned i = 0; i < R1; i++) begin
      lvl1[i] = weaker(lvl0_q[2*i], lvl0_q[2*i+1]);
      par1[i] = par0_q[2*i] ^ par0_q[2*i+1];
    end
    for (int unsigned i = 0; i < R2; i++) begin
      lvl2[i] = weaker(lvl1[2*i], lvl1[2*i+1]);
      par2[i] = par1[2*i] ^ par1[2*i+1];
    end

    for (int unsigned k = 0; k < R1; k++) begin
      group_c4[k] = group_of(lvl1[k].pos, par1[k], 1);
      if (level_c4 == 2 && k < R2) begin
        group_c4[k] = group_of(lvl2[k].pos, par2[k], 2);
      end
    end
  end

  // c5: levels 3 and 4
  assign level_c5 = 32'(tag_q[1].stage) - 1;

  always_comb begin
    for (int unsigned i = 0; i < R3; i++) begin
      lvl3[i] = (2 * i + 1 < R2) ? weaker(lvl2_q[2*i], lvl2_q[2*i+1]) : lvl2_q[2*i];
      par3[i] = (2 * i + 1 < R2) ? par2_q[2*i] ^ par2_q[2*i+1] : par2_q[2*i];
    end
    for (int unsigned i = 0; i < R4; i++) begin
      lvl4[i] = (2 * i + 1 < R3) ? weaker(lvl3[2*i], lvl3[2*i+1]) : lvl3[2*i];
      par4[i] = (2 * i + 1 < R3) ? par3[2*i] ^ par3[2*i+1] : par3[2*i];
    end

    group_c5 = group_c4_q;
    for (int unsigned k = 0; k < R1; k++) begin
      if (level_c5 == 3 && k < R3) begin
        group_c5[k] = group_of(lvl3[k].pos, par3[k], 3);
      end
      if (level_c5 == 4 && k < R4) begin
        group_c5[k] = group_of(lvl4[k].pos, par4[k], 4);
      end
    end
  end

  // c6: levels 5 and 6
  assign level_c6 = 32'(tag_q[2].stage) - 1;

  always_comb begin
    for (int unsigned i = 0; i < R5; i++) begin
      lvl5[i] = (2 * i + 1 < R4) ? weaker(lvl4_q[2*i], lvl4_q[2*i+1]) : lvl4_q[2*i];
      par5[i] = (2 * i + 1 < R4) ? par4_q[2*i] ^ par4_q[2*i+1] : par4_q[2*i];
    end
    lvl6 = (R5 > 1) ? weaker(lvl5[0], lvl5[R5-1]) : lvl5[0];
    par6 = (R5 > 1) ? par5[0] ^ par5[R5-1] : par5[0];

    group_c6 = group_c5_q;
    for (int unsigned k = 0; k < R1; k++) begin
      if (level_c6 == 5 && k < R5) begin
        group_c6[k] = group_of(lvl5[k].pos, par5[k], 5);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lvl0_q     <= lvl0;
    par0_q     <= par0;
    lvl2_q     <= lvl2;
    par2_q     <= par2;
    lvl4_q     <= lvl4;
    par4_q     <= par4;
    lvl6_q     <= lvl6;
    par6_q     <= par6;
    group_c4_q <= group_c4;
    group_c5_q <= group_c5;
    group_c6_q <= group_c6;
  end

  // c7: weakest position of an unpacked node across its beats, lowest index on a tie
  logic [MAG_W+IDX_W-1:0] best_q;
  logic                   odd_q;
  logic [IDX_W-1:0]       cand_idx;
  logic [MAG_W+IDX_W-1:0] cand_key;
  logic                   cand_wins;
  logic                   odd;
  logic [IDX_W-1:0]       best_idx;
  logic                   last_valid_q;

  always_comb begin
    logic [IDX_W-1:0] half;

    half      = IDX_W'(1) << (tag_q[3].stage - 1'b1);
    cand_idx  = (lvl6_q.pos[LL] ? half : '0) + (IDX_W'(tag_q[3].word) << LL)
                + IDX_W'(lvl6_q.pos[LL-1:0]);
    cand_key  = {lvl6_q.mag, cand_idx};
    cand_wins = tag_q[3].first || (cand_key < best_q);
    odd       = (tag_q[3].first ? 1'b0 : odd_q) ^ par6_q;
    best_idx  = cand_wins ? cand_idx : best_q[IDX_W-1:0];
  end

  // records of each slot, slot s of a packed beat from group s - path
  spc_rec_t [L_MAX-1:0] slot_rec;
  logic [L_MAX-1:0]     slot_write;
  logic [L_MAX-1:0]     span_slots;
  spc_tab_t             flip_q;

  always_comb begin
    spc_rec_t [L_MAX-1:0] rotated;

    for (int unsigned s = 0; s < L_MAX; s++) begin
      slot_rec[s] = '0;
      if (s < GROUPS) begin
        slot_rec[s] = '{odd: group_c6_q[s].odd, idx: IDX_W'(group_c6_q[s].idx)};
      end
    end
    for (int unsigned b = 0; b < PATH_W; b++) begin
      for (int unsigned s = 0; s < L_MAX; s++) begin
        rotated[s] = tag_q[3].path[b] ? slot_rec[(s+L_MAX-(1<<b))%L_MAX] : slot_rec[s];
      end
      slot_rec = rotated;
    end

    slot_write = '0;
    for (int unsigned s = 0; s < L_MAX; s++) begin
      if (tag_q[3].pack) begin
        slot_write[s] = PATH_W'(s) >= tag_q[3].path
                        && (PATH_W + 1)'(s) <= (PATH_W + 1)'(tag_q[3].path) + tag_q[3].span;
      end else begin
        slot_write[s] = tag_q[3].last && PATH_W'(s) == tag_q[3].path;
        slot_rec[s]   = '{odd: odd, idx: best_idx};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q       <= '0;
      odd_q        <= 1'b0;
      last_valid_q <= 1'b0;
      flip_q       <= '0;
    end else begin
      last_valid_q <= tag_q[3].valid && !tag_q[3].last;
      if (tag_q[3].valid) begin
        odd_q <= odd;
        if (cand_wins) begin
          best_q <= cand_key;
        end
        for (int unsigned s = 0; s < L_MAX; s++) begin
          if (slot_write[s]) begin
            flip_q[s] <= slot_rec[s];
          end
        end
      end
    end
  end

  assign flip_o = flip_q;

  // slots path to path + span, for the checks
  assign span_slots = ((L_MAX'(2) << tag_q[3].span) - 1'b1) << tag_q[3].path;

`ifdef PCP_ASSERTIONS_ON
  // reference of each frame of a beat over its own lanes only, keys compared whole
  typedef struct packed {
    logic             odd;
    logic [MAG_W-1:0] mag;
    logic [LL:0]      idx;
  } ref_t;

  ref_t        ref_group [LANES];
  ref_t        ref_group_q [4][LANES];
  logic        ref_match;
  logic        packed_beat;
  logic        parity_mixed;

  always_comb begin
    int unsigned      level;
    llr_t             value;
    logic [MAG_W-1:0] mag;
    logic [LL:0]      idx;

    value = '0;
    mag   = '0;
    idx   = '0;
    level = beat_c3_i.pack ? 32'(beat_c3_i.stage) - 1 : LL;
    for (int unsigned g = 0; g < LANES; g++) begin
      ref_group[g] = '{odd: 1'b0, mag: '1, idx: '1};
    end
    for (int unsigned j = 0; j < LANES; j++) begin
      if (beat_c3_i.valid && beat_c3_i.op == OP_SPC
          && (beat_c3_i.pack || j < (1 << (32'(beat_c3_i.stage) - 1)))) begin
        for (int unsigned h = 0; h < 2; h++) begin
          value = (h == 0) ? opnd_a_i[j] : opnd_b_i[j];
          mag   = MAG_W'(value[ALPHA_W-1] ? -value : value);
          idx   = (LL + 1)'((h << level) | (j & ((1 << level) - 1)));
          ref_group[j>>level].odd = ref_group[j>>level].odd ^ value[ALPHA_W-1];
          if ({mag, idx} < {ref_group[j>>level].mag, ref_group[j>>level].idx}) begin
            ref_group[j>>level].mag = mag;
            ref_group[j>>level].idx = idx;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ref_group_q[0] <= ref_group;
    for (int unsigned k = 1; k < 4; k++) begin
      ref_group_q[k] <= ref_group_q[k-1];
    end
  end

  always_comb begin
    ref_match    = 1'b1;
    parity_mixed = 1'b0;
    if (tag_q[3].pack) begin
      for (int unsigned k = 0; k < GROUPS; k++) begin
        if (k <= 32'(tag_q[3].span)
            && ({group_c6_q[k].odd, (LL + 1)'(group_c6_q[k].idx)}
                != {ref_group_q[3][k].odd, ref_group_q[3][k].idx})) begin
          ref_match = 1'b0;
        end
        if (k < 32'(tag_q[3].span) && k + 1 < GROUPS
            && group_c6_q[k].odd != group_c6_q[k+1].odd) begin
          parity_mixed = 1'b1;
        end
      end
    end else if ({par6_q, lvl6_q.mag, lvl6_q.pos}
                 != {ref_group_q[3][0].odd, ref_group_q[3][0].mag, ref_group_q[3][0].idx}) begin
      ref_match = 1'b0;
    end
  end

  assign packed_beat = beat_c3_i.valid && beat_c3_i.op == OP_SPC && beat_c3_i.pack;

  for (genvar m = 2; m <= LL; m++) begin : g_cover_stage
    `PCP_COVER(spc_packed_stage_c, packed_beat && beat_c3_i.stage == stage_t'(m), clk_i, rst_ni)
  end

  `PCP_COVER(spc_packed_parity_mixed_c, tag_q[3].valid && parity_mixed, clk_i, rst_ni)
  `PCP_ASSERT(spc_group_reduction_a, !tag_q[3].valid || ref_match, clk_i, rst_ni)
`endif

  `PCP_ASSERT(spc_stage_a, !(beat_c3_i.valid && beat_c3_i.op == OP_SPC) || beat_c3_i.stage >= 2,
              clk_i, rst_ni)
  `PCP_ASSERT(spc_beats_ordered_a, !(tag_q[3].valid && !tag_q[3].first) || last_valid_q, clk_i,
              rst_ni)
  `PCP_ASSERT(
    spc_packed_beat_a,
    !(beat_c3_i.valid && beat_c3_i.op == OP_SPC && beat_c3_i.pack) || (beat_c3_i.first && beat_c3_i.last && beat_c3_i.stage <= stage_t'(LL) && 32'(beat_c3_i.span) < (2 * LANES) >> beat_c3_i.stage && 32'(beat_c3_i.path) + 32'(beat_c3_i.span) < L_MAX),
    clk_i, rst_ni)
  `PCP_ASSERT(spc_writes_in_span_a, !tag_q[3].valid || (slot_write & ~span_slots) == '0, clk_i,
              rst_ni)
  `PCP_COVER(spc_odd_c, tag_q[3].valid && tag_q[3].last && odd, clk_i, rst_ni)

endmodule

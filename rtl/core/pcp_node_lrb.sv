`include "pcp_assert.svh"

module pcp_node_lrb
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  // cycles from a path's last beat in c3 to its result
  parameter int unsigned LATENCY = RES_LAT - 3
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      list_i,

  // each unit reads only the beat fields that concern it
  // verilator lint_off UNUSEDSIGNAL
  input  beat_ctl_t beat_c3_i,
  // verilator lint_on UNUSEDSIGNAL
  input  llr_vec_t  opnd_a_i,
  input  llr_vec_t  opnd_b_i,

  output node_res_t res_o
);

  // each half of a beat is sorted in groups of eight lanes, and the groups merge pairwise, each
  // level's lists as long as their lanes allow up to LRB_MAX. Every level takes a cycle of its
  // own except the first of two or more, whose short lists go on into the second level in the
  // same cycle to save a stage of registers.
  localparam int unsigned GROUP = (LANES < 8) ? LANES : 8;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam int unsigned VALUES = GROUPS * GROUP;
  localparam int unsigned TREE = $clog2(GROUPS);
  localparam int unsigned STEPS = (TREE > 1) ? TREE : TREE + 1;
  localparam int unsigned MIN_LATENCY = STEPS + 3;
  localparam int unsigned PAD = (LATENCY > MIN_LATENCY) ? LATENCY - MIN_LATENCY : 0;
  localparam int unsigned KEY_W = LMAG_W + 1;
  localparam logic [KEY_W-1:0] KEY_NONE = KEY_W'(1) << LMAG_W;

  if (LATENCY < MIN_LATENCY) begin : g_latency_check
    $error("pcp_node_lrb needs a latency of at least %0d cycles", MIN_LATENCY);
  end

  if (GROUP > LRB_MAX) begin : g_group_check
    $error("pcp_node_lrb sorts groups of at most %0d lanes", LRB_MAX);
  end

  // lanes outside the node carry KEY_NONE, which sorts after every magnitude
  typedef struct packed {
    logic [KEY_W-1:0]  key;
    logic [LPOS_W-1:0] pos;
  } entry_t;

  typedef entry_t [GROUP-1:0] group_t;
  typedef entry_t [LRB_MAX-1:0] list_t;

  typedef struct packed {
    logic      valid;
    logic      first;
    logic      last;
    path_t     path;
    op_e       op;
    stage_t    stage;
    beat_idx_t word;
  } tag_t;

  logic                           take;
  tag_t                           tag_q     [STEPS+1];
  logic [LMAG_W-1:0]              mag_q     [2][LANES];
  logic [1:0][LANES-1:0]          hard_q;
  logic [LANES-1:0]               lanes;
  entry_t [VALUES-1:0]            value     [2];
  logic                           beat_par;
  logic [STEPS-1:0]               par_q;

  tag_t                           in_tag;
  list_t                          tree_top  [2];
  list_t                          fresh     [2];
  list_t                          run_d     [2];
  list_t                          run_q     [2];
  logic                           run_par_q;
  path_t                          run_path_q;
  op_e                            run_op_q;
  stage_t                         run_stage_q;
  logic                           run_done_q;

  logic [LPOS_W-1:0]              upper_base;
  list_t                          merged;
  logic [PAD:0]                   res_valid_q;
  node_res_t                      result;
  node_res_t                      res_q     [PAD+1];

  // rank by compares of every pair, an equal key counting as ahead when its index is lower
  function automatic group_t sort_group(input group_t group);
    logic [GROUP-1:0][GROUP-1:0] ahead;
    logic [GROUP_W-1:0]          rank;
    group_t                      sorted;
    ahead = '0;
    for (int unsigned i = 1; i < GROUP; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        ahead[i][j] = group[j].key <= group[i].key;
        ahead[j][i] = !ahead[i][j];
      end
    end
    sorted = '0;
    for (int unsigned i = 0; i < GROUP; i++) begin
      rank = '0;
      for (int unsigned j = 0; j < GROUP; j++) begin
        rank = rank + GROUP_W'(ahead[i][j]);
      end
      for (int unsigned k = 0; k < GROUP; k++) begin
        if (rank == GROUP_W'(k)) begin
          sorted[k] = sorted[k] | group[i];
        end
      end
    end
    return sorted;
  endfunction

  // entries of a merge level's lists
  function automatic int unsigned level_size(input int unsigned level);
    return ((GROUP << level) < LRB_MAX) ? GROUP << level : LRB_MAX;
  endfunction

  // lowest size entries of two sorted lists of count entries, the left one holding the lower
  // indices and winning ties, with right_base added to the positions of the right one. An entry
  // lands at its own rank plus the other list's entries ahead of it, which is where its row of
  // compares turns, so no pair with i + j past size is compared. Row count of the compares stands
  // for the end of the left list, which every right entry is ahead of, and column count for the
  // end of the right list, which is ahead of no left entry.
  function automatic list_t merge_lists(input list_t left, input list_t right,
                                        input int unsigned count, input int unsigned size,
                                        input logic [LPOS_W-1:0] right_base);
    logic [LRB_MAX:0][LRB_MAX:0] right_ahead;
    list_t                       merged_list;
    for (int unsigned j = 0; j < count; j++) begin
      right[j].pos = right[j].pos | right_base;
    end
    right_ahead = '0;
    for (int unsigned i = 0; i <= count; i++) begin
      for (int unsigned j = 0; j < count && i + j < size; j++) begin
        right_ahead[i][j] = (i == count) || right[j].key < left[i].key;
      end
    end
    merged_list = '0;
    for (int unsigned k = 0; k < size; k++) begin
      if (k < count) begin
        if (!right_ahead[k][0]) begin
          merged_list[k] = merged_list[k] | left[k];
        end
        if (right_ahead[0][k]) begin
          merged_list[k] = merged_list[k] | right[k];
        end
      end
      for (int unsigned i = 0; i < k && i < count; i++) begin
        if (k - i <= count) begin
          if (right_ahead[i][k-i-1] && !right_ahead[i][k-i]) begin
            merged_list[k] = merged_list[k] | left[i];
          end
          if (!right_ahead[k-i-1][i] && right_ahead[k-i][i]) begin
            merged_list[k] = merged_list[k] | right[i];
          end
        end
      end
    end
    return merged_list;
  endfunction

  // beat tags
  assign take = list_i && beat_c3_i.valid && (beat_c3_i.op inside {OP_RATE1, OP_SPC});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k <= STEPS; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[0] <= '{
        valid: take,
        first: beat_c3_i.first,
        last: beat_c3_i.last,
        path: beat_c3_i.path,
        op: beat_c3_i.op,
        stage: beat_c3_i.stage,
        word: beat_c3_i.word
      };
      for (int unsigned k = 1; k <= STEPS; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // c3: magnitudes and hard decisions
  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int unsigned j = 0; j < LANES; j++) begin
        mag_q[0][j] <= LMAG_W'(opnd_a_i[j][ALPHA_W-1] ? -opnd_a_i[j] : opnd_a_i[j]);
        mag_q[1][j] <= LMAG_W'(opnd_b_i[j][ALPHA_W-1] ? -opnd_b_i[j] : opnd_b_i[j]);
        hard_q[0][j] <= opnd_a_i[j][ALPHA_W-1];
        hard_q[1][j] <= opnd_b_i[j][ALPHA_W-1];
      end
    end
  end

  // c4: node lanes, parity, sorted groups
  assign lanes = half_lanes(tag_q[0].stage);

  always_comb begin
    beat_par = 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned v = 0; v < VALUES; v++) begin
        value[h][v] = '{key: KEY_NONE, pos: LPOS_W'(v % GROUP)};
        if (v < LANES) begin
          if (lanes[v]) begin
            value[h][v].key = {1'b0, mag_q[h][v]};
          end
          beat_par = beat_par ^ (lanes[v] && hard_q[h][v]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    par_q[0] <= beat_par;
    for (int unsigned k = 1; k < STEPS; k++) begin
      par_q[k] <= par_q[k-1];
    end
  end

  // sorted groups, then merge levels from c5, groups of the lower lanes on the left. Positions
  // start within the group and grow by the right list's offset at each level. The level registers
  // load every cycle, and the beat tags mark the cycles in which they hold a beat.
  for (genvar l = 0; l <= TREE; l++) begin : g_level
    localparam int unsigned LISTS = GROUPS >> l;
    localparam int unsigned SIZE = level_size(l);
    localparam bit HELD = !(TREE > 1 && l == 1);

    typedef entry_t [SIZE-1:0] level_t;

    level_t list_d [2][LISTS];
    level_t lists  [2][LISTS];

    if (l == 0) begin : g_sort
      always_comb begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned g = 0; g < LISTS; g++) begin
            list_d[h][g] = sort_group(value[h][g*GROUP+:GROUP]);
          end
        end
      end
    end else begin : g_merge
      localparam int unsigned COUNT = level_size(l - 1);
      localparam logic [LPOS_W-1:0] RIGHT_BASE = LPOS_W'(GROUP << (l - 1));

      list_t left  [2][LISTS];
      list_t right [2][LISTS];

      always_comb begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned i = 0; i < LISTS; i++) begin
            left[h][i]   = list_t'(g_level[l-1].lists[h][2*i]);
            right[h][i]  = list_t'(g_level[l-1].lists[h][2*i+1]);
            list_d[h][i] = level_t'(merge_lists(left[h][i], right[h][i], COUNT, SIZE, RIGHT_BASE));
          end
        end
      end
    end

    if (HELD) begin : g_held
      level_t list_q[2][LISTS];

      always_ff @(posedge clk_i) begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned i = 0; i < LISTS; i++) begin
            list_q[h][i] <= list_d[h][i];
          end
        end
      end

      assign lists = list_q;
    end else begin : g_through
      assign lists = list_d;
    end
  end

  // running lists, one per half, where the earlier beats hold the lower indices
  assign in_tag = tag_q[STEPS];

  // a top list shorter than LRB_MAX goes on with the lanes past the last group, in index order,
  // as a sort of LRB_MAX lanes would place them
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      tree_top[h] = list_t'(g_level[TREE].lists[h][0]);
      for (int unsigned k = level_size(TREE); k < LRB_MAX; k++) begin
        tree_top[h][k] = '{key: KEY_NONE, pos: LPOS_W'(k)};
      end
      fresh[h] = tree_top[h];
      for (int unsigned k = 0; k < LRB_MAX; k++) begin
        fresh[h][k].pos = (LPOS_W'(in_tag.word) << LANES_LOG2) | tree_top[h][k].pos;
      end
      run_d[h] = in_tag.first ? fresh[h] : merge_lists(run_q[h], fresh[h], LRB_MAX, LRB_MAX, '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_tag.valid) begin
      run_q       <= run_d;
      run_par_q   <= (in_tag.first ? 1'b0 : run_par_q) ^ par_q[STEPS-1];
      run_path_q  <= in_tag.path;
      run_op_q    <= in_tag.op;
      run_stage_q <= in_tag.stage;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_done_q <= 1'b0;
    end else begin
      run_done_q <= in_tag.valid && in_tag.last;
    end
  end

  // both halves of the node, the second half's positions offset by N_v / 2
  assign upper_base = LPOS_W'(1) << (run_stage_q - 1'b1);
  assign merged     = merge_lists(run_q[0], run_q[1], LRB_MAX, LRB_MAX, upper_base);

  // result and delay to the fixed latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q[0] <= run_done_q;
      for (int unsigned k = 1; k <= PAD; k++) begin
        res_valid_q[k] <= res_valid_q[k-1];
      end
    end
  end

  always_comb begin
    result        = '0;
    result.path   = run_path_q;
    result.op     = run_op_q;
    result.parity = run_par_q;
    for (int unsigned k = 0; k < LRB_MAX; k++) begin
      result.lrb[k] = '{pos: merged[k].pos, mag: merged[k].key[LMAG_W-1:0]};
    end
  end

  // only the last stage holds its result, the stages before it load every cycle
  if (PAD == 0) begin : g_result
    always_ff @(posedge clk_i) begin
      if (run_done_q) begin
        res_q[0] <= result;
      end
    end
  end else begin : g_delay
    always_ff @(posedge clk_i) begin
      res_q[0] <= result;
      for (int unsigned k = 1; k < PAD; k++) begin
        res_q[k] <= res_q[k-1];
      end
      if (res_valid_q[PAD-1]) begin
        res_q[PAD] <= res_q[PAD-1];
      end
    end
  end

  always_comb begin
    res_o       = res_q[PAD];
    res_o.valid = res_valid_q[PAD];
  end

`ifdef PCP_ASSERTIONS_ON
  function automatic logic ascending(input list_t list, input int unsigned count);
    for (int unsigned k = 0; k + 1 < LRB_MAX; k++) begin
      if (k + 1 < count && {list[k].key, list[k].pos} >= {list[k+1].key, list[k+1].pos}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // the first min(LRB_MAX, N_v) entries are positions of the node
  function automatic logic in_node(input list_t list, input stage_t stage);
    for (int unsigned k = 0; k < LRB_MAX; k++) begin
      if (k < (1 << stage) && (list[k].key[LMAG_W] || 32'(list[k].pos) >= (1 << stage))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // step of the beat tags at which a level's lists hold the beat
  function automatic int unsigned level_ready(input int unsigned level);
    return (TREE > 1 && level > 0) ? level : level + 1;
  endfunction

  logic beat_sorted;
  logic running_sorted;
  logic result_sorted;

  assign beat_sorted    = ascending(fresh[0], LRB_MAX) && ascending(fresh[1], LRB_MAX);
  assign running_sorted = ascending(run_q[0], LRB_MAX) && ascending(run_q[1], LRB_MAX);
  assign result_sorted  = ascending(merged, 1 << run_stage_q) && in_node(merged, run_stage_q);

  `PCP_ASSERT(lrb_beat_sorted_a, in_tag.valid |-> beat_sorted, clk_i, rst_ni)
  `PCP_ASSERT(lrb_running_sorted_a, run_done_q |-> running_sorted, clk_i, rst_ni)
  `PCP_ASSERT(lrb_result_sorted_a, run_done_q |-> result_sorted, clk_i, rst_ni)
  `PCP_ASSERT(lrb_stage_a,
              take |-> (beat_c3_i.stage >= 1 && beat_c3_i.stage <= stage_t'(LIST_N_MAX_LOG2)),
              clk_i, rst_ni)

  // the result stays on the output until the next one
  node_res_t held_res;

  assign held_res = res_q[PAD];

  `PCP_ASSERT(lrb_result_held_a, !res_o.valid |-> $stable(held_res), clk_i, rst_ni)

  // every list of each level, in the cycle it holds the beat
  for (genvar l = 0; l <= TREE; l++) begin : g_level_check
    logic level_sorted;

    always_comb begin
      level_sorted = 1'b1;
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned i = 0; i < (GROUPS >> l); i++) begin
          level_sorted &= ascending(list_t'(g_level[l].lists[h][i]), level_size(l));
        end
      end
    end

    `PCP_ASSERT(lrb_level_sorted_a, tag_q[level_ready(l)].valid |-> level_sorted, clk_i, rst_ni)
  end

  `PCP_COVER(lrb_multi_beat_c, in_tag.valid && in_tag.last && !in_tag.first, clk_i, rst_ni)
  `PCP_COVER(lrb_back_to_back_c, run_done_q && in_tag.valid && in_tag.first, clk_i, rst_ni)
  `PCP_COVER(lrb_full_c, run_done_q && 32'(run_stage_q) >= $clog2(LRB_MAX), clk_i, rst_ni)
  `PCP_COVER(lrb_full_tie_c, run_done_q && merged[LRB_MAX-1].key == merged[LRB_MAX-2].key, clk_i,
             rst_ni)
`endif

endmodule

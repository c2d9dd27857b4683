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

  // each half of a beat is sorted in groups, and the groups merge pairwise, one level a cycle
  localparam int unsigned GROUP = LRB_MAX;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam int unsigned VALUES = GROUPS * GROUP;
  localparam int unsigned TREE = $clog2(GROUPS);
  localparam int unsigned MIN_LATENCY = TREE + 4;
  localparam int unsigned PAD = (LATENCY > MIN_LATENCY) ? LATENCY - MIN_LATENCY : 0;
  localparam int unsigned KEY_W = LMAG_W + 1;
  localparam logic [KEY_W-1:0] KEY_NONE = KEY_W'(1) << LMAG_W;

  if (LATENCY < MIN_LATENCY) begin : g_latency_check
    $error("pcp_node_lrb needs a latency of at least %0d cycles", MIN_LATENCY);
  end

  // lanes outside the node carry KEY_NONE, which sorts after every magnitude
  typedef struct packed {
    logic [KEY_W-1:0]  key;
    logic [LPOS_W-1:0] pos;
  } entry_t;

  typedef entry_t [GROUP-1:0] list_t;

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
  tag_t                           tag_q     [TREE+2];
  logic [LMAG_W-1:0]              mag_q     [2][LANES];
  logic [1:0][LANES-1:0]          hard_q;
  logic [LANES-1:0]               lanes;
  entry_t [VALUES-1:0]            value     [2];
  logic                           beat_par;
  list_t                          tree_q    [TREE+1][2][GROUPS];
  logic [TREE:0]                  par_q;

  tag_t                           in_tag;
  list_t                          fresh     [2];
  list_t                          run_d     [2];
  list_t                          run_q     [2];
  logic                           run_par_q;
  path_t                          run_path_q;
  op_e                            run_op_q;
  stage_t                         run_stage_q;
  logic                           run_done_q;

  list_t                          upper;
  list_t                          merged;
  logic [PAD:0]                   res_valid_q;
  node_res_t                      res_q     [PAD+1];

  // rank by compares of every pair, an equal key counting as ahead when its index is lower
  function automatic list_t sort_group(input entry_t [GROUP-1:0] group);
    logic [GROUP-1:0][GROUP-1:0] ahead;
    logic [GROUP_W-1:0]          rank;
    list_t                       sorted;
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

  // lowest GROUP of two sorted lists, the left one holding the lower indices and winning ties.
  // An entry lands at its own rank plus the other list's entries ahead of it, which is where its
  // row of compares turns, so no pair with i + j past GROUP is compared.
  function automatic list_t merge_lists(input list_t left, input list_t right);
    logic [GROUP-1:0][GROUP-1:0] right_ahead;
    list_t                       merged_list;
    right_ahead = '0;
    for (int unsigned i = 0; i < GROUP; i++) begin
      for (int unsigned j = 0; i + j < GROUP; j++) begin
        right_ahead[i][j] = right[j].key < left[i].key;
      end
    end
    merged_list = '0;
    for (int unsigned k = 0; k < GROUP; k++) begin
      if (!right_ahead[k][0]) begin
        merged_list[k] = merged_list[k] | left[k];
      end
      if (right_ahead[0][k]) begin
        merged_list[k] = merged_list[k] | right[k];
      end
      for (int unsigned i = 0; i < k; i++) begin
        if (right_ahead[i][k-i-1] && !right_ahead[i][k-i]) begin
          merged_list[k] = merged_list[k] | left[i];
        end
        if (!right_ahead[k-i-1][i] && right_ahead[k-i][i]) begin
          merged_list[k] = merged_list[k] | right[i];
        end
      end
    end
    return merged_list;
  endfunction

  // beat tags
  assign take = list_i && beat_c3_i.valid && (beat_c3_i.op inside {OP_RATE1, OP_SPC});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < TREE + 2; k++) begin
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
      for (int unsigned k = 1; k < TREE + 2; k++) begin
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
        value[h][v] = '{key: KEY_NONE, pos: LPOS_W'(v)};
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
    for (int unsigned l = 1; l <= TREE; l++) begin
      par_q[l] <= par_q[l-1];
    end

    if (tag_q[0].valid) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          tree_q[0][h][g] <= sort_group(value[h][g*GROUP+:GROUP]);
        end
      end
    end

    // c5 on: merge levels, groups of the lower lanes on the left
    for (int unsigned l = 1; l <= TREE; l++) begin
      if (tag_q[l].valid) begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned i = 0; i < (GROUPS >> l); i++) begin
            tree_q[l][h][i] <= merge_lists(tree_q[l-1][h][2*i], tree_q[l-1][h][2*i+1]);
          end
        end
      end
    end
  end

  // running lists, one per half, where the earlier beats hold the lower indices
  assign in_tag = tag_q[TREE+1];

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      fresh[h] = tree_q[TREE][h][0];
      for (int unsigned k = 0; k < GROUP; k++) begin
        fresh[h][k].pos = (LPOS_W'(in_tag.word) << LANES_LOG2) | tree_q[TREE][h][0][k].pos;
      end
      run_d[h] = in_tag.first ? fresh[h] : merge_lists(run_q[h], fresh[h]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_tag.valid) begin
      run_q       <= run_d;
      run_par_q   <= (in_tag.first ? 1'b0 : run_par_q) ^ par_q[TREE];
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
  always_comb begin
    upper = run_q[1];
    for (int unsigned k = 0; k < GROUP; k++) begin
      upper[k].pos = run_q[1][k].pos | (LPOS_W'(1) << (run_stage_q - 1'b1));
    end
    merged = merge_lists(run_q[0], upper);
  end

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

  always_ff @(posedge clk_i) begin
    if (run_done_q) begin
      res_q[0]        <= '0;
      res_q[0].path   <= run_path_q;
      res_q[0].op     <= run_op_q;
      res_q[0].parity <= run_par_q;
      for (int unsigned k = 0; k < GROUP; k++) begin
        res_q[0].lrb[k] <= '{pos: merged[k].pos, mag: merged[k].key[LMAG_W-1:0]};
      end
    end
    for (int unsigned k = 1; k <= PAD; k++) begin
      if (res_valid_q[k-1]) begin
        res_q[k] <= res_q[k-1];
      end
    end
  end

  always_comb begin
    res_o       = res_q[PAD];
    res_o.valid = res_valid_q[PAD];
  end

`ifdef PCP_ASSERTIONS_ON
  function automatic logic ascending(input list_t list, input int unsigned count);
    for (int unsigned k = 0; k + 1 < GROUP; k++) begin
      if (k + 1 < count && {list[k].key, list[k].pos} >= {list[k+1].key, list[k+1].pos}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // the first min(GROUP, N_v) entries are positions of the node
  function automatic logic in_node(input list_t list, input stage_t stage);
    for (int unsigned k = 0; k < GROUP; k++) begin
      if (k < (1 << stage) && (list[k].key[LMAG_W] || 32'(list[k].pos) >= (1 << stage))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic beat_sorted;
  logic running_sorted;
  logic result_sorted;

  assign beat_sorted    = ascending(fresh[0], GROUP) && ascending(fresh[1], GROUP);
  assign running_sorted = ascending(run_q[0], GROUP) && ascending(run_q[1], GROUP);
  assign result_sorted  = ascending(merged, 1 << run_stage_q) && in_node(merged, run_stage_q);

  `PCP_ASSERT(lrb_beat_sorted_a, in_tag.valid |-> beat_sorted, clk_i, rst_ni)
  `PCP_ASSERT(lrb_running_sorted_a, run_done_q |-> running_sorted, clk_i, rst_ni)
  `PCP_ASSERT(lrb_result_sorted_a, run_done_q |-> result_sorted, clk_i, rst_ni)
  `PCP_ASSERT(lrb_stage_a,
              take |-> (beat_c3_i.stage >= 1 && beat_c3_i.stage <= stage_t'(LIST_N_MAX_LOG2)),
              clk_i, rst_ni)
  `PCP_COVER(lrb_multi_beat_c, in_tag.valid && in_tag.last && !in_tag.first, clk_i, rst_ni)
  `PCP_COVER(lrb_back_to_back_c, run_done_q && in_tag.valid && in_tag.first, clk_i, rst_ni)
  `PCP_COVER(lrb_full_c, run_done_q && 32'(run_stage_q) >= $clog2(GROUP), clk_i, rst_ni)
  `PCP_COVER(lrb_full_tie_c, run_done_q && merged[GROUP-1].key == merged[GROUP-2].key, clk_i,
             rst_ni)
`endif

endmodule

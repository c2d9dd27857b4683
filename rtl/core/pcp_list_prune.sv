`include "pcp_assert.svh"

module pcp_list_prune
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  parameter int unsigned METRIC_W = PM_W,
  localparam int unsigned CANDS = 2 * L_MAX,
  localparam int unsigned CAND_W = $clog2(CANDS),
  localparam int unsigned RANK_W = $clog2(CANDS)
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // step cycles: compare, then rank at short lists, or count, rank and select at long lists
  input  logic                                compare_i,
  input  logic                                rank_short_i,
  input  logic                                count_i,
  input  logic                                rank_i,
  input  logic                                select_i,
  input  active_t                             keep_i,

  // candidates, stable from the compare cycle to the end of the step
  input  logic [CANDS-1:0][METRIC_W-1:0]      metric_i,
  input  logic [CANDS-1:0]                    valid_i,

  // survivors by rank, from the cycle after the rank or select cycle
  output logic [L_MAX-1:0][CAND_W-1:0]        origin_o,
  output logic [L_MAX-1:0][METRIC_W-1:0]      metric_o
);

  localparam int unsigned PAIRS = CANDS * (CANDS - 1) / 2;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = CANDS / GROUP;
  localparam int unsigned PART_W = $clog2(GROUP + 1);
  localparam int unsigned SHORT_L = 1 << LIST_SHORT_LOG2;
  localparam int unsigned SHORT_CANDS = 2 * SHORT_L;
  localparam int unsigned SHORT_RANK_W = $clog2(SHORT_CANDS);

  // pair (c, d) with c below d
  function automatic int unsigned pair(input int unsigned c, input int unsigned d);
    return c * CANDS - c * (c + 1) / 2 + d - c - 1;
  endfunction

  // compare: lower_q of pair (c, d) is set when c has the lower key (metric, index)
  logic [PAIRS-1:0] lower_d;
  logic [PAIRS-1:0] lower_q;

  for (genvar c = 0; c < CANDS; c++) begin : g_compare
    for (genvar d = c + 1; d < CANDS; d++) begin : g_pair
      assign lower_d[pair(c, d)] = metric_i[c] <= metric_i[d];
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_i) begin
      lower_q <= lower_d;
    end
  end

  // beaten[c][d]: candidate d is valid and has the lower key
  logic [CANDS-1:0][CANDS-1:0] beaten;

  for (genvar c = 0; c < CANDS; c++) begin : g_beaten
    always_comb begin
      for (int unsigned d = 0; d < CANDS; d++) begin
        if (d == c) begin
          beaten[c][d] = 1'b0;
        end else if (d > c) begin
          beaten[c][d] = valid_i[d] && !lower_q[pair(c, d)];
        end else begin
          beaten[c][d] = valid_i[d] && lower_q[pair(d, c)];
        end
      end
    end
  end

  // long lists: counts of 16 comparisons, their sum, then the select
  logic [CANDS-1:0][GROUPS-1:0][PART_W-1:0] part_d;
  logic [CANDS-1:0][GROUPS-1:0][PART_W-1:0] part_q;
  logic [CANDS-1:0][RANK_W-1:0]             rank_d;
  logic [CANDS-1:0][RANK_W-1:0]             rank_q;
  logic [CANDS-1:0]                         survives_d;
  logic [CANDS-1:0]                         survives_q;

  for (genvar c = 0; c < CANDS; c++) begin : g_count
    always_comb begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        part_d[c][g] = '0;
        for (int unsigned d = g * GROUP; d < (g + 1) * GROUP; d++) begin
          part_d[c][g] = part_d[c][g] + PART_W'(beaten[c][d]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_i) begin
      part_q <= part_d;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CANDS; c++) begin
      logic [RANK_W:0] sum;
      sum = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        sum = sum + (RANK_W + 1)'(part_q[c][g]);
      end
      rank_d[c]     = RANK_W'(sum);
      survives_d[c] = valid_i[c] && (sum < (RANK_W + 1)'(keep_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_i) begin
      rank_q     <= rank_d;
      survives_q <= survives_d;
    end
  end

  logic [L_MAX-1:0][CANDS-1:0]    pick;
  logic [L_MAX-1:0][CAND_W-1:0]   origin_long;
  logic [L_MAX-1:0][METRIC_W-1:0] metric_long;

  for (genvar r = 0; r < L_MAX; r++) begin : g_select
    always_comb begin
      origin_long[r] = '0;
      metric_long[r] = '0;
      for (int unsigned c = 0; c < CANDS; c++) begin
        pick[r][c]     = survives_q[c] && (rank_q[c] == RANK_W'(r));
        origin_long[r] = origin_long[r] | (pick[r][c] ? CAND_W'(c) : '0);
        metric_long[r] = metric_long[r] | (pick[r][c] ? metric_i[c] : '0);
      end
    end
  end

  // short lists: the first 16 candidates counted and selected in one cycle
  logic [SHORT_CANDS-1:0][SHORT_RANK_W-1:0] rank_short;
  logic [SHORT_CANDS-1:0]                   survives_short;
  logic [SHORT_L-1:0][SHORT_CANDS-1:0]      pick_short;
  logic [L_MAX-1:0][CAND_W-1:0]             origin_short;
  logic [L_MAX-1:0][METRIC_W-1:0]           metric_short;

  always_comb begin
    for (int unsigned c = 0; c < SHORT_CANDS; c++) begin
      rank_short[c] = '0;
      for (int unsigned d = 0; d < SHORT_CANDS; d++) begin
        rank_short[c] = rank_short[c] + SHORT_RANK_W'(beaten[c][d]);
      end
      survives_short[c] = valid_i[c] && ((ACTIVE_W + 1)'(rank_short[c]) < (ACTIVE_W + 1)'(keep_i));
    end

    origin_short = '0;
    metric_short = '0;
    for (int unsigned r = 0; r < SHORT_L; r++) begin
      for (int unsigned c = 0; c < SHORT_CANDS; c++) begin
        pick_short[r][c] = survives_short[c] && (rank_short[c] == SHORT_RANK_W'(r));
        origin_short[r]  = origin_short[r] | (pick_short[r][c] ? CAND_W'(c) : '0);
        metric_short[r]  = metric_short[r] | (pick_short[r][c] ? metric_i[c] : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_short_i) begin
      origin_o <= origin_short;
      metric_o <= metric_short;
    end else if (select_i) begin
      origin_o <= origin_long;
      metric_o <= metric_long;
    end
  end

  // checks
  for (genvar r = 0; r < L_MAX; r++) begin : g_pick_check
    `PCP_ASSERT_ONEHOT0(pick_onehot_a, select_i ? pick[r] : '0, clk_i, rst_ni)
    `PCP_ASSERT(pick_present_a, !(select_i && ACTIVE_W'(r) < keep_i) || (pick[r] != '0), clk_i,
                rst_ni)
  end

  for (genvar r = 0; r < SHORT_L; r++) begin : g_pick_short_check
    `PCP_ASSERT_ONEHOT0(pick_onehot_a, rank_short_i ? pick_short[r] : '0, clk_i, rst_ni)
    `PCP_ASSERT(pick_present_a, !(rank_short_i && ACTIVE_W'(r) < keep_i) || (pick_short[r] != '0),
                clk_i, rst_ni)
  end

  `PCP_ASSERT(short_range_a,
              !rank_short_i || (valid_i[CANDS-1:SHORT_CANDS] == '0 && keep_i <= ACTIVE_W'(SHORT_L)),
              clk_i, rst_ni)
  `PCP_ASSERT(one_mode_a, !(rank_short_i && (count_i || rank_i || select_i)), clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // survivors against a direct comparison of keys, in the cycle after the ranking
  logic             check_q;
  logic             lowest_ok;
  logic [CANDS-1:0] kept;

  function automatic logic key_less(input logic [METRIC_W-1:0] metric_a, input int unsigned index_a,
                                    input logic [METRIC_W-1:0] metric_b,
                                    input int unsigned index_b);
    return (metric_a < metric_b) || ((metric_a == metric_b) && (index_a < index_b));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= rank_short_i || select_i;
    end
  end

  always_comb begin
    lowest_ok = 1'b1;
    kept      = '0;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (ACTIVE_W'(r) < keep_i) begin
        kept[origin_o[r]] = 1'b1;
        if (!valid_i[origin_o[r]] || metric_o[r] != metric_i[origin_o[r]]) begin
          lowest_ok = 1'b0;
        end
        if (r > 0 && !key_less(
            metric_i[origin_o[r-1]], int'(origin_o[r-1]), metric_i[origin_o[r]], int'(origin_o[r])
          )) begin
          lowest_ok = 1'b0;
        end
      end
    end
    for (int unsigned c = 0; c < CANDS; c++) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (valid_i[c] && !kept[c] && ACTIVE_W'(r) < keep_i && !key_less(
            metric_i[origin_o[r]], int'(origin_o[r]), metric_i[c], c
          )) begin
          lowest_ok = 1'b0;
        end
      end
    end
  end

  `PCP_ASSERT(survivors_lowest_a, !check_q || lowest_ok, clk_i, rst_ni)
  `PCP_ASSERT(
    keep_range_a,
    !(rank_short_i || rank_i) || (keep_i != '0 && (ACTIVE_W + 1)'(keep_i) <= (ACTIVE_W + 1)'($countones
    (valid_i))), clk_i, rst_ni)
`endif

endmodule

`include "pcp_assert.svh"

module pcp_list_order
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,

  // the metrics or the active count change at the end of this cycle
  input  logic              update_i,
  input  pm_t [L_MAX-1:0]   metric_i,
  input  active_t           active_i,

  // paths by rank, key (metric, path index), inactive paths last
  output path_t [L_MAX-1:0] order_o,
  output logic              valid_o
);

  localparam int unsigned PAIRS = L_MAX * (L_MAX - 1) / 2;

  // pair (p, q) with p below q
  function automatic int unsigned pair(input int unsigned p, input int unsigned q);
    return p * L_MAX - p * (p + 1) / 2 + q - p - 1;
  endfunction

  // comparisons: lower_q of pair (p, q) is set when p comes first
  logic [PAIRS-1:0] lower_d;
  logic [PAIRS-1:0] lower_q;

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      for (int unsigned q = p + 1; q < L_MAX; q++) begin
        logic p_active;
        logic q_active;
        p_active            = ACTIVE_W'(p) < active_i;
        q_active            = ACTIVE_W'(q) < active_i;
        lower_d[pair(p, q)] = !q_active || (p_active && metric_i[p] <= metric_i[q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lower_q <= lower_d;
  end

  // rank by count and place
  path_t [L_MAX-1:0] rank;
  path_t [L_MAX-1:0] order_d;

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      rank[p] = '0;
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (q < p) begin
          rank[p] = rank[p] + PATH_W'(lower_q[pair(q, p)]);
        end else if (q > p) begin
          rank[p] = rank[p] + PATH_W'(!lower_q[pair(p, q)]);
        end
      end
    end
    for (int unsigned r = 0; r < L_MAX; r++) begin
      order_d[r] = '0;
      for (int unsigned p = 0; p < L_MAX; p++) begin
        order_d[r] = order_d[r] | ((rank[p] == PATH_W'(r)) ? PATH_W'(p) : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    order_o <= order_d;
  end

  // the order trails the metrics by two cycles
  logic [1:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '1;
    end else begin
      stale_q <= {stale_q[0], update_i};
    end
  end

  assign valid_o = (stale_q == '0);

`ifdef PCP_ASSERTIONS_ON
  // a valid order is a permutation sorted by key over the active paths
  logic order_ok;

  always_comb begin
    logic [L_MAX-1:0] seen;
    seen     = '0;
    order_ok = 1'b1;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      seen[order_o[r]] = 1'b1;
      if (r > 0 && ACTIVE_W'(r) < active_i) begin
        if (metric_i[order_o[r-1]] > metric_i[order_o[r]] ||
            (metric_i[order_o[r-1]] == metric_i[order_o[r]] && order_o[r-1] > order_o[r])) begin
          order_ok = 1'b0;
        end
      end
      if (ACTIVE_W'(r) < active_i && ACTIVE_W'(order_o[r]) >= active_i) begin
        order_ok = 1'b0;
      end
    end
    if (seen != '1) begin
      order_ok = 1'b0;
    end
  end

  `PCP_ASSERT(order_sorted_a, !valid_o || order_ok, clk_i, rst_ni)
`endif

endmodule

// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_list_sort_props
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  parameter int unsigned  METRIC_W = 3,
  parameter int unsigned  SPAN     = 2 * L_MAX,
  parameter int unsigned  KEEP_MAX = L_MAX,
  localparam int unsigned CANDS    = 2 * L_MAX,
  localparam int unsigned CAND_W   = $clog2(CANDS),
  localparam int unsigned SHORT_L  = 1 << LIST_SHORT_LOG2
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           long_i,
  input  logic [CANDS-1:0][METRIC_W-1:0] metric_i,
  input  logic [CANDS-1:0]               valid_i,
  input  active_t                        keep_i,
  output logic [2:0]                     cycle_o,
  output logic                           long_o
);

  // the cycles of a candidate step as the list manager runs them, 4 at short lists and 6 at
  // long lists; the mode of the next step is taken at the end of each step
  logic [2:0] cycle_q;
  logic       long_q;
  logic [2:0] last;

  assign last = long_q ? 3'(CAND_CYCLES_LONG - 1) : 3'(CAND_CYCLES_SHORT - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      long_q  <= 1'b0;
    end else if (cycle_q >= last) begin
      cycle_q <= '0;
      long_q  <= long_i;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign cycle_o = cycle_q;
  assign long_o  = long_q;

  logic compare;
  logic rank_short;
  logic count;
  logic rank;
  logic select;
  logic check;

  assign compare    = (cycle_q == 3'd1);
  assign rank_short = !long_q && (cycle_q == 3'd2);
  assign count      = long_q && (cycle_q == 3'd2);
  assign rank       = long_q && (cycle_q == 3'd3);
  assign select     = long_q && (cycle_q == 3'd4);
  assign check      = (cycle_q == last);

  logic [L_MAX-1:0][CAND_W-1:0]   origin;
  logic [L_MAX-1:0][METRIC_W-1:0] surv_metric;

  pcp_list_prune #(
    .METRIC_W(METRIC_W)
  ) u_prune (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .compare_i    (compare),
    .rank_short_i (rank_short),
    .count_i      (count),
    .rank_i       (rank),
    .select_i     (select),
    .keep_i       (keep_i),
    .metric_i     (metric_i),
    .valid_i      (valid_i),
    .origin_o     (origin),
    .metric_o     (surv_metric)
  );

  // the candidates load at the end of the first cycle and the count of paths changes at the end
  // of the last, so the inputs hold from the second cycle to the last
  logic [CANDS-1:0][METRIC_W-1:0] metric_prev_q;
  logic [CANDS-1:0]               valid_prev_q;
  active_t                        keep_prev_q;
  logic                           inputs_held;
  logic                           inputs_ok;

  always_ff @(posedge clk_i) begin
    metric_prev_q <= metric_i;
    valid_prev_q  <= valid_i;
    keep_prev_q   <= keep_i;
  end

  assign inputs_held = (cycle_q < 3'd2) ||
                       ((metric_i == metric_prev_q) && (valid_i == valid_prev_q) &&
                        (keep_i == keep_prev_q));

  // every valid pattern at long lists, the first 16 candidates at short lists, and no more than
  // the harness's span and keep at either
  always_comb begin
    logic [CAND_W:0] valid_count;
    valid_count = '0;
    for (int unsigned c = 0; c < CANDS; c++) begin
      valid_count = valid_count + (CAND_W + 1)'(valid_i[c]);
    end
    inputs_ok = (keep_i != '0) && ((CAND_W + 1)'(keep_i) <= valid_count) &&
                (keep_i <= active_t'(L_MAX));
    if (!long_q && ((valid_i[CANDS-1:2*SHORT_L] != '0) || (keep_i > active_t'(SHORT_L)))) begin
      inputs_ok = 1'b0;
    end
    if ((valid_i >> SPAN) != '0 || (keep_i > active_t'(KEEP_MAX))) begin
      inputs_ok = 1'b0;
    end
  end

  // rows that the select filled, as it loaded them
  logic [L_MAX-1:0] filled_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (rank_short) begin
        filled_q[r] <= (r < SHORT_L) && (u_prune.pick_short[r%SHORT_L] != '0);
      end else if (select) begin
        filled_q[r] <= (u_prune.pick[r] != '0);
      end
    end
  end

  // survivors against the keys (metric, index) of the valid candidates: each row's survivor is
  // valid and above the row before it, and no candidate left out has a lower key than a survivor.
  // That every row below keep is filled is a count, kept apart in rows_ok.
  function automatic logic key_less(input logic [METRIC_W-1:0] metric_a,
                                    input int unsigned index_a,
                                    input logic [METRIC_W-1:0] metric_b,
                                    input int unsigned index_b);
    return (metric_a < metric_b) || ((metric_a == metric_b) && (index_a < index_b));
  endfunction

  logic survivors_ok;
  logic rows_ok;

  always_comb begin
    logic [CANDS-1:0] chosen;
    survivors_ok = 1'b1;
    rows_ok      = 1'b1;
    chosen       = '0;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if ((active_t'(r) < keep_i) && filled_q[r]) begin
        chosen[origin[r]] = 1'b1;
      end
    end
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (active_t'(r) < keep_i) begin
        rows_ok = rows_ok && filled_q[r];
        if (filled_q[r]) begin
          if (!valid_i[origin[r]] || (surv_metric[r] != metric_i[origin[r]])) begin
            survivors_ok = 1'b0;
          end
          if ((r > 0) && filled_q[r-1] && !key_less(
              metric_i[origin[r-1]], origin[r-1], metric_i[origin[r]], origin[r]
          )) begin
            survivors_ok = 1'b0;
          end
          for (int unsigned c = 0; c < CANDS; c++) begin
            if (valid_i[c] && !chosen[c] &&
                !key_less(metric_i[origin[r]], origin[r], metric_i[c], c)) begin
              survivors_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // each register of the sorter holds the function of the held inputs from the cycle after its
  // load to the end of the step
  logic compare_ok;
  logic count_ok;
  logic rank_ok;
  logic select_ok;

  assign compare_ok = (cycle_q < 3'd2) || (u_prune.lower_q == u_prune.lower_d);
  assign count_ok   = !long_q || (cycle_q < 3'd3) || (u_prune.part_q == u_prune.part_d);
  assign rank_ok    = !long_q || (cycle_q < 3'd4) ||
                      ((u_prune.rank_q == u_prune.rank_d) &&
                       (u_prune.survives_q == u_prune.survives_d));
  assign select_ok  = !check ||
                      (long_q ? ((origin == u_prune.origin_long) &&
                                 (surv_metric == u_prune.metric_long)) :
                                ((origin == u_prune.origin_short) &&
                                 (surv_metric == u_prune.metric_short)));

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
  inputs_ok_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (cycle_q == 3'd0) || inputs_ok);

  survivors_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !check || survivors_ok);
  rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !check || rows_ok);

  full_long_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    check && long_q && (keep_i == active_t'(L_MAX)) && (valid_i == '1));
  full_short_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    check && !long_q && (keep_i == active_t'(SHORT_L)));
`else
  inputs_ok_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (cycle_q != 3'd0) |-> inputs_ok);

  survivors_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    check |-> survivors_ok);
  rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    check |-> rows_ok);
`endif

  inputs_held_m : assume property (@(posedge clk_i) disable iff (!rst_ni) inputs_held);

  cycle_h : assert property (@(posedge clk_i) disable iff (!rst_ni) cycle_q <= last);
  compare_h : assert property (@(posedge clk_i) disable iff (!rst_ni) compare_ok);
  count_h : assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok);
  rank_h : assert property (@(posedge clk_i) disable iff (!rst_ni) rank_ok);
  select_h : assert property (@(posedge clk_i) disable iff (!rst_ni) select_ok);

endmodule

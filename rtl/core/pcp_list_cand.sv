`include "pcp_assert.svh"

module pcp_list_cand
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  localparam int unsigned CANDS = 2 * L_MAX
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // first cycle of a candidate step
  input  logic                         load_i,
  input  op_e                          op_i,
  input  logic                         first_i,
  input  active_t                      active_i,

  // path state, and the leaf slot's magnitudes at the step's position and at 0
  input  pm_t [L_MAX-1:0]              metric_i,
  input  logic [L_MAX-1:0][LMAG_W-1:0] mag_t_i,
  input  logic [L_MAX-1:0][LMAG_W-1:0] mag_0_i,
  input  logic [L_MAX-1:0]             parity_i,
  input  pen_t [L_MAX-1:0]             pen0_i,
  input  pen_t [L_MAX-1:0]             pen1_i,
  input  logic [L_MAX-1:0]             flipped_i,

  // candidate 2p + b, held until the next step
  output pm_t [CANDS-1:0]              metric_o,
  output logic [CANDS-1:0]             valid_o
);

  localparam int unsigned ADD_W = ((PEN_W > PM_W) ? PEN_W : PM_W) + 1;
  localparam int unsigned SPC_W = ADD_W + 1;

  function automatic pm_t add_sat(input pm_t metric, input pen_t term);
    logic [ADD_W-1:0] sum;
    sum = ADD_W'(metric) + ADD_W'(term);
    return (sum > ADD_W'({PM_W{1'b1}})) ? '1 : PM_W'(sum);
  endfunction

  pm_t [CANDS-1:0]  metric_d;
  logic [CANDS-1:0] valid_d;

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      logic             flip_0;
      logic             lead;
      pm_t              base;
      pen_t             spc_term;
      logic [SPC_W-1:0] spc_sum;
      pm_t              spc_metric;

      // parity correction of an odd SPC path lands with the first step
      lead   = first_i && parity_i[p];
      flip_0 = first_i ? parity_i[p] : flipped_i[p];
      base   = lead ? add_sat(metric_i[p], PEN_W'(mag_0_i[p])) : metric_i[p];

      // q_0 back to its hard decision when it is currently inverted
      spc_term = flip_0 ? PEN_W'(mag_t_i[p]) - PEN_W'(mag_0_i[p]) :
        PEN_W'(mag_t_i[p]) + PEN_W'(mag_0_i[p]);

      // one saturation after both terms, which equals saturating after each because the terms
      // are unsigned
      spc_sum    = SPC_W'(metric_i[p]) + SPC_W'(lead ? mag_0_i[p] : '0) + SPC_W'(spc_term);
      spc_metric = (spc_sum > SPC_W'({PM_W{1'b1}})) ? '1 : PM_W'(spc_sum);

      unique case (op_i)
        OP_RATE1: begin
          metric_d[2*p]   = metric_i[p];
          metric_d[2*p+1] = add_sat(metric_i[p], PEN_W'(mag_t_i[p]));
        end
        OP_SPC: begin
          metric_d[2*p]   = base;
          metric_d[2*p+1] = spc_metric;
        end
        default: begin
          metric_d[2*p]   = add_sat(metric_i[p], pen0_i[p]);
          metric_d[2*p+1] = add_sat(metric_i[p], pen1_i[p]);
        end
      endcase

      valid_d[2*p]   = ACTIVE_W'(p) < active_i;
      valid_d[2*p+1] = ACTIVE_W'(p) < active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= '0;
    end else if (load_i) begin
      valid_o <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      metric_o <= metric_d;
    end
  end

  `PCP_ASSERT(cand_op_a, !load_i || op_i inside {OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC}, clk_i,
              rst_ni)
  `PCP_ASSERT(cand_active_a, !load_i || (active_i != '0 && active_i <= ACTIVE_W'(L_MAX)), clk_i,
              rst_ni)

endmodule

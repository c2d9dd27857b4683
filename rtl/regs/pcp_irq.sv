`include "pcp_assert.svh"

module pcp_irq
  import pcp_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  irq_cause_t set_i,
  input  irq_cause_t clear_i,
  input  irq_cause_t enable_i,
  output irq_cause_t status_o,
  output logic       irq_o
);

  irq_cause_t status_q;
  irq_cause_t status_d;
  logic       irq_q;

  // a cause set in the cycle of its clear stays set
  assign status_d = (status_q & ~clear_i) | set_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q    <= |(status_d & enable_i);
    end
  end

  assign status_o = status_q;
  assign irq_o    = irq_q;

  `PCP_ASSERT(set_wins_a, |set_i |=> ((status_q & $past(set_i)) == $past(set_i)), clk_i, rst_ni)
  `PCP_ASSERT(irq_level_a, irq_o == |($past(status_d) & $past(enable_i)), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(set_known_a, set_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(clear_known_a, clear_i, clk_i, rst_ni)

endmodule

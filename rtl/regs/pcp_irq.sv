`include "pcp_assert.svh"

module pcp_irq
  import pcp_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  irq_cause_t    set_i,
  input  irq_cause_t    clear_i,
  input  irq_cause_t    enable_i,
  input  irq_coalesce_t coalesce_i,
  input  logic          cpl_full_i,
  output irq_cause_t    status_o,
  output logic          irq_o
);

  localparam int unsigned COUNT_W = COALESCE_COUNT_W;
  localparam int unsigned TIME_W = COALESCE_TIMEOUT_W;

  irq_cause_t          status_q;
  irq_cause_t          status_d;
  irq_cause_t          set;
  logic                irq_q;

  // records not yet signalled, and the cycles since the first of them
  logic [COUNT_W-1:0]  waiting_q;
  logic [TIME_W-1:0]   elapsed_q;
  logic [COUNT_W:0]    waiting_next;
  logic                count_hit;
  logic                time_hit;
  logic                full_hit;
  logic                cpl_fire;

  assign waiting_next = (COUNT_W + 1)'(waiting_q) + (COUNT_W + 1)'(set_i.cpl);
  assign count_hit    = (waiting_next != '0) && (waiting_next >= (COUNT_W + 1)'(coalesce_i.count));
  assign time_hit     = (waiting_q != '0) && (coalesce_i.timeout != '0) &&
                        (elapsed_q >= coalesce_i.timeout);
  assign full_hit     = (waiting_next != '0) && cpl_full_i;
  assign cpl_fire     = count_hit || time_hit || full_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      elapsed_q <= '0;
    end else if (cpl_fire) begin
      waiting_q <= '0;
      elapsed_q <= '0;
    end else if (waiting_next != '0) begin
      waiting_q <= COUNT_W'(waiting_next);
      elapsed_q <= (elapsed_q == '1) ? elapsed_q : elapsed_q + 1'b1;
    end
  end

  always_comb begin
    set     = set_i;
    set.cpl = cpl_fire;
  end

  // a cause set in the cycle of its clear stays set
  assign status_d = (status_q & ~clear_i) | set;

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

  `PCP_ASSERT(set_wins_a, |set |=> ((status_q & $past(set)) == $past(set)), clk_i, rst_ni)
  `PCP_ASSERT(irq_level_a, irq_o == |($past(status_d) & $past(enable_i)), clk_i, rst_ni)
  `PCP_ASSERT(every_record_a,
              (coalesce_i.count <= COUNT_W'(1) && waiting_q == '0) |-> (cpl_fire == set_i.cpl),
              clk_i, rst_ni)
  `PCP_ASSERT(idle_timer_a, (waiting_q == '0) |-> (elapsed_q == '0), clk_i, rst_ni)
  `PCP_ASSERT(full_signalled_a, cpl_full_i |=> (waiting_q == '0), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(full_known_a, cpl_full_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(set_known_a, set_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(clear_known_a, clear_i, clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_sel_adapt
  import pcp_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // attempts taken by the selector, again_i for a further attempt of the held job
  input  logic                 take_i,
  input  logic                 again_i,
  input  job_id_t              id_i,
  input  status_e              status_i,
  input  logic                 adaptive_i,
  input  logic                 crc_on_i,
  input  logic [CHASE_T_W-1:0] chase_t_i,
  input  logic [CHASE_J_W-1:0] chase_p_i,
  input  attempts_t            attempts_i,
  input  logic                 chase_ran_i,
  input  logic [CHASE_J_W-1:0] chase_pattern_i,

  // outcome of an attempt that waits for a decision
  input  logic                 end_i,
  input  logic                 retry_i,
  output logic                 owed_o,

  // decision to the core, which holds the next job until it arrives
  output logic                 decide_valid_o,
  input  logic                 decide_ready_i,
  output logic                 decide_retry_o,
  output chase_tag_t           decide_tag_o
);

  logic          owed_q;
  logic          valid_q;
  logic          retry_q;
  logic          waiting_q;
  chase_tag_t    next_q;
  chase_tag_t    tag_q;
  job_id_t       id_q;
  attempts_t     attempts_q;
  logic          follows;
  chase_tag_t    next_tag;

  // same rules as the core, so both sides agree on which attempts wait
  assign follows = attempt_follows(
      status_i, adaptive_i, crc_on_i, chase_t_i, chase_p_i, attempts_i, chase_ran_i, chase_pattern_i
  );
  assign next_tag = next_attempt(adaptive_i, chase_t_i, attempts_i, chase_ran_i, chase_pattern_i);

  // the tag is prepared at take, so a retry decision only loads it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= 1'b0;
      valid_q    <= 1'b0;
      retry_q    <= 1'b0;
      waiting_q  <= 1'b0;
      next_q     <= '0;
      tag_q      <= '0;
      id_q       <= '0;
      attempts_q <= '0;
    end else begin
      if (take_i) begin
        owed_q     <= follows;
        next_q     <= next_tag;
        attempts_q <= attempts_i;
      end else if (end_i || retry_i) begin
        owed_q <= 1'b0;
      end
      if (take_i && !again_i) begin
        id_q <= id_i;
      end

      if (retry_i) begin
        waiting_q <= 1'b1;
        tag_q     <= next_q;
      end else if (again_i) begin
        waiting_q <= 1'b0;
      end

      if (end_i || retry_i) begin
        valid_q <= 1'b1;
        retry_q <= retry_i;
      end else if (decide_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign owed_o         = owed_q;
  assign decide_valid_o = valid_q;
  assign decide_retry_o = retry_q;
  assign decide_tag_o   = tag_q;

`ifdef PCP_ASSERTIONS_ON
  // tags issued to the held job
  logic                 issued_q;
  logic                 adapted_q;
  logic [CHASE_J_W-1:0] last_j_q;
  logic [CHASE_J_W-1:0] chase_p_q;
  logic                 adaptive_issue;
  logic                 pattern_issue;
  logic                 again_ok;
  logic                 again_matches_tag;
  logic [$bits(chase_tag_t):0] decision;

  assign adaptive_issue    = retry_i && !next_q.en;
  assign pattern_issue     = retry_i && next_q.en;
  assign again_ok          = again_i && (status_i == ST_OK);
  assign again_matches_tag = (chase_ran_i == tag_q.en) &&
                             (!tag_q.en || chase_pattern_i == tag_q.j);
  assign decision          = {decide_retry_o, decide_tag_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= 1'b0;
      adapted_q <= 1'b0;
      last_j_q  <= '0;
      chase_p_q <= '0;
    end else if (take_i && !again_i) begin
      issued_q  <= 1'b0;
      adapted_q <= 1'b0;
      chase_p_q <= chase_p_i;
    end else if (pattern_issue) begin
      issued_q <= 1'b1;
      last_j_q <= next_q.j;
    end else if (adaptive_issue) begin
      adapted_q <= 1'b1;
    end
  end
`endif

  // checks
  `PCP_ASSERT_HANDSHAKE(decide_hs_a, decide_valid_o, decide_ready_i, decision, clk_i, rst_ni)
  `PCP_ASSERT(outcome_when_owed_a, !(end_i || retry_i) || (owed_q && !take_i), clk_i, rst_ni)
  `PCP_ASSERT(one_outcome_a, !(end_i && retry_i), clk_i, rst_ni)
  `PCP_ASSERT(decided_before_take_a, !take_i || !owed_q, clk_i, rst_ni)
  `PCP_ASSERT(decision_taken_a, !(end_i || retry_i) || !valid_q, clk_i, rst_ni)
  `PCP_ASSERT(again_when_waiting_a, again_i == (take_i && waiting_q), clk_i, rst_ni)
  `PCP_ASSERT(again_same_job_a, !again_i || id_i == id_q, clk_i, rst_ni)
  `PCP_ASSERT(again_after_decision_a, !again_i || !valid_q, clk_i, rst_ni)
  `PCP_ASSERT(again_attempts_a, !again_ok || attempts_i == attempts_q + 1'b1, clk_i, rst_ni)
  `PCP_ASSERT(again_pattern_a, !again_ok || again_matches_tag, clk_i, rst_ni)
  `PCP_ASSERT(retry_needs_list_a, LIST_EN || !retry_i || next_q.en, clk_i, rst_ni)
  `PCP_ASSERT(adaptive_retry_first_a, !adaptive_issue || (!issued_q && !adapted_q), clk_i, rst_ni)
  `PCP_ASSERT(pattern_order_a, !pattern_issue || (next_q.j == (issued_q ? last_j_q + 1'b1 : '0)),
              clk_i, rst_ni)
  `PCP_ASSERT(pattern_in_range_a, !pattern_issue || next_q.j <= chase_p_q, clk_i, rst_ni)
  `PCP_COVER(retry_c, adaptive_issue, clk_i, rst_ni)
  `PCP_COVER(pattern_c, pattern_issue, clk_i, rst_ni)
  `PCP_COVER(pattern_after_retry_c, pattern_issue && adapted_q, clk_i, rst_ni)
  `PCP_COVER(pass_first_c, end_i, clk_i, rst_ni)
  `PCP_COVER(again_aborted_c, again_i && status_i == ST_ABORTED, clk_i, rst_ni)

endmodule

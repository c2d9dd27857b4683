`include "pcp_assert.svh"

module pcp_sel_adapt
  import pcp_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  // jobs taken by the selector, again_i for the retried attempt of the held job
  input  logic       take_i,
  input  logic       again_i,
  input  job_id_t    id_i,
  input  status_e    status_i,
  input  logic       adaptive_i,
  input  logic       crc_on_i,
  input  attempts_t  attempts_i,
  input  logic [3:0] list_used_i,

  // outcome of a first attempt
  input  logic       end_i,
  input  logic       retry_i,
  output logic       first_o,

  // decision to the core, which holds the next job until it arrives
  output logic       decide_valid_o,
  input  logic       decide_ready_i,
  output logic       decide_retry_o,
  output chase_tag_t decide_tag_o
);

  assign decide_tag_o = '0;

  logic    first_q;
  logic    valid_q;
  logic    retry_q;
  logic    waiting_q;
  job_id_t id_q;
  logic    first_in;

  // an attempt at L = 1 of an adaptive job with a crc can still retry
  assign first_in = LIST_EN && status_i == ST_OK && adaptive_i && crc_on_i && attempts_i == attempts_t'(1) &&
                    list_used_i == 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q   <= 1'b0;
      valid_q   <= 1'b0;
      retry_q   <= 1'b0;
      waiting_q <= 1'b0;
      id_q      <= '0;
    end else begin
      if (take_i) begin
        first_q <= !again_i && first_in;
      end else if (end_i || retry_i) begin
        first_q <= 1'b0;
      end
      if (take_i && !again_i) begin
        id_q <= id_i;
      end

      if (retry_i) begin
        waiting_q <= 1'b1;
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

  assign first_o        = first_q;
  assign decide_valid_o = valid_q;
  assign decide_retry_o = retry_q;

  // checks
  `PCP_ASSERT_HANDSHAKE(decide_hs_a, decide_valid_o, decide_ready_i, decide_retry_o, clk_i, rst_ni)
  `PCP_ASSERT(outcome_of_first_a, !(end_i || retry_i) || (first_q && !take_i), clk_i, rst_ni)
  `PCP_ASSERT(one_outcome_a, !(end_i && retry_i), clk_i, rst_ni)
  `PCP_ASSERT(decision_taken_a, !(end_i || retry_i) || !valid_q, clk_i, rst_ni)
  `PCP_ASSERT(again_when_waiting_a, again_i == (take_i && waiting_q), clk_i, rst_ni)
  `PCP_ASSERT(again_same_job_a, !again_i || id_i == id_q, clk_i, rst_ni)
  `PCP_ASSERT(again_after_decision_a, !again_i || !valid_q, clk_i, rst_ni)
  `PCP_ASSERT(again_attempts_a, !(again_i && status_i == ST_OK) || attempts_i == attempts_t'(2),
              clk_i, rst_ni)
  `PCP_ASSERT(no_retry_without_list_a, LIST_EN || !(first_q || waiting_q), clk_i, rst_ni)
  `PCP_COVER(retry_c, retry_i, clk_i, rst_ni)
  `PCP_COVER(pass_first_c, end_i, clk_i, rst_ni)
  `PCP_COVER(again_aborted_c, again_i && status_i == ST_ABORTED, clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_sel_path
  import pcp_pkg::*;
  import pcp_core_pkg::path_t;
(
  input  logic              clk_i,
  input  logic              rst_ni,

  // a new job or retried attempt starts at rank 0
  input  logic              take_i,
  input  logic [LIST_W-1:0] paths_i,
  input  logic              crc_on_i,

  // a pattern attempt that has not passed checks its paths without writing them
  input  logic              quiet_i,

  // outcome of the crc check of the current pass
  input  logic              check_done_i,
  input  logic              match_i,
  input  logic              aborted_i,
  input  logic              hold_i,

  output path_t             rank_o,
  output logic              retry_o,
  output logic              final_pass_o,
  output logic              restart_o,
  output logic              rewrite_o
);

  localparam int unsigned LATE_RANK = 8;

  path_t rank_q;
  logic  retry_q;
  logic  last_rank;

  // the paths are tried in rank order until one passes the crc, then rank 0 once more
  // a quiet attempt stops after its last rank, and reads a passing rank again to write it
  assign last_rank    = (paths_i <= LIST_W'(1)) || (32'(rank_q) + 1 >= 32'(paths_i));
  assign final_pass_o = quiet_i ? (!crc_on_i || last_rank) :
                                  ((paths_i <= LIST_W'(1)) || !crc_on_i || retry_q);
  assign rewrite_o    = check_done_i && quiet_i && crc_on_i && match_i && !aborted_i;
  assign restart_o    = rewrite_o || (check_done_i && !final_pass_o && !match_i && !aborted_i);
  assign rank_o       = rank_q;
  assign retry_o      = retry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q  <= '0;
      retry_q <= 1'b0;
    end else if (take_i) begin
      rank_q  <= '0;
      retry_q <= 1'b0;
    end else if (restart_o && !rewrite_o && !hold_i) begin
      if (32'(rank_q) + 1 < 32'(paths_i)) begin
        rank_q <= rank_q + 1'b1;
      end else begin
        rank_q  <= '0;
        retry_q <= 1'b1;
      end
    end
  end

  `PCP_ASSERT(quiet_no_retry_a, !(quiet_i && retry_q), clk_i, rst_ni)
  `PCP_ASSERT(rank_below_paths_a,
              !check_done_i || (paths_i <= LIST_W'(1)) || (LIST_W'(rank_q) < paths_i), clk_i,
              rst_ni)
  `PCP_ASSERT(single_path_rank_a, !check_done_i || (paths_i > LIST_W'(1)) || (rank_q == '0), clk_i,
              rst_ni)
  `PCP_COVER(rewrite_c, rewrite_o, clk_i, rst_ni)
  `PCP_COVER(rewrite_later_rank_c, rewrite_o && rank_q != '0, clk_i, rst_ni)
  `PCP_COVER(list_retry_c, restart_o && !retry_q && 32'(rank_q) + 1 == 32'(paths_i), clk_i, rst_ni)
  `PCP_COVER(all_paths_checked_c,
             check_done_i && !retry_q && (paths_i == LIST_W'(L_MAX)) && (32'(rank_q) == L_MAX - 1),
             clk_i, rst_ni)
  `PCP_COVER(late_rank_passes_c,
             check_done_i && crc_on_i && match_i && !retry_q && (32'(rank_q) >= LATE_RANK), clk_i,
             rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_dma_rr #(
  parameter int unsigned N = 4,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic [N-1:0]       req_i,
  input  logic               advance_i,
  output logic [N-1:0]       grant_o,
  output logic [INDEX_W-1:0] index_o
);

  logic [N-1:0] above_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  // lowest request above the last grant, else the lowest request
  assign masked  = req_i & above_q;
  assign pick    = (masked != '0) ? masked : req_i;
  assign grant_o = pick & (~pick + 1'b1);

  always_comb begin
    index_o = '0;
    for (int i = 0; i < int'(N); i++) begin
      if (grant_o[i]) begin
        index_o = INDEX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (advance_i && (req_i != '0)) begin
      above_q <= ~((grant_o << 1) - 1'b1);
    end
  end

  `PCP_ASSERT_ONEHOT0(grant_onehot_a, grant_o, clk_i, rst_ni)
  `PCP_ASSERT(grant_req_a, (grant_o & ~req_i) == '0, clk_i, rst_ni)

endmodule

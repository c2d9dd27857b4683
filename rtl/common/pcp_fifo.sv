`include "pcp_assert.svh"

module pcp_fifo #(
  parameter type         data_t = logic [7:0],
  parameter int unsigned DEPTH  = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             flush_i,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  data_t            in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output data_t            out_data_o,
  output logic [CNT_W-1:0] count_o
);

  data_t            mem_q [DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             pop;

  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;

  // the read compares the pointer with each entry in turn, so that no index can pass the end of a
  // depth that is not a power of two
  always_comb begin
    out_data_o = mem_q[0];
    for (int i = 1; i < int'(DEPTH); i++) begin
      if (rd_ptr_q == PTR_W'(i)) begin
        out_data_o = mem_q[i];
      end
    end
  end

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  if (DEPTH + 1 < (1 << CNT_W)) begin : g_count_check
    `PCP_ASSERT(count_range_a, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  end
  `PCP_ASSERT(ptr_consistent_a,
              (count_q == '0 || count_q == CNT_W'(DEPTH)) == (wr_ptr_q == rd_ptr_q), clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(in_hs_a, in_valid_i, in_ready_o || flush_i, in_data_i, clk_i, rst_ni)

endmodule

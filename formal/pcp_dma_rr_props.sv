// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_dma_rr_props #(
  localparam int unsigned N       = 4,
  localparam int unsigned INDEX_W = $clog2(N),
  localparam int unsigned WAIT_W  = $clog2(N + 1)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic [N-1:0] req_i,
  input  logic         advance_i,
  output logic [N-1:0] grant_o,
  output logic [N-1:0] long_wait_o
);

  logic [INDEX_W-1:0] index;

  pcp_dma_rr #(
    .N (N)
  ) u_rr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_i),
    .advance_i (advance_i),
    .grant_o   (grant_o),
    .index_o   (index)
  );

  // a grant is taken when advance_i meets a request
  logic granted;

  assign granted = advance_i && (req_i != '0);

  // grants taken by others while a requester holds its request
  logic [N-1:0][WAIT_W-1:0] wait_q;

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (granted && grant_o[i])) begin
        wait_q[i] <= '0;
      end else if (granted && (wait_q[i] != WAIT_W'(N))) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    assign long_wait_o[i] = (wait_q[i] == WAIT_W'(N - 1));
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  grant_onehot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o & (grant_o - 1'b1)) == '0);
  grant_req_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o & ~req_i) == '0);
  grant_any_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i == '0) || (grant_o != '0));
  index_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o == '0) || (grant_o == (N'(1) << index)));

  for (genvar i = 0; i < N; i++) begin : g_progress
    progress_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q[i] < WAIT_W'(N));
    long_wait_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      long_wait_o[i] && granted && grant_o[i]);
  end
`else
  grant_onehot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant_o));
  grant_req_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o & ~req_i) == '0);
  grant_any_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i != '0) |-> (grant_o != '0));
  index_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o != '0) |-> (grant_o == (N'(1) << index)));

  // never N grants in a row to others while one requester waits
  for (genvar i = 0; i < N; i++) begin : g_progress
    progress_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      not ((req_i[i] && !(granted && grant_o[i])) throughout (granted [-> N])));
  end
`endif

endmodule

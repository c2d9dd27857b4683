// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_fifo_props #(
  localparam int unsigned DEPTH = 4,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             flush_i,
  input  logic             in_valid_i,
  input  logic [7:0]       in_data_i,
  input  logic             out_ready_i,
  input  logic             watch_i,
  output logic             in_ready_o,
  output logic             out_valid_o,
  output logic             watch_pop_o
);

  logic [7:0]       out_data;
  logic [CNT_W-1:0] count;

  pcp_fifo #(
    .data_t (logic [7:0]),
    .DEPTH  (DEPTH)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .in_data_i   (in_data_i),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data),
    .count_o     (count)
  );

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  // entries pushed and not popped
  logic [CNT_W-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // one watched entry and the number of entries ahead of it
  logic             armed_q;
  logic [7:0]       watch_data_q;
  logic [CNT_W-1:0] ahead_q;

  assign watch_pop_o = armed_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      watch_data_q <= '0;
      ahead_q      <= '0;
    end else if (flush_i) begin
      armed_q <= 1'b0;
    end else if (!armed_q) begin
      if (push && watch_i) begin
        armed_q      <= 1'b1;
        watch_data_q <= in_data_i;
        ahead_q      <= held_q - CNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        armed_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  count_range_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count <= CNT_W'(DEPTH));
  count_model_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count == held_q);
  ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q == CNT_W'(DEPTH)) || in_ready_o);
  full_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q != CNT_W'(DEPTH)) || !in_ready_o);
  valid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q == '0) || out_valid_o);
  empty_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q != '0) || !out_valid_o);
  watch_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !armed_q || (ahead_q < held_q));
  watch_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watch_pop_o || (out_data == watch_data_q));

  full_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    held_q == CNT_W'(DEPTH));
  watch_deep_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q && (ahead_q == CNT_W'(DEPTH - 1)));
  watch_pop_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    watch_pop_o);
`else
  count_range_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count <= CNT_W'(DEPTH));
  count_model_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count == held_q);
  ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q != CNT_W'(DEPTH)) |-> in_ready_o);
  full_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q == CNT_W'(DEPTH)) |-> !in_ready_o);
  valid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q != '0) |-> out_valid_o);
  empty_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q == '0) |-> !out_valid_o);
  watch_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> (ahead_q < held_q));
  watch_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_pop_o |-> (out_data == watch_data_q));
`endif

endmodule

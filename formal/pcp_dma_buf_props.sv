// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_dma_buf_props
  import pcp_pkg::*;
#(
  localparam int unsigned DEPTH  = 16,
  localparam int unsigned WIDTH  = 4,
  localparam int unsigned CNT_W  = $clog2(DEPTH + 1),
  localparam int unsigned WAIT_W = 3
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  input  logic [WIDTH-1:0] in_data_i,
  input  logic             out_ready_i,
  input  logic             watch_i,
  output logic             in_ready_o,
  output logic             out_valid_o,
  output logic [CNT_W-1:0] held_o,
  output logic             watch_pop_o,
  output logic             slow_o
);

  logic [WIDTH-1:0] out_data;

  pcp_dma_buf #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .in_data_i   (in_data_i),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data)
  );

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // beats in the buffer, read pipeline and skid buffer together
  logic [CNT_W-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  assign held_o = held_q;

  // one watched beat and the number of beats ahead of it
  logic             armed_q;
  logic [WIDTH-1:0] watch_data_q;
  logic [CNT_W-1:0] ahead_q;

  assign watch_pop_o = armed_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      watch_data_q <= '0;
      ahead_q      <= '0;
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

  // cycles in a row with beats held and none offered
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if ((held_q == '0) || out_valid_o) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign slow_o = (wait_q == WAIT_W'(RAM_RD_LAT + 1));

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // the channel sends only beats it holds credit for
  credit_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !in_valid_i || (held_q < CNT_W'(DEPTH)));

  ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q == CNT_W'(DEPTH)) || in_ready_o);
  skid_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_buf.pipe_q[RAM_RD_LAT-1] || u_buf.skid_ready);
  valid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid_o || (held_q != '0));
  watch_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !armed_q || (ahead_q < held_q));
  watch_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watch_pop_o || (out_data == watch_data_q));
  progress_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o || (wait_q < WAIT_W'(RAM_RD_LAT + 1)));

  slow_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    slow_o);
  watch_deep_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q && (ahead_q == CNT_W'(DEPTH - 1)));
  skid_full_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (u_buf.skid_count == 3'd4) && (u_buf.stored_q == CNT_W'(DEPTH - 4)));
  read_held_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (u_buf.skid_claimed == 3'd4) && (u_buf.skid_count != 3'd4) && (u_buf.stored_q != '0));
  watch_pop_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    watch_pop_o && (held_q == CNT_W'(DEPTH)));
`else
  credit_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (held_q < CNT_W'(DEPTH)));

  ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q < CNT_W'(DEPTH)) |-> in_ready_o);
  skid_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_buf.pipe_q[RAM_RD_LAT-1] |-> u_buf.skid_ready);
  valid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (held_q != '0));
  watch_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> (ahead_q < held_q));
  watch_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_pop_o |-> (out_data == watch_data_q));

  // a held beat is offered within the read latency and one cycle of the skid buffer
  progress_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q != '0) |-> ##[0:RAM_RD_LAT + 1] (out_valid_o || (held_q == '0)));
`endif

  // inductive strengthening on the unit's state: where every beat sits, and where the
  // watched beat sits, in order skid buffer, output register, read register, array
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [CNT_W-1:0] skid_held;
  logic [CNT_W-1:0] pipe_held;
  logic [CNT_W-1:0] ram_ahead;
  logic [3:0]       skid_ok;
  logic [DEPTH-1:0] ram_ok;
  logic             out_ok;
  logic             rd_ok;

  assign skid_held = CNT_W'(u_buf.u_skid.count_q);
  assign pipe_held = CNT_W'(u_buf.pipe_q[0]) + CNT_W'(u_buf.pipe_q[1]);
  assign ram_ahead = ahead_q - skid_held - pipe_held;

  // the array index is taken modulo its depth
  logic unused_ahead;

  assign unused_ahead = ram_ahead[CNT_W-1];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      skid_ok[k] = !(armed_q && (ahead_q < skid_held) &&
                     (2'(u_buf.u_skid.rd_ptr_q + 2'(ahead_q)) == 2'(k))) ||
                   (u_buf.u_skid.mem_q[k] == watch_data_q);
    end
    for (int k = 0; k < int'(DEPTH); k++) begin
      ram_ok[k] = !(armed_q && (ahead_q >= skid_held + pipe_held) &&
                    (PTR_W'(u_buf.rd_ptr_q + PTR_W'(ram_ahead)) == PTR_W'(k))) ||
                  (u_buf.u_ram.g_flops.mem_q[k] == watch_data_q);
    end
  end

  assign out_ok = !(armed_q && u_buf.pipe_q[1] && (ahead_q == skid_held)) ||
                  (u_buf.u_ram.g_out_reg.out_q == watch_data_q);
  assign rd_ok  = !(armed_q && u_buf.pipe_q[0] &&
                    (ahead_q == skid_held + CNT_W'(u_buf.pipe_q[1]))) ||
                  (u_buf.u_ram.g_flops.rd_q == watch_data_q);

  held_model_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q <= CNT_W'(DEPTH)) && (u_buf.stored_q <= CNT_W'(DEPTH)) &&
    (u_buf.stored_q + skid_held + pipe_held == held_q) &&
    (skid_held + pipe_held <= CNT_W'(4)));
  ptr_model_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_buf.wr_ptr_q == PTR_W'(u_buf.rd_ptr_q + PTR_W'(u_buf.stored_q))) &&
    (u_buf.u_skid.wr_ptr_q == 2'(u_buf.u_skid.rd_ptr_q + 2'(u_buf.u_skid.count_q))) &&
    (u_buf.u_ram.g_out_reg.rd_en_q == u_buf.pipe_q[0]));
  wait_model_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o || ((wait_q == '0) || ((held_q != '0) && (u_buf.pipe_q != '0))) &&
    ((wait_q < WAIT_W'(2)) || u_buf.pipe_q[1]) && (wait_q < WAIT_W'(3)));
  watch_model_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (skid_ok == '1) && (ram_ok == '1) && out_ok && rd_ok);

endmodule

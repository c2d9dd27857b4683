// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_dma_rd_ch_props
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  localparam int unsigned BUF_DEPTH = 128,
  localparam int unsigned HELD_W    = $clog2(BUF_DEPTH + 1) + 1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         req_valid_i,
  input  dma_req_t     req_i,
  input  logic         cancel_i,
  input  logic         beat_ready_i,
  input  logic         hold_i,
  input  logic         burst_grant_i,
  input  logic         fetch_grant_i,
  input  logic         entry_valid_i,
  input  sg_entry_t    entry_i,
  input  logic         entry_err_i,
  input  logic         data_valid_i,
  input  beat_t        data_i,
  input  logic         data_err_i,
  output logic         req_ready_o,
  output logic         beat_valid_o,
  output dma_rd_beat_t beat_o,
  output logic         burst_valid_o,
  output logic         fetch_valid_o,
  output logic         entry_pending_o,
  output logic [HELD_W-1:0] outstanding_o
);

  burst_t burst;
  addr_t  fetch_addr;
  logic   busy;

  pcp_dma_rd_ch #(
    .BUF_DEPTH (BUF_DEPTH)
  ) u_ch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_i         (req_i),
    .cancel_i      (cancel_i),
    .beat_valid_o  (beat_valid_o),
    .beat_ready_i  (beat_ready_i),
    .beat_o        (beat_o),
    .hold_i        (hold_i),
    .burst_valid_o (burst_valid_o),
    .burst_o       (burst),
    .burst_grant_i (burst_grant_i),
    .fetch_valid_o (fetch_valid_o),
    .fetch_addr_o  (fetch_addr),
    .fetch_grant_i (fetch_grant_i),
    .entry_valid_i (entry_valid_i),
    .entry_i       (entry_i),
    .entry_err_i   (entry_err_i),
    .data_valid_i  (data_valid_i),
    .data_i        (data_i),
    .data_err_i    (data_err_i),
    .busy_o        (busy)
  );

  // addresses are not checked here
  logic unused_addr;

  assign unused_addr = ^{burst.addr, burst.shape.first_off, burst.shape.last_off,
                         burst.shape.last, fetch_addr, busy};

  // beats granted on the read address channel and not yet returned
  logic [HELD_W-1:0] outstanding_q;
  logic [HELD_W-1:0] granted_beats;

  assign granted_beats = burst_grant_i ? HELD_W'(burst.shape.len) + 1'b1 : '0;

  // beats returned and not yet taken from the channel buffer
  logic [HELD_W-1:0] held_q;

  // one scatter-list entry fetch at a time
  logic entry_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q   <= '0;
      held_q          <= '0;
      entry_pending_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + granted_beats - HELD_W'(data_valid_i);
      held_q        <= held_q + HELD_W'(data_valid_i) - HELD_W'(u_ch.raw_pop);
      if (fetch_grant_i) begin
        entry_pending_q <= 1'b1;
      end else if (entry_valid_i) begin
        entry_pending_q <= 1'b0;
      end
    end
  end

  assign entry_pending_o = entry_pending_q;
  assign outstanding_o   = outstanding_q;

  logic start;

  assign start = req_valid_i && req_ready_o;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // the arbiters grant only what is asked for, and read data comes only for granted bursts
  grant_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !burst_grant_i || burst_valid_o);
  fetch_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !fetch_grant_i || fetch_valid_o);
  entry_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !entry_valid_i || entry_pending_q);
  data_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !data_valid_i || (outstanding_q != '0));
  req_len_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !start || (req_i.len != '0));

  room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !data_valid_i || u_ch.buf_ready);
  credit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (HELD_W'(u_ch.credit_q) + outstanding_q + held_q == HELD_W'(BUF_DEPTH)) &&
    (outstanding_q <= HELD_W'(BUF_DEPTH)) && (held_q <= HELD_W'(BUF_DEPTH)));
  two_bursts_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    burst_grant_i && (outstanding_q != '0) && (held_q != '0));
  drained_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && beat_o.last && (beat_o.status == ST_DMA_ERROR) && (held_q == '0));
`else
  grant_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    burst_grant_i |-> burst_valid_o);
  fetch_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_grant_i |-> fetch_valid_o);
  entry_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    entry_valid_i |-> entry_pending_q);
  data_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_i |-> (outstanding_q != '0));
  req_len_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> (req_i.len != '0));

  room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_i |-> u_ch.buf_ready);
  credit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (HELD_W'(u_ch.credit_q) + outstanding_q + held_q == HELD_W'(BUF_DEPTH)) &&
    (outstanding_q <= HELD_W'(BUF_DEPTH)) && (held_q <= HELD_W'(BUF_DEPTH)));
`endif

  // inductive strengthening on the channel buffer's state
  localparam int unsigned PTR_W = $clog2(BUF_DEPTH);

  logic [HELD_W-1:0] buf_held;

  assign buf_held = HELD_W'(u_ch.u_buf.stored_q) + HELD_W'(u_ch.u_buf.u_skid.count_q) +
                    HELD_W'(u_ch.u_buf.pipe_q[0]) + HELD_W'(u_ch.u_buf.pipe_q[1]);

  buf_model_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (buf_held == held_q) && (HELD_W'(u_ch.u_buf.stored_q) <= HELD_W'(BUF_DEPTH)) &&
    (HELD_W'(u_ch.u_buf.u_skid.count_q) + HELD_W'(u_ch.u_buf.pipe_q[0]) +
     HELD_W'(u_ch.u_buf.pipe_q[1]) <= HELD_W'(4)));
  buf_ptr_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_ch.u_buf.wr_ptr_q == PTR_W'(u_ch.u_buf.rd_ptr_q + PTR_W'(u_ch.u_buf.stored_q))) &&
    (u_ch.u_buf.u_skid.wr_ptr_q ==
     2'(u_ch.u_buf.u_skid.rd_ptr_q + 2'(u_ch.u_buf.u_skid.count_q))) &&
    (u_ch.u_buf.u_ram.g_out_reg.rd_en_q == u_ch.u_buf.pipe_q[0]));

endmodule

`include "pcp_assert.svh"

module pcp_dma_sg
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  // transfer start, and stop after an error or cancel
  input  logic      start_i,
  input  dma_req_t  req_i,
  input  logic      stop_i,

  // entry fetch through the read engine
  output logic      fetch_valid_o,
  output addr_t     fetch_addr_o,
  input  logic      fetch_grant_i,
  input  logic      entry_valid_i,
  // reserved bits of an entry are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  sg_entry_t entry_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      entry_err_i,

  // pieces of the buffer in order
  output logic      piece_valid_o,
  output piece_t    piece_o,
  input  logic      piece_ready_i,

  output logic      dma_error_o,
  output logic      sg_error_o,
  output logic      fail_o,
  output logic      idle_o
);

  localparam int unsigned PIECE_DEPTH = 2;
  localparam int unsigned PIECE_CNT_W = $clog2(PIECE_DEPTH + 1);
  localparam int unsigned ENTRY_OFF_W = $clog2(SG_ENTRY_BYTES);
  localparam int unsigned LIST_SPLIT = AXI_ADDR_W / 2;
  localparam int unsigned LIST_LOW_W = LIST_SPLIT - ENTRY_OFF_W;

  logic [AXI_ADDR_W-1:ENTRY_OFF_W] list_q;
  logic      list_carry_q;
  logic [LIST_LOW_W:0] list_low_next;
  xfer_len_t remain_q;
  logic      more_q;
  logic      pending_q;

  logic      entry_valid_q;
  logic      entry_err_q;
  piece_t    entry_q;
  logic      entry_ok;
  logic      entry_covers;
  logic      entry_covers_q;
  logic      entry_fail_q;
  xfer_len_t entry_take;
  xfer_len_t entry_left;

  logic      piece_push;
  piece_t    piece_in;
  logic      piece_room;
  logic      piece_flush;
  logic [PIECE_CNT_W-1:0] piece_count;

  // the next entry is read as soon as the current one has shown no last flag, while the pieces
  // ahead of it leave a slot for it
  assign fetch_valid_o = more_q && !pending_q && !stop_i &&
                         (piece_count < PIECE_CNT_W'(PIECE_DEPTH));
  assign fetch_addr_o  = {list_q, ENTRY_OFF_W'(0)};

  assign entry_covers = (entry_i.len >= remain_q);

  // entries are registered ahead of the length arithmetic, which is too long a path from the
  // read data of a far walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      entry_err_q   <= 1'b0;
      entry_fail_q  <= 1'b0;
    end else begin
      entry_valid_q <= entry_valid_i;
      entry_err_q   <= entry_err_i;
      entry_fail_q  <= entry_valid_i && (entry_err_i || (entry_i.len == '0) ||
                                         (entry_i.last && !entry_covers));
    end
  end

  // the length compare is made as the entry is registered, so that it stays off the piece push.
  // remain_q cannot change between the two cycles, because no entry is taken and no transfer
  // starts while the fetch is pending
  always_ff @(posedge clk_i) begin
    if (entry_valid_i) begin
      entry_q        <= '{addr: entry_i.addr, len: entry_i.len, last: entry_i.last};
      entry_covers_q <= entry_covers;
    end
  end

  assign entry_left = remain_q - entry_q.len;
  assign entry_take = entry_covers_q ? remain_q : entry_q.len;
  assign entry_ok   = entry_valid_q && !stop_i && !entry_err_q && (entry_q.len != '0) &&
                      (entry_covers_q || !entry_q.last);

  assign dma_error_o = entry_valid_q && !stop_i && entry_err_q;
  assign sg_error_o  = entry_valid_q && !stop_i && !entry_err_q &&
                       ((entry_q.len == '0) || (!entry_covers_q && entry_q.last));

  // The failure of the entry is decided beside the length compare and taken from a flop, so that
  // the channel can hold its bursts in the cycle before its status is set with no longer path to
  // the address arbiter.
  assign fail_o = entry_fail_q;

  // pieces in list order
  assign piece_push  = start_i ? !req_i.sg : entry_ok;
  assign piece_in    = start_i ? '{addr: req_i.addr, len: req_i.len, last: 1'b1} :
                                 '{addr: entry_q.addr, len: entry_take, last: entry_covers_q};
  assign piece_flush = stop_i && !start_i;

  pcp_fifo #(
    .data_t (piece_t),
    .DEPTH  (PIECE_DEPTH)
  ) u_pieces (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (piece_flush),
    .in_valid_i  (piece_push),
    .in_ready_o  (piece_room),
    .in_data_i   (piece_in),
    .out_valid_o (piece_valid_o),
    .out_ready_i (piece_ready_i),
    .out_data_o  (piece_o),
    .count_o     (piece_count)
  );

  assign idle_o = !more_q && !pending_q && (piece_count == '0);

  // list address, stepped in two halves
  assign list_low_next = {1'b0, list_q[LIST_SPLIT-1:ENTRY_OFF_W]} + 1'b1;

  // the upper half takes its carry a cycle late to split the long increment. Nothing reads the
  // address in that cycle, because the fetch just granted holds fetch_valid_o low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q       <= '0;
      list_carry_q <= 1'b0;
    end else if (start_i) begin
      list_q       <= req_i.addr[AXI_ADDR_W-1:ENTRY_OFF_W];
      list_carry_q <= 1'b0;
    end else begin
      list_carry_q <= fetch_grant_i && list_low_next[LIST_LOW_W];
      if (fetch_grant_i) begin
        list_q[LIST_SPLIT-1:ENTRY_OFF_W] <= list_low_next[LIST_LOW_W-1:0];
      end
      if (list_carry_q) begin
        list_q[AXI_ADDR_W-1:LIST_SPLIT] <= list_q[AXI_ADDR_W-1:LIST_SPLIT] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
      more_q   <= 1'b0;
    end else begin
      if (start_i) begin
        remain_q <= req_i.len;
        more_q   <= req_i.sg;
      end else if (stop_i) begin
        more_q <= 1'b0;
      end else begin
        if (entry_valid_q) begin
          more_q <= entry_ok && !entry_covers_q;
        end
        if (entry_ok) begin
          remain_q <= entry_covers_q ? '0 : entry_left;
        end
      end
    end
  end

  // an entry read in flight is waited for even after a stop, because its data carries no owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (fetch_grant_i) begin
      pending_q <= 1'b1;
    end else if (entry_valid_q) begin
      pending_q <= 1'b0;
    end
  end

  `PCP_ASSERT(start_idle_a, start_i |-> !pending_q, clk_i, rst_ni)
  `PCP_ASSERT(start_len_a, start_i |-> (req_i.len != '0), clk_i, rst_ni)
  `PCP_ASSERT(grant_valid_a, fetch_grant_i |-> fetch_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(entry_pending_a, entry_valid_i |-> pending_q, clk_i, rst_ni)
  `PCP_ASSERT(entry_single_a, entry_valid_i |-> !entry_valid_q, clk_i, rst_ni)
  `PCP_ASSERT(piece_room_a, piece_push |-> piece_room, clk_i, rst_ni)
  `PCP_ASSERT(start_empty_a, start_i |-> (piece_count == '0), clk_i, rst_ni)
  `PCP_ASSERT(remain_stable_a, entry_valid_q |-> $stable(remain_q), clk_i, rst_ni)
  `PCP_ASSERT(list_carry_a, list_carry_q |-> !fetch_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(past_last_a, fetch_grant_i |-> more_q, clk_i, rst_ni)
  `PCP_ASSERT(fail_error_a, (dma_error_o || sg_error_o) == (fail_o && !stop_i), clk_i, rst_ni)
  `PCP_ASSERT(fail_entry_a, fail_o |-> (entry_valid_q && !entry_ok), clk_i, rst_ni)

endmodule

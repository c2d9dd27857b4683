`include "pcp_assert.svh"

module pcp_dma_wr_ch
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter int unsigned BUF_DEPTH = WR_BUF_DEPTH
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  // client
  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  dma_req_t     req_i,
  input  logic         beat_valid_i,
  output logic         beat_ready_o,
  input  dma_wr_beat_t beat_i,
  output logic         done_valid_o,
  input  logic         done_ready_i,
  output status_e      done_status_o,

  // scatter-list entry fetch
  output logic         fetch_valid_o,
  output addr_t        fetch_addr_o,
  input  logic         fetch_grant_i,
  input  logic         entry_valid_i,
  input  sg_entry_t    entry_i,
  input  logic         entry_err_i,

  // fully buffered burst to the address arbiter, dropped after an error
  output logic         burst_valid_o,
  output wr_addr_t     burst_o,
  output logic         burst_drop_o,
  input  logic         burst_grant_i,

  // buffered beats to the data channel
  output logic         data_valid_o,
  output wr_entry_t    data_o,
  input  logic         data_ready_i,

  // no burst of this client in the data channel or waiting for a response
  input  logic         quiet_i,
  input  logic         resp_err_i,

  output logic         busy_o
);

  localparam int unsigned ACC_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned FILL_W = $clog2(ACC_BYTES + 1);
  localparam int unsigned COMPLETE_W = $clog2(WR_BURST_QUEUE + 1);

  logic         busy_q;
  status_e      status_q;
  logic         stopped;
  logic         done_valid_q;
  logic         start;

  logic         piece_valid;
  logic         piece_ready;
  piece_t       piece;
  logic         walker_dma_error;
  logic         walker_sg_error;
  logic         walker_idle;
  logic         split_valid;
  logic         split_ready;
  burst_t       split_burst;
  logic         split_idle;

  logic         shape_ready;
  logic         shape_valid;
  burst_shape_t shape;
  logic         addr_ready;
  logic         addr_valid;
  logic [COMPLETE_W-1:0] complete_q;
  logic [COMPLETE_W-1:0] shape_count;
  logic [COMPLETE_W-1:0] addr_count;

  // realignment state
  logic [ACC_BYTES-1:0][7:0] acc_q;
  logic [FILL_W-1:0]         fill_q;
  burst_len_t                beat_index_q;
  logic                      last_taken_q;

  beat_off_t                 low;
  beat_off_t                 high;
  logic [FILL_W-1:0]         used;
  logic                      buf_ready;
  logic                      emit;
  logic                      burst_end;
  logic [FILL_W-1:0]         consumed;
  logic [FILL_W-1:0]         fill_after;
  logic [ACC_BYTES-1:0][7:0] shifted;
  logic [ACC_BYTES-1:0][7:0] appended;
  logic                      drain;
  logic                      take_beat;
  wr_entry_t                 entry;

  // transfer state, with no request taken while the reset is held
  assign start         = req_valid_i && req_ready_o;
  assign req_ready_o   = rst_ni && !busy_q;
  assign stopped       = (status_q != ST_OK);
  assign busy_o        = busy_q;
  assign done_valid_o  = done_valid_q;
  assign done_status_o = status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      status_q     <= ST_OK;
      done_valid_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q   <= 1'b1;
        status_q <= ST_OK;
      end else if (done_valid_q && done_ready_i) begin
        busy_q       <= 1'b0;
        done_valid_q <= 1'b0;
      end else if (busy_q && !done_valid_q && walker_idle && split_idle && !shape_valid &&
                   last_taken_q && !addr_valid && quiet_i) begin
        done_valid_q <= 1'b1;
      end

      if (busy_q && !stopped) begin
        if (walker_dma_error || resp_err_i) begin
          status_q <= ST_DMA_ERROR;
        end else if (walker_sg_error) begin
          status_q <= ST_SG_ERROR;
        end
      end
    end
  end

  // pieces and bursts
  pcp_dma_sg u_sg (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start),
    .req_i         (req_i),
    .stop_i        (stopped),
    .fetch_valid_o (fetch_valid_o),
    .fetch_addr_o  (fetch_addr_o),
    .fetch_grant_i (fetch_grant_i),
    .entry_valid_i (entry_valid_i),
    .entry_i       (entry_i),
    .entry_err_i   (entry_err_i),
    .piece_valid_o (piece_valid),
    .piece_o       (piece),
    .piece_ready_i (piece_ready),
    .dma_error_o   (walker_dma_error),
    .sg_error_o    (walker_sg_error),
    .idle_o        (walker_idle)
  );

  pcp_dma_split u_split (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start || stopped),
    .piece_valid_i (piece_valid),
    .piece_ready_o (piece_ready),
    .piece_i       (piece),
    .burst_valid_o (split_valid),
    .burst_ready_i (split_ready),
    .burst_o       (split_burst),
    .idle_o        (split_idle)
  );

  assign split_ready = split_valid && !stopped && shape_ready && addr_ready;

  pcp_fifo #(
    .data_t (burst_shape_t),
    .DEPTH  (WR_BURST_QUEUE)
  ) u_shape (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (split_ready),
    .in_ready_o  (shape_ready),
    .in_data_i   (split_burst.shape),
    .out_valid_o (shape_valid),
    .out_ready_i (burst_end),
    .out_data_o  (shape),
    .count_o     (shape_count)
  );

  pcp_fifo #(
    .data_t (wr_addr_t),
    .DEPTH  (WR_BURST_QUEUE)
  ) u_addr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (split_ready),
    .in_ready_o  (addr_ready),
    .in_data_i   ('{addr: split_burst.addr, len: split_burst.shape.len}),
    .out_valid_o (addr_valid),
    .out_ready_i (burst_grant_i),
    .out_data_o  (burst_o),
    .count_o     (addr_count)
  );

  // bursts whose every beat is in the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else begin
      complete_q <= complete_q + COMPLETE_W'(burst_end) - COMPLETE_W'(burst_grant_i);
    end
  end

  assign burst_valid_o = addr_valid && (complete_q != '0);
  assign burst_drop_o  = stopped;

  // realignment from packed client beats to destination beats
  assign low       = (beat_index_q == '0) ? shape.first_off : '0;
  assign high      = (beat_index_q == shape.len) ? shape.last_off : '1;
  assign used      = FILL_W'(high) - FILL_W'(low) + 1'b1;
  assign emit      = busy_q && shape_valid && (fill_q >= used) && buf_ready;
  assign burst_end = emit && (beat_index_q == shape.len);
  assign consumed  = emit ? used : '0;
  assign fill_after = fill_q - consumed;
  assign drain     = stopped && !shape_valid;
  assign take_beat = busy_q && !last_taken_q && (drain || (fill_after <= FILL_W'(BEAT_BYTES)));
  assign beat_ready_o = take_beat;

  always_comb begin
    for (int j = 0; j < int'(ACC_BYTES); j++) begin
      logic [FILL_W-1:0] above;
      logic [FILL_W-1:0] below;
      above = FILL_W'(j) + consumed;
      below = FILL_W'(j) - fill_after;
      shifted[j]  = (above < FILL_W'(ACC_BYTES)) ? acc_q[above[FILL_W-2:0]] : 8'h00;
      appended[j] = (FILL_W'(j) < fill_after) ? shifted[j] :
                    (below < FILL_W'(BEAT_BYTES)) ? beat_i.data[8*below[BEAT_OFF_W-1:0] +: 8] :
                    8'h00;
    end
  end

  always_comb begin
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      beat_off_t source;
      source                 = beat_off_t'(j) - low;
      entry.data[8*j +: 8]   = acc_q[source];
      entry.strb[j]          = (beat_off_t'(j) >= low) && (beat_off_t'(j) <= high);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      fill_q       <= '0;
      beat_index_q <= '0;
      last_taken_q <= 1'b0;
    end else if (start) begin
      fill_q       <= '0;
      beat_index_q <= '0;
      last_taken_q <= 1'b0;
    end else begin
      if (emit) begin
        beat_index_q <= (beat_index_q == shape.len) ? '0 : beat_index_q + 1'b1;
      end
      if (beat_valid_i && take_beat) begin
        last_taken_q <= beat_i.last;
      end
      if (beat_valid_i && take_beat && !drain) begin
        acc_q  <= appended;
        fill_q <= fill_after + FILL_W'(BEAT_BYTES);
      end else begin
        acc_q  <= shifted;
        fill_q <= fill_after;
      end
    end
  end

  pcp_dma_buf #(
    .DEPTH (BUF_DEPTH),
    .WIDTH ($bits(wr_entry_t))
  ) u_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (emit),
    .in_ready_o  (buf_ready),
    .in_data_i   (entry),
    .out_valid_o (data_valid_o),
    .out_ready_i (data_ready_i),
    .out_data_o  (data_o)
  );

  `PCP_ASSERT_HANDSHAKE(req_hs_a, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(beat_hs_a, beat_valid_i, beat_ready_o, beat_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(done_hs_a, done_valid_o, done_ready_i, done_status_o, clk_i, rst_ni)
  `PCP_ASSERT(req_len_a, start |-> (req_i.len != '0), clk_i, rst_ni)
  `PCP_ASSERT(fill_range_a, fill_q <= FILL_W'(ACC_BYTES), clk_i, rst_ni)
  `PCP_ASSERT(complete_range_a, complete_q <= COMPLETE_W'(WR_BURST_QUEUE), clk_i, rst_ni)
  `PCP_ASSERT(complete_count_a, complete_q + shape_count == addr_count, clk_i, rst_ni)
  `PCP_ASSERT(final_data_a, (burst_end && shape.last) |-> last_taken_q, clk_i, rst_ni)
  `PCP_ASSERT(grant_valid_a, burst_grant_i |-> burst_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(idle_quiet_a,
              !busy_q |-> (walker_idle && split_idle && !shape_valid && !addr_valid && quiet_i),
              clk_i, rst_ni)

endmodule

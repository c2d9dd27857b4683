`include "pcp_assert.svh"

module pcp_dma_rd_ch
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
#(
  parameter int unsigned BUF_DEPTH = RD_BUF_DEPTH,
  localparam int unsigned CREDIT_W = $clog2(BUF_DEPTH + 1)
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  // client
  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  dma_req_t     req_i,
  input  logic         cancel_i,
  output logic         beat_valid_o,
  input  logic         beat_ready_i,
  output dma_rd_beat_t beat_o,

  // holds new requests and bursts back
  input  logic         hold_i,

  // burst to the address arbiter
  output logic         burst_valid_o,
  output burst_t       burst_o,
  input  logic         burst_grant_i,

  // scatter-list entry fetch
  output logic         fetch_valid_o,
  output addr_t        fetch_addr_o,
  input  logic         fetch_grant_i,
  input  logic         entry_valid_i,
  input  sg_entry_t    entry_i,
  input  logic         entry_err_i,

  // read data of this client's bursts, in order
  input  logic         data_valid_i,
  input  beat_t        data_i,
  input  logic         data_err_i,

  output logic         busy_o
);

  logic         busy_q;
  status_e      status_q;
  logic         stopped;
  logic         final_sent_q;
  logic         start;

  logic         walker_fetch_valid;
  logic         piece_valid;
  logic         piece_ready;
  piece_t       piece;
  logic         walker_dma_error;
  logic         walker_sg_error;
  logic         walker_fail;
  logic         walker_idle;
  logic         split_valid;
  burst_t       split_burst;
  logic         split_idle;

  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] burst_beats;
  logic                shape_ready;
  logic [$clog2(RD_BURST_QUEUE+1)-1:0] shape_count;
  logic                shape_valid;
  burst_shape_t        shape;
  logic                raw_valid;
  beat_t               raw;
  logic                buf_ready;
  logic                raw_pop;
  logic                drained;
  logic [CREDIT_W-1:0] inflight_q;
  logic                returned;
  logic                closing;

  // realignment state
  burst_len_t    beat_index_q;
  beat_t         acc_q;
  beat_off_t     fill_q;
  logic          flush_q;
  logic          out_valid_q;
  dma_rd_beat_t  out_q;

  beat_off_t     low;
  beat_off_t     high;
  logic [4:0]    used;
  logic [4:0]    sum;
  logic          full;
  logic          final_beat;
  beat_off_t     turn;
  beat_t         turned;
  beat_t         merged;
  logic          out_free;
  logic          take_raw;

  // transfer state, with no request taken while the reset is held
  assign start       = req_valid_i && req_ready_o;
  assign req_ready_o = rst_ni && !busy_q && !hold_i;
  assign stopped     = (status_q != ST_OK);
  assign busy_o      = busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      status_q <= ST_OK;
    end else begin
      if (start) begin
        busy_q   <= 1'b1;
        status_q <= ST_OK;
      end else if (closing && drained) begin
        busy_q <= 1'b0;
      end

      if (busy_q && !stopped && !final_sent_q) begin
        if (walker_dma_error || (data_valid_i && data_err_i)) begin
          status_q <= ST_DMA_ERROR;
        end else if (walker_sg_error) begin
          status_q <= ST_SG_ERROR;
        end else if (cancel_i) begin
          status_q <= ST_ABORTED;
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
    .fetch_valid_o (walker_fetch_valid),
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
    .fail_o        (walker_fail),
    .idle_o        (walker_idle)
  );

  assign fetch_valid_o = walker_fetch_valid && !hold_i;

  pcp_dma_split u_split (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start || stopped),
    .piece_valid_i (piece_valid),
    .piece_ready_o (piece_ready),
    .piece_i       (piece),
    .burst_valid_o (split_valid),
    .burst_ready_i (burst_grant_i),
    .burst_o       (split_burst),
    .idle_o        (split_idle)
  );

  // a burst goes out only with buffer space reserved for every beat, and none in the cycle in
  // which a failed entry sets the status
  assign burst_beats   = CREDIT_W'(split_burst.shape.len) + 1'b1;
  assign burst_valid_o = split_valid && !stopped && !walker_fail && !hold_i && shape_ready &&
                         (credit_q >= burst_beats);
  assign burst_o       = split_burst;

  // beats granted and not yet returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= CREDIT_W'(BUF_DEPTH);
      inflight_q <= '0;
    end else begin
      credit_q   <= credit_q - (burst_grant_i ? burst_beats : '0) + CREDIT_W'(raw_pop);
      inflight_q <= inflight_q + (burst_grant_i ? burst_beats : '0) - CREDIT_W'(data_valid_i);
    end
  end

  pcp_fifo #(
    .data_t (burst_shape_t),
    .DEPTH  (RD_BURST_QUEUE)
  ) u_shape (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (burst_grant_i),
    .in_ready_o  (shape_ready),
    .in_data_i   (split_burst.shape),
    .out_valid_o (shape_valid),
    .out_ready_i (raw_pop && (beat_index_q == shape.len)),
    .out_data_o  (shape),
    .count_o     (shape_count)
  );

  pcp_dma_buf #(
    .DEPTH (BUF_DEPTH),
    .WIDTH ($bits(beat_t))
  ) u_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (data_valid_i),
    .in_ready_o  (buf_ready),
    .in_data_i   (data_i),
    .out_valid_o (raw_valid),
    .out_ready_i (raw_pop),
    .out_data_o  (raw)
  );

  assign drained  = (credit_q == CREDIT_W'(BUF_DEPTH)) && !shape_valid && walker_idle;
  assign returned = (inflight_q == '0) && walker_idle;

  // the transfer stays open after its final beat until the beats still held are discarded
  assign closing = final_sent_q && (!out_valid_q || beat_ready_i);

  assign low        = (beat_index_q == '0) ? shape.first_off : '0;
  assign high       = (beat_index_q == shape.len) ? shape.last_off : '1;
  assign used       = 5'(high) - 5'(low) + 5'd1;
  assign sum        = 5'(fill_q) + used;
  assign full       = sum[4];
  assign final_beat = shape.last && (beat_index_q == shape.len);
  assign turn       = low - fill_q;
  assign out_free   = !out_valid_q || beat_ready_i;

  // byte lane j takes raw byte j + low - fill
  always_comb begin
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      beat_off_t source;
      source           = beat_off_t'(j) + turn;
      turned[8*j +: 8] = raw[8*source +: 8];
      merged[8*j +: 8] = (beat_off_t'(j) < fill_q) ? acc_q[8*j +: 8] : turned[8*j +: 8];
    end
  end

  assign take_raw = busy_q && raw_valid && (stopped || (!flush_q && out_free));
  assign raw_pop  = take_raw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      acc_q        <= '0;
      fill_q       <= '0;
      flush_q      <= 1'b0;
      final_sent_q <= 1'b0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
    end else begin
      if (out_valid_q && beat_ready_i) begin
        out_valid_q <= 1'b0;
      end

      if (start) begin
        beat_index_q <= '0;
        fill_q       <= '0;
        flush_q      <= 1'b0;
        final_sent_q <= 1'b0;
      end else if (take_raw) begin
        beat_index_q <= (beat_index_q == shape.len) ? '0 : beat_index_q + 1'b1;
        if (!stopped) begin
          if (full) begin
            acc_q       <= turned;
            fill_q      <= beat_off_t'(sum);
            flush_q     <= final_beat && (sum != 5'd16);
            out_valid_q <= 1'b1;
            out_q       <= '{data: merged, bytes: 5'd16, last: final_beat && (sum == 5'd16),
                             status: ST_OK};
            final_sent_q <= final_beat && (sum == 5'd16);
          end else begin
            acc_q  <= merged;
            fill_q <= beat_off_t'(sum);
            if (final_beat) begin
              out_valid_q  <= 1'b1;
              out_q        <= '{data: merged, bytes: sum, last: 1'b1, status: ST_OK};
              final_sent_q <= 1'b1;
            end
          end
        end
      end else if (busy_q && flush_q && !stopped && out_free) begin
        flush_q      <= 1'b0;
        out_valid_q  <= 1'b1;
        out_q        <= '{data: acc_q, bytes: 5'(fill_q), last: 1'b1, status: ST_OK};
        final_sent_q <= 1'b1;
      end

      // The status beat goes out once nothing is left to arrive, while the beats still held are
      // discarded, and replaces a data beat that the client has not taken, so that the error
      // reaches a stalled client within a few cycles of the last response.
      if (busy_q && stopped && returned && !final_sent_q) begin
        out_valid_q  <= 1'b1;
        out_q        <= '{data: '0, bytes: '0, last: 1'b1, status: status_q};
        final_sent_q <= 1'b1;
      end
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o       = out_q;

  `PCP_ASSERT_HANDSHAKE(req_hs_a, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `PCP_ASSERT(beat_hold_a, (beat_valid_o && !beat_ready_i) |=> beat_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(beat_stable_a, (beat_valid_o && !beat_ready_i) |=> ($stable(beat_o)
                             || (beat_o.last && beat_o.status != ST_OK)), clk_i, rst_ni)
  `PCP_ASSERT(req_len_a, start |-> (req_i.len != '0), clk_i, rst_ni)
  `PCP_ASSERT(credit_range_a, credit_q <= CREDIT_W'(BUF_DEPTH), clk_i, rst_ni)
  `PCP_ASSERT(shape_count_a, CREDIT_W'(shape_count) <= CREDIT_W'(BUF_DEPTH) - credit_q, clk_i,
              rst_ni)
  `PCP_ASSERT(data_room_a, data_valid_i |-> buf_ready, clk_i, rst_ni)
  `PCP_ASSERT(data_credit_a, data_valid_i |-> (credit_q != CREDIT_W'(BUF_DEPTH)), clk_i, rst_ni)
  `PCP_ASSERT(data_busy_a, data_valid_i |-> busy_q, clk_i, rst_ni)
  `PCP_ASSERT(shape_present_a, raw_valid |-> shape_valid, clk_i, rst_ni)
  `PCP_ASSERT(grant_valid_a, burst_grant_i |-> burst_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(fetch_grant_valid_a, fetch_grant_i |-> fetch_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(hold_a, hold_i |-> !(start || burst_grant_i || fetch_grant_i), clk_i, rst_ni)
  `PCP_ASSERT(idle_quiet_a, !busy_q |-> (drained && split_idle && !raw_valid), clk_i, rst_ni)
  `PCP_ASSERT(inflight_range_a, inflight_q <= CREDIT_W'(BUF_DEPTH) - credit_q, clk_i, rst_ni)
  `PCP_ASSERT(returned_data_a, (inflight_q == '0) |-> !data_valid_i, clk_i, rst_ni)
  `PCP_ASSERT(last_once_a, (beat_valid_o && beat_o.last) |-> final_sent_q, clk_i, rst_ni)
  `PCP_ASSERT(stop_a, (walker_fail || (data_valid_i && data_err_i)) |=> (stopped && !burst_valid_o),
              clk_i, rst_ni)

endmodule

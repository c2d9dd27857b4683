`include "pcp_assert.svh"

// fifo fill levels are not needed here
/* verilator lint_off PINCONNECTEMPTY */

module pcp_enc_rd
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  input  logic                 dispatch_i,
  input  job_id_t              dispatch_id_i,

  // job at the head of the request side
  output job_id_t              job_id_o,
  input  dma_req_t             job_req_i,
  input  logic [BEATS_W-1:0]   job_beats_i,
  input  logic                 job_stop_i,

  // job of the transfer in flight
  output job_id_t              xfer_id_o,
  input  logic                 xfer_stop_i,

  // dma read client
  output logic                 req_valid_o,
  input  logic                 req_ready_i,
  output dma_req_t             req_o,
  output logic                 cancel_o,
  input  logic                 beat_valid_i,
  output logic                 beat_ready_o,
  input  dma_rd_beat_t         beat_i,

  // exactly job_beats_i beats a job, zero filled after an error or a cancel
  output logic                 out_valid_o,
  input  logic                 out_ready_i,
  output beat_t                out_data_o,

  output enc_report_t          report_o,

  // the job's last beat has been handed on
  output logic                 release_o,
  output job_id_t              release_id_o
);

  typedef struct packed {
    job_id_t              id;
    logic [BEATS_W-1:0]   beats;
    logic                 issued;
  } record_t;

  localparam int unsigned OUT_DEPTH = 2;

  logic                 id_valid;
  job_id_t              id_head;
  logic                 id_pop;
  logic                 id_ready;

  logic                 rec_push;
  record_t              rec_in;
  logic                 rec_ready;
  logic                 rec_valid;
  record_t              rec_head;
  logic                 rec_pop;

  logic                 req_pending_q;
  logic                 xfer_busy_q;
  dma_req_t             req_q;
  job_id_t              xfer_id_q;
  logic [BEATS_W-1:0]   xfer_beats_q;

  logic                 ended_q;
  logic [BEATS_W-1:0]   sent_q;

  logic                 out_push;
  logic                 out_space;
  beat_t                out_in;
  logic                 beat_take;
  logic                 beat_final;
  logic                 beat_data;
  logic                 draining;
  logic                 padding;
  logic                 rec_done;
  logic                 failed;
  logic                 failed_seen_q;
  enc_report_t          report_q;

  // jobs in order
  pcp_fifo #(
    .data_t (job_id_t),
    .DEPTH  (JOB_SLOTS)
  ) u_ids (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (dispatch_i),
    .in_ready_o  (id_ready),
    .in_data_i   (dispatch_id_i),
    .out_valid_o (id_valid),
    .out_ready_i (id_pop),
    .out_data_o  (id_head),
    .count_o     ()
  );

  assign job_id_o = id_head;

  // request side, where a stopped job issues nothing and is only padded
  always_comb begin
    id_pop   = 1'b0;
    rec_push = 1'b0;
    rec_in   = '{id: id_head, beats: job_beats_i, issued: 1'b0};
    if (req_pending_q) begin
      rec_push = req_ready_i;
      rec_in   = '{id: xfer_id_q, beats: xfer_beats_q, issued: 1'b1};
    end else if (id_valid && rec_ready) begin
      if (job_stop_i) begin
        id_pop   = 1'b1;
        rec_push = 1'b1;
      end else if (!xfer_busy_q) begin
        id_pop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q <= 1'b0;
      xfer_busy_q   <= 1'b0;
      xfer_id_q     <= '0;
      xfer_beats_q  <= '0;
      req_q         <= '0;
    end else begin
      if (req_pending_q && req_ready_i) begin
        req_pending_q <= 1'b0;
        xfer_busy_q   <= 1'b1;
      end else if (id_pop && !job_stop_i) begin
        req_pending_q <= 1'b1;
        xfer_id_q     <= id_head;
        xfer_beats_q  <= job_beats_i;
        req_q         <= job_req_i;
      end
      if (beat_take && beat_final) begin
        xfer_busy_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = req_pending_q;
  assign req_o       = req_q;
  assign xfer_id_o   = xfer_id_q;
  assign cancel_o    = xfer_busy_q && xfer_stop_i;

  pcp_fifo #(
    .data_t (record_t),
    .DEPTH  (2)
  ) u_records (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (rec_push),
    .in_ready_o  (rec_ready),
    .in_data_i   (rec_in),
    .out_valid_o (rec_valid),
    .out_ready_i (rec_pop),
    .out_data_o  (rec_head),
    .count_o     ()
  );

  // data side
  assign draining   = rec_valid && rec_head.issued && !ended_q;
  assign padding    = rec_valid && !draining && (sent_q != rec_head.beats);
  assign beat_final = beat_i.last;
  assign beat_data  = !beat_i.last || ((beat_i.bytes != '0) && (beat_i.status == ST_OK));

  // a final beat without data is taken whatever the output space
  assign beat_ready_o = draining && (out_space || !beat_data);
  assign beat_take    = beat_valid_i && beat_ready_o;

  assign out_push = (beat_take && beat_data) || (padding && out_space);
  assign out_in   = padding ? '0 : beat_i.data;
  assign rec_done = rec_valid && !draining && (sent_q == rec_head.beats);
  assign rec_pop  = rec_done;

  assign release_o    = rec_pop;
  assign release_id_o = rec_head.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
      sent_q  <= '0;
    end else if (rec_pop) begin
      ended_q <= 1'b0;
      sent_q  <= '0;
    end else begin
      if (beat_take && beat_i.last) begin
        ended_q <= 1'b1;
      end
      if (out_push) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  pcp_fifo #(
    .data_t (beat_t),
    .DEPTH  (OUT_DEPTH)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (out_push),
    .in_ready_o  (out_space),
    .in_data_i   (out_in),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data_o),
    .count_o     ()
  );

  // a failed transfer is reported from the port, ahead of the beats still queued for the job,
  // because the data side may be held for a long time by the stream behind it
  assign failed = beat_valid_i && beat_i.last && (beat_i.status != ST_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_seen_q <= 1'b0;
      report_q      <= '0;
    end else begin
      failed_seen_q   <= failed && !(beat_take && beat_final);
      report_q.valid  <= failed && !failed_seen_q;
      report_q.id     <= xfer_id_q;
      report_q.status <= beat_i.status;
    end
  end

  assign report_o = report_q;

  `PCP_ASSERT_HANDSHAKE(req_hs_a, req_valid_o, req_ready_i, req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(out_hs_a, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)
  `PCP_ASSERT(dispatch_room_a, !dispatch_i || id_ready, clk_i, rst_ni)
  `PCP_ASSERT(one_transfer_a, !(req_pending_q && xfer_busy_q), clk_i, rst_ni)
  `PCP_ASSERT(cancel_held_a, (cancel_o && !(beat_take && beat_final)) |=> cancel_o, clk_i, rst_ni)
  `PCP_ASSERT(no_beat_while_idle_a, !beat_valid_i || xfer_busy_q, clk_i, rst_ni)
  `PCP_ASSERT(no_extra_beat_a, !(beat_take && beat_data) || (sent_q != rec_head.beats), clk_i,
              rst_ni)
  `PCP_ASSERT(
    ok_transfer_complete_a,
    !(beat_take && beat_i.last && beat_i.status == ST_OK) || (sent_q + 1'b1 == rec_head.beats),
    clk_i, rst_ni)
  `PCP_ASSERT(ok_final_has_data_a,
              !(beat_valid_i && beat_i.last && beat_i.status == ST_OK) || (beat_i.bytes != '0),
              clk_i, rst_ni)
  `PCP_ASSERT(draining_is_transfer_a, !draining || xfer_busy_q, clk_i, rst_ni)
  `PCP_ASSERT(failed_reported_a, (failed && !failed_seen_q) |=> report_q.valid, clk_i, rst_ni)
  `PCP_ASSERT(failed_own_transfer_a, !(beat_take && beat_final) || (rec_head.id == xfer_id_q),
              clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(beat_valid_known_a, beat_valid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(req_ready_known_a, req_ready_i, clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_enc
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // jobs from the queue
  input  logic                   job_valid_i,
  output logic                   job_ready_o,
  input  enc_token_t             job_i,

  // finished jobs to the queue, after the output's last write response
  output logic                   done_valid_o,
  input  logic                   done_ready_i,
  output enc_done_t              done_o,

  input  logic [JOB_SLOTS-1:0]   abort_i,
  output logic                   wb_start_valid_o,
  output job_id_t                wb_start_id_o,

  // mask read client
  output logic                   mask_req_valid_o,
  input  logic                   mask_req_ready_i,
  output dma_req_t               mask_req_o,
  output logic                   mask_cancel_o,
  input  logic                   mask_beat_valid_i,
  output logic                   mask_beat_ready_o,
  input  dma_rd_beat_t           mask_beat_i,

  // payload read client
  output logic                   pay_req_valid_o,
  input  logic                   pay_req_ready_i,
  output dma_req_t               pay_req_o,
  output logic                   pay_cancel_o,
  input  logic                   pay_beat_valid_i,
  output logic                   pay_beat_ready_o,
  input  dma_rd_beat_t           pay_beat_i,

  // output write client
  output logic                   wr_req_valid_o,
  input  logic                   wr_req_ready_i,
  output dma_req_t               wr_req_o,
  output logic                   wr_beat_valid_o,
  input  logic                   wr_beat_ready_i,
  output dma_wr_beat_t           wr_beat_o,
  input  logic                   wr_done_valid_i,
  output logic                   wr_done_ready_o,
  input  status_e                wr_done_status_i
);

  job_t    [JOB_SLOTS-1:0] jobs;
  status_e [JOB_SLOTS-1:0] status;
  logic    [JOB_SLOTS-1:0] stopped;
  logic    [JOB_SLOTS-1:0] dropped;
  logic                    drop_clear;

  logic          dispatch;
  job_id_t       dispatch_id;

  enc_report_t   mask_report;
  enc_report_t   pay_report;
  enc_report_t   place_report;
  enc_report_t   wr_report;
  logic          finish;
  job_id_t       finish_id;
  logic          skip;
  job_id_t       skip_id;
  logic          mask_release;
  job_id_t       mask_release_id;
  logic          pay_release;
  job_id_t       pay_release_id;

  job_id_t       mask_job_id;
  job_id_t       mask_xfer_id;
  dma_req_t      mask_job_req;
  logic [BEATS_W-1:0] mask_job_beats;
  logic [3:0]    mask_n_log2;
  logic          mask_valid;
  logic          mask_ready;
  beat_t         mask_data;

  job_id_t       pay_job_id;
  job_id_t       pay_xfer_id;
  logic [15:0]   pay_bits;
  logic [31:0]   pay_bytes;
  dma_req_t      pay_job_req;
  logic [BEATS_W-1:0] pay_job_beats;
  logic          pay_valid;
  logic          pay_ready;
  beat_t         pay_data;

  job_id_t       crc_job_id;
  logic          piece_valid;
  logic          piece_ready;
  enc_piece_t    piece;

  job_id_t       place_job_id;
  logic          uword_valid;
  logic          uword_ready;
  enc_uword_t    uword;

  logic          xword_valid;
  logic          xword_ready;
  enc_xword_t    xword;

  job_id_t       pack_job_id;
  logic          beat_valid;
  logic          beat_ready;
  dma_wr_beat_t  beat;

  job_id_t       wr_job_id;
  dma_req_t      wr_job_req;

  pcp_enc_jobs u_jobs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_valid_i       (job_valid_i),
    .job_ready_o       (job_ready_o),
    .job_i             (job_i),
    .done_valid_o      (done_valid_o),
    .done_ready_i      (done_ready_i),
    .done_o            (done_o),
    .abort_i           (abort_i),
    .dispatch_o        (dispatch),
    .dispatch_id_o     (dispatch_id),
    .jobs_o            (jobs),
    .status_o          (status),
    .mask_report_i     (mask_report),
    .pay_report_i      (pay_report),
    .place_report_i    (place_report),
    .wr_report_i       (wr_report),
    .wb_start_i        (wb_start_valid_o),
    .wb_start_id_i     (wb_start_id_o),
    .finish_i          (finish),
    .finish_id_i       (finish_id),
    .skip_i            (skip),
    .skip_id_i         (skip_id),
    .mask_release_i    (mask_release),
    .mask_release_id_i (mask_release_id),
    .pay_release_i     (pay_release),
    .pay_release_id_i  (pay_release_id)
  );

  for (genvar id = 0; id < JOB_SLOTS; id++) begin : g_stopped
    assign stopped[id] = (status[id] != ST_OK);
  end

  // mask read, N / 8 bytes
  assign mask_n_log2    = jobs[mask_job_id].n_log2;
  assign mask_job_req   = '{addr: jobs[mask_job_id].mask_addr, len: 32'(1) << (mask_n_log2 - 4'd3), sg: 1'b0};
  assign mask_job_beats = (mask_n_log2 > 4'd7) ? BEATS_W'(1 << (mask_n_log2 - 4'd7)) : BEATS_W'(1);

  pcp_enc_rd u_mask_rd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dispatch_i    (dispatch),
    .dispatch_id_i (dispatch_id),
    .job_id_o      (mask_job_id),
    .job_req_i     (mask_job_req),
    .job_beats_i   (mask_job_beats),
    .job_stop_i    (status[mask_job_id] != ST_OK),
    .xfer_id_o     (mask_xfer_id),
    .xfer_stop_i   (status[mask_xfer_id] != ST_OK),
    .req_valid_o   (mask_req_valid_o),
    .req_ready_i   (mask_req_ready_i),
    .req_o         (mask_req_o),
    .cancel_o      (mask_cancel_o),
    .beat_valid_i  (mask_beat_valid_i),
    .beat_ready_o  (mask_beat_ready_o),
    .beat_i        (mask_beat_i),
    .out_valid_o   (mask_valid),
    .out_ready_i   (mask_ready),
    .out_data_o    (mask_data),
    .report_o      (mask_report),
    .release_o     (mask_release),
    .release_id_o  (mask_release_id)
  );

  // payload read, ceil((K - C) / 8) bytes
  assign pay_bits      = jobs[pay_job_id].k_len - 16'(jobs[pay_job_id].crc_len);
  assign pay_bytes     = (32'(pay_bits) + 32'd7) >> 3;
  assign pay_job_req   = '{addr: jobs[pay_job_id].in_addr, len: pay_bytes, sg: jobs[pay_job_id].flags.in_sg};
  assign pay_job_beats = BEATS_W'((pay_bytes + 32'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES));

  pcp_enc_rd u_pay_rd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dispatch_i    (dispatch),
    .dispatch_id_i (dispatch_id),
    .job_id_o      (pay_job_id),
    .job_req_i     (pay_job_req),
    .job_beats_i   (pay_job_beats),
    .job_stop_i    (status[pay_job_id] != ST_OK),
    .xfer_id_o     (pay_xfer_id),
    .xfer_stop_i   (status[pay_xfer_id] != ST_OK),
    .req_valid_o   (pay_req_valid_o),
    .req_ready_i   (pay_req_ready_i),
    .req_o         (pay_req_o),
    .cancel_o      (pay_cancel_o),
    .beat_valid_i  (pay_beat_valid_i),
    .beat_ready_o  (pay_beat_ready_o),
    .beat_i        (pay_beat_i),
    .out_valid_o   (pay_valid),
    .out_ready_i   (pay_ready),
    .out_data_o    (pay_data),
    .report_o      (pay_report),
    .release_o     (pay_release),
    .release_id_o  (pay_release_id)
  );

  // crc over the payload

  pcp_enc_crc u_crc (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .dispatch_i         (dispatch),
    .dispatch_id_i      (dispatch_id),
    .job_id_o           (crc_job_id),
    .job_poly_i         (jobs[crc_job_id].crc_poly),
    .job_init_i         (jobs[crc_job_id].crc_init),
    .job_crc_len_i      (jobs[crc_job_id].crc_len),
    .job_payload_bits_i (jobs[crc_job_id].k_len - 16'(jobs[crc_job_id].crc_len)),
    .beat_valid_i       (pay_valid),
    .beat_ready_o       (pay_ready),
    .beat_i             (pay_data),
    .piece_valid_o      (piece_valid),
    .piece_ready_i      (piece_ready),
    .piece_o            (piece)
  );

  // information bits onto the clear positions

  pcp_enc_place u_place (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dispatch_i    (dispatch),
    .dispatch_id_i (dispatch_id),
    .job_id_o      (place_job_id),
    .job_n_log2_i  (jobs[place_job_id].n_log2),
    .job_k_i       (jobs[place_job_id].k_len),
    .mask_valid_i  (mask_valid),
    .mask_ready_o  (mask_ready),
    .mask_i        (mask_data),
    .piece_valid_i (piece_valid),
    .piece_ready_o (piece_ready),
    .piece_i       (piece),
    .out_valid_o   (uword_valid),
    .out_ready_i   (uword_ready),
    .out_o         (uword),
    .report_o      (place_report)
  );

  // both transform passes
  pcp_enc_xform u_xform (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_valid_i      (uword_valid),
    .in_ready_o      (uword_ready),
    .in_i            (uword),
    .stop_i          (stopped),
    .dropped_o       (dropped),
    .drop_clear_i    (drop_clear),
    .drop_clear_id_i (wr_job_id),
    .out_valid_o     (xword_valid),
    .out_ready_i     (xword_ready),
    .out_o           (xword)
  );

  // rate matching

  pcp_enc_pack u_pack (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dispatch_i     (dispatch),
    .dispatch_id_i  (dispatch_id),
    .job_id_o       (pack_job_id),
    .job_n_log2_i   (jobs[pack_job_id].n_log2),
    .job_e_i        (jobs[pack_job_id].e_len),
    .job_puncture_i (jobs[pack_job_id].flags.puncture),
    .job_dropped_i  (dropped[pack_job_id]),
    .in_valid_i     (xword_valid),
    .in_ready_o     (xword_ready),
    .in_i           (xword),
    .out_valid_o    (beat_valid),
    .out_ready_i    (beat_ready),
    .out_o          (beat)
  );

  // output write, ceil(E / 8) bytes
  assign wr_job_req = '{
      addr: jobs[wr_job_id].out_addr,
      len: (32'(jobs[wr_job_id].e_len) + 32'd7) >> 3,
      sg: jobs[wr_job_id].flags.out_sg
    };

  pcp_enc_wr u_wr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .dispatch_i       (dispatch),
    .dispatch_id_i    (dispatch_id),
    .job_id_o         (wr_job_id),
    .job_req_i        (wr_job_req),
    .job_stop_i       (status[wr_job_id] != ST_OK),
    .job_abort_i      (abort_i[wr_job_id]),
    .job_dropped_i    (dropped[wr_job_id]),
    .beat_valid_i     (beat_valid),
    .beat_ready_o     (beat_ready),
    .beat_i           (beat),
    .wr_req_valid_o   (wr_req_valid_o),
    .wr_req_ready_i   (wr_req_ready_i),
    .wr_req_o         (wr_req_o),
    .wr_beat_valid_o  (wr_beat_valid_o),
    .wr_beat_ready_i  (wr_beat_ready_i),
    .wr_beat_o        (wr_beat_o),
    .wr_done_valid_i  (wr_done_valid_i),
    .wr_done_ready_o  (wr_done_ready_o),
    .wr_done_status_i (wr_done_status_i),
    .wb_start_valid_o (wb_start_valid_o),
    .wb_start_id_o    (wb_start_id_o),
    .report_o         (wr_report),
    .finish_o         (finish),
    .finish_id_o      (finish_id),
    .skip_o           (skip),
    .skip_id_o        (skip_id),
    .drop_clear_o     (drop_clear)
  );

  `PCP_ASSERT_HANDSHAKE(mask_req_hs_a, mask_req_valid_o, mask_req_ready_i, mask_req_o, clk_i,
                        rst_ni)
  `PCP_ASSERT_HANDSHAKE(pay_req_hs_a, pay_req_valid_o, pay_req_ready_i, pay_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(wr_req_hs_a, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(wr_beat_hs_a, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(done_hs_a, done_valid_o, done_ready_i, done_o, clk_i, rst_ni)
  `PCP_ASSERT(wb_start_on_request_a, !wb_start_valid_o || wr_req_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(mask_error_raised_a, $past(mask_report.valid) |-> stopped[$past(mask_report.id)],
              clk_i, rst_ni)
  `PCP_ASSERT(pay_error_raised_a, $past(pay_report.valid) |-> stopped[$past(pay_report.id)], clk_i,
              rst_ni)
  `PCP_ASSERT_KNOWN(done_valid_known_a, done_valid_o, clk_i, rst_ni)

endmodule

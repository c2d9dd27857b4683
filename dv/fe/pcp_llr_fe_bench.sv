module pcp_llr_fe_bench
  import pcp_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // decode jobs without combining
  input  logic                            job_valid_i,
  output logic                            job_ready_o,
  input  logic [3:0]                      job_n_log2_i,
  input  logic [15:0]                     job_e_len_i,
  input  logic                            job_puncture_i,
  input  frames_t                         job_frames_i,
  input  job_id_t                         job_id_i,

  // loaded jobs
  output logic                            job_valid_o,
  input  logic                            job_ready_i,
  output logic                            job_buf_valid_o,
  output logic                            job_buf_o,
  output logic [7:0]                      job_status_o,

  input  logic [JOB_SLOTS-1:0]            abort_i,
  input  logic                            retire_valid_i,
  input  logic                            retire_buf_i,

  // llr input client
  output logic                            rd_req_valid_o,
  input  logic                            rd_req_ready_i,
  output logic [31:0]                     rd_req_len_o,
  output logic                            rd_cancel_o,
  input  logic                            rd_beat_valid_i,
  output logic                            rd_beat_ready_o,
  input  beat_t                           rd_beat_data_i,
  input  logic [4:0]                      rd_beat_bytes_i,
  input  logic                            rd_beat_last_i,
  input  logic                            rd_beat_error_i,

  // decoder read port
  input  logic                            ch_rd_en_i,
  input  logic                            ch_rd_buf_i,
  input  logic [CH_ADDR_W-1:0]            ch_rd_addr_i,
  output logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data_o
);

  dec_token_t   job;
  dec_token_t   job_out;
  retire_t      retire;
  dma_rd_beat_t rd_beat;
  dma_req_t     rd_req;
  dma_req_t     comb_req;
  dma_req_t     wb_req;
  dma_wr_beat_t wb_beat;
  dma_rd_beat_t comb_beat;

  always_comb begin
    job                    = '0;
    job.status             = ST_OK;
    job.job.id             = job_id_i;
    job.job.n_log2         = job_n_log2_i;
    job.job.e_len          = job_e_len_i;
    job.job.frames         = job_frames_i;
    job.job.flags.puncture = job_puncture_i;

    retire           = '0;
    retire.valid     = retire_valid_i;
    retire.buf_valid = retire_valid_i;
    retire.buf_id    = retire_buf_i;

    rd_beat        = '0;
    rd_beat.data   = rd_beat_data_i;
    rd_beat.bytes  = rd_beat_bytes_i;
    rd_beat.last   = rd_beat_last_i;
    rd_beat.status = rd_beat_error_i ? ST_DMA_ERROR : ST_OK;

    comb_beat = '0;
  end

  logic              comb_req_valid;
  logic              comb_cancel;
  logic              comb_beat_ready;
  logic              wb_req_valid;
  logic              wb_beat_valid;
  logic              wb_done_ready;
  logic              comb_start_valid;
  job_id_t           comb_start_id;
  logic [1:0]        comb_pending;
  logic [1:0]        comb_written;
  status_e [1:0]     comb_status;
  chase_rank_t [1:0] ch_rank;

  pcp_llr_fe u_fe (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_valid_i        (job_valid_i),
    .job_ready_o        (job_ready_o),
    .job_i              (job),
    .job_valid_o        (job_valid_o),
    .job_ready_i        (job_ready_i),
    .job_o              (job_out),
    .abort_i            (abort_i),
    .retire_i           (retire),
    .rd_req_valid_o     (rd_req_valid_o),
    .rd_req_ready_i     (rd_req_ready_i),
    .rd_req_o           (rd_req),
    .rd_cancel_o        (rd_cancel_o),
    .rd_beat_valid_i    (rd_beat_valid_i),
    .rd_beat_ready_o    (rd_beat_ready_o),
    .rd_beat_i          (rd_beat),
    .comb_req_valid_o   (comb_req_valid),
    .comb_req_ready_i   (1'b1),
    .comb_req_o         (comb_req),
    .comb_cancel_o      (comb_cancel),
    .comb_beat_valid_i  (1'b0),
    .comb_beat_ready_o  (comb_beat_ready),
    .comb_beat_i        (comb_beat),
    .wb_req_valid_o     (wb_req_valid),
    .wb_req_ready_i     (1'b1),
    .wb_req_o           (wb_req),
    .wb_beat_valid_o    (wb_beat_valid),
    .wb_beat_ready_i    (1'b1),
    .wb_beat_o          (wb_beat),
    .wb_done_valid_i    (1'b0),
    .wb_done_ready_o    (wb_done_ready),
    .wb_done_status_i   (ST_OK),
    .comb_start_valid_o (comb_start_valid),
    .comb_start_ready_i (1'b1),
    .comb_start_id_o    (comb_start_id),
    .comb_pending_o     (comb_pending),
    .comb_written_o     (comb_written),
    .comb_status_o      (comb_status),
    .ch_rd_en_i         (ch_rd_en_i),
    .ch_rd_buf_i        (ch_rd_buf_i),
    .ch_rd_addr_i       (ch_rd_addr_i),
    .ch_rd_data_o       (ch_rd_data_o),
    .ch_rank_o          (ch_rank)
  );

  assign rd_req_len_o    = rd_req.len;
  assign job_buf_valid_o = job_out.buf_valid;
  assign job_buf_o       = job_out.buf_id;
  assign job_status_o    = 8'(job_out.status);

  // the combining clients and the ranking are idle without combining or Chase
  logic unused_out;
  assign unused_out = ^{rd_req.addr, rd_req.sg, comb_req_valid, comb_req, comb_cancel,
                        comb_beat_ready, wb_req_valid, wb_req, wb_beat_valid, wb_beat,
                        wb_done_ready, comb_start_valid, comb_start_id, comb_pending,
                        comb_written, comb_status, ch_rank, job_out};

endmodule

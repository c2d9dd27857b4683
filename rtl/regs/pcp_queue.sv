`include "pcp_assert.svh"

module pcp_queue
  import pcp_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // register file
  input  queue_cfg_t           cfg_i,
  output queue_status_t        status_o,
  input  abort_req_t           dec_abort_req_i,
  input  abort_req_t           enc_abort_req_i,
  output irq_cause_t           irq_set_o,
  output logic                 cpl_full_o,

  // decode path
  output logic                 dec_job_valid_o,
  input  logic                 dec_job_ready_i,
  output dec_token_t           dec_job_o,
  input  logic                 dec_done_valid_i,
  output logic                 dec_done_ready_o,
  input  dec_token_t           dec_done_i,
  output logic [JOB_SLOTS-1:0] dec_abort_o,
  input  logic                 dec_wb_start_valid_i,
  input  job_id_t              dec_wb_start_id_i,
  output retire_t              retire_o,

  // combining write-back start, and its state per channel buffer
  input  logic                 comb_start_valid_i,
  output logic                 comb_start_ready_o,
  input  job_id_t              comb_start_id_i,
  input  logic [1:0]           comb_pending_i,
  input  logic [1:0]           comb_written_i,
  input  status_e [1:0]        comb_status_i,

  // encode path
  output logic                 enc_job_valid_o,
  input  logic                 enc_job_ready_i,
  output enc_token_t           enc_job_o,
  input  logic                 enc_done_valid_i,
  output logic                 enc_done_ready_o,
  input  enc_done_t            enc_done_i,
  output logic [JOB_SLOTS-1:0] enc_abort_o,
  input  logic                 enc_wb_start_valid_i,
  input  job_id_t              enc_wb_start_id_i,

  // descriptor fetch
  output logic                 rd_req_valid_o,
  input  logic                 rd_req_ready_i,
  output dma_req_t             rd_req_o,
  output logic                 rd_cancel_o,
  input  logic                 rd_beat_valid_i,
  output logic                 rd_beat_ready_o,
  input  dma_rd_beat_t         rd_beat_i,

  // completion records
  output logic                 wr_req_valid_o,
  input  logic                 wr_req_ready_i,
  output dma_req_t             wr_req_o,
  output logic                 wr_beat_valid_o,
  input  logic                 wr_beat_ready_i,
  output dma_wr_beat_t         wr_beat_o,
  input  logic                 wr_done_valid_i,
  output logic                 wr_done_ready_o,
  input  status_e              wr_done_status_i,

  input  logic                 dma_idle_i
);

  localparam int unsigned PREFETCH = 4;
  localparam int unsigned LOW_WATER = 2;
  localparam int unsigned CNT_W = $clog2(JOB_SLOTS + 1);
  localparam int unsigned FIFO_W = $clog2(PREFETCH + 1);

  logic              push_valid;
  logic              push_encode;
  enc_token_t        push_token;
  logic              fetch_busy;
  logic              dec_halt;
  logic              enc_halt;
  logic              dec_error;
  logic              enc_error;
  ring_idx_t         dec_cons;
  ring_idx_t         enc_cons;

  logic              dec_push;
  logic              enc_push;
  logic [FIFO_W-1:0] dec_fifo_count;
  logic [FIFO_W-1:0] enc_fifo_count;
  logic              dec_fifo_ready;
  logic              enc_fifo_ready;
  enc_token_t        dec_head;
  enc_token_t        enc_head;
  logic [FIFO_W-1:0] dec_room;
  logic [FIFO_W-1:0] enc_room;
  logic              dec_low;
  logic              enc_low;

  job_id_t           dec_alloc_id;
  job_id_t           enc_alloc_id;
  logic [CNT_W-1:0]  dec_count;
  logic [CNT_W-1:0]  enc_count;
  job_id_t           dec_head_id;
  job_id_t           enc_head_id;
  ring_idx_t         dec_head_index;
  ring_idx_t         enc_head_index;
  job_id_t           dec_close_id;
  job_id_t           enc_close_id;
  ring_idx_t         dec_close_index;
  ring_idx_t         enc_close_index;
  logic              dec_close;
  logic              enc_close;
  logic              dec_free;
  logic              enc_free;
  ring_idx_t         free_index;

  ring_idx_t         cpl_prod;
  logic              cpl_halt;
  logic              cpl_written;
  logic              cpl_error;
  logic              cpl_busy;

  // free places for a fetch, in the prefetch queue and in the job table
  function automatic logic [FIFO_W-1:0] room(input logic [FIFO_W-1:0] fifo_count,
                                             input logic [CNT_W-1:0] jobs);
    logic [FIFO_W-1:0] queue_room;
    logic [CNT_W-1:0]  table_room;
    queue_room = FIFO_W'(PREFETCH) - fifo_count;
    table_room = CNT_W'(JOB_SLOTS) - jobs;
    return (CNT_W'(queue_room) < table_room) ? queue_room : FIFO_W'(table_room);
  endfunction

  assign dec_room = room(dec_fifo_count, dec_count);
  assign enc_room = room(enc_fifo_count, enc_count);
  assign dec_low  = dec_fifo_count < FIFO_W'(LOW_WATER);
  assign enc_low  = enc_fifo_count < FIFO_W'(LOW_WATER);

  // descriptor fetch and check
  pcp_queue_fetch #(
    .FETCH_MAX(PREFETCH)
  ) u_fetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .dec_room_i      (dec_room),
    .enc_room_i      (enc_room),
    .dec_low_i       (dec_low),
    .enc_low_i       (enc_low),
    .dec_id_i        (dec_alloc_id),
    .enc_id_i        (enc_alloc_id),
    .push_valid_o    (push_valid),
    .push_encode_o   (push_encode),
    .push_token_o    (push_token),
    .dec_cons_o      (dec_cons),
    .enc_cons_o      (enc_cons),
    .dec_halt_o      (dec_halt),
    .enc_halt_o      (enc_halt),
    .dec_error_o     (dec_error),
    .enc_error_o     (enc_error),
    .busy_o          (fetch_busy),
    .rd_req_valid_o  (rd_req_valid_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .rd_req_o        (rd_req_o),
    .rd_cancel_o     (rd_cancel_o),
    .rd_beat_valid_i (rd_beat_valid_i),
    .rd_beat_ready_o (rd_beat_ready_o),
    .rd_beat_i       (rd_beat_i)
  );

  assign dec_push = push_valid && !push_encode;
  assign enc_push = push_valid && push_encode;

  // prefetch queues
  pcp_fifo #(
    .data_t (enc_token_t),
    .DEPTH  (PREFETCH)
  ) u_dec_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (dec_push),
    .in_ready_o  (dec_fifo_ready),
    .in_data_i   (push_token),
    .out_valid_o (dec_job_valid_o),
    .out_ready_i (dec_job_ready_i),
    .out_data_o  (dec_head),
    .count_o     (dec_fifo_count)
  );

  pcp_fifo #(
    .data_t (enc_token_t),
    .DEPTH  (PREFETCH)
  ) u_enc_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (enc_push),
    .in_ready_o  (enc_fifo_ready),
    .in_data_i   (push_token),
    .out_valid_o (enc_job_valid_o),
    .out_ready_i (enc_job_ready_i),
    .out_data_o  (enc_head),
    .count_o     (enc_fifo_count)
  );

  always_comb begin
    dec_job_o        = '0;
    dec_job_o.job    = dec_head.job;
    dec_job_o.status = dec_head.status;
  end

  assign enc_job_o = enc_head;

  // the result write-back start goes first, and the combining start waits a cycle
  logic    dec_start_valid;
  job_id_t dec_start_id;

  assign comb_start_ready_o = !dec_wb_start_valid_i;
  assign dec_start_valid    = dec_wb_start_valid_i || comb_start_valid_i;
  assign dec_start_id       = dec_wb_start_valid_i ? dec_wb_start_id_i : comb_start_id_i;

  // jobs in flight, from descriptor to completion record
  pcp_queue_track u_dec_track (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_i          (dec_push),
    .alloc_index_i    (push_token.job.ring_index),
    .alloc_id_o       (dec_alloc_id),
    .count_o          (dec_count),
    .head_id_o        (dec_head_id),
    .head_index_o     (dec_head_index),
    .close_id_o       (dec_close_id),
    .close_index_o    (dec_close_index),
    .close_i          (dec_close),
    .free_i           (dec_free),
    .abort_i          (dec_abort_req_i),
    .wb_start_valid_i (dec_start_valid),
    .wb_start_id_i    (dec_start_id),
    .abort_o          (dec_abort_o)
  );

  pcp_queue_track u_enc_track (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_i          (enc_push),
    .alloc_index_i    (push_token.job.ring_index),
    .alloc_id_o       (enc_alloc_id),
    .count_o          (enc_count),
    .head_id_o        (enc_head_id),
    .head_index_o     (enc_head_index),
    .close_id_o       (enc_close_id),
    .close_index_o    (enc_close_index),
    .close_i          (enc_close),
    .free_i           (enc_free),
    .abort_i          (enc_abort_req_i),
    .wb_start_valid_i (enc_wb_start_valid_i),
    .wb_start_id_i    (enc_wb_start_id_i),
    .abort_o          (enc_abort_o)
  );

  // completion records
  pcp_queue_cpl u_cpl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .dec_done_valid_i (dec_done_valid_i),
    .dec_done_ready_o (dec_done_ready_o),
    .dec_done_i       (dec_done_i),
    .comb_pending_i   (comb_pending_i),
    .comb_written_i   (comb_written_i),
    .comb_status_i    (comb_status_i),
    .enc_done_valid_i (enc_done_valid_i),
    .enc_done_ready_o (enc_done_ready_o),
    .enc_done_i       (enc_done_i),
    .dec_close_o      (dec_close),
    .enc_close_o      (enc_close),
    .dec_free_o       (dec_free),
    .enc_free_o       (enc_free),
    .free_index_o     (free_index),
    .retire_o         (retire_o),
    .cpl_prod_o       (cpl_prod),
    .cpl_halt_o       (cpl_halt),
    .cpl_written_o    (cpl_written),
    .cpl_error_o      (cpl_error),
    .ring_full_o      (cpl_full_o),
    .busy_o           (cpl_busy),
    .wr_req_valid_o   (wr_req_valid_o),
    .wr_req_ready_i   (wr_req_ready_i),
    .wr_req_o         (wr_req_o),
    .wr_beat_valid_o  (wr_beat_valid_o),
    .wr_beat_ready_i  (wr_beat_ready_i),
    .wr_beat_o        (wr_beat_o),
    .wr_done_valid_i  (wr_done_valid_i),
    .wr_done_ready_o  (wr_done_ready_o),
    .wr_done_status_i (wr_done_status_i)
  );

  // status and causes
  always_comb begin
    status_o          = '0;
    status_o.idle     = (dec_count == '0) && (enc_count == '0) && !fetch_busy && !cpl_busy &&
                        dma_idle_i;
    status_o.dec_halt = dec_halt;
    status_o.enc_halt = enc_halt;
    status_o.cpl_halt = cpl_halt;
    status_o.dec_cons = dec_cons;
    status_o.enc_cons = enc_cons;
    status_o.cpl_prod = cpl_prod;
  end

  always_comb begin
    irq_set_o              = '0;
    irq_set_o.cpl          = cpl_written;
    irq_set_o.dec_ring_err = dec_error;
    irq_set_o.enc_ring_err = enc_error;
    irq_set_o.cpl_ring_err = cpl_error;
  end

  // assertions
  `PCP_ASSERT(dec_push_room_a, dec_push |-> dec_fifo_ready, clk_i, rst_ni)
  `PCP_ASSERT(enc_push_room_a, enc_push |-> enc_fifo_ready, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(dec_job_a, dec_job_valid_o, dec_job_ready_i, dec_job_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(enc_job_a, enc_job_valid_o, enc_job_ready_i, enc_job_o, clk_i, rst_ni)
  `PCP_ASSERT(
    dec_done_order_a,
    dec_done_valid_i && dec_done_ready_o |-> (dec_done_i.job.id == dec_close_id) && (dec_done_i.job.ring_index == dec_close_index),
    clk_i, rst_ni)
  `PCP_ASSERT(
    enc_done_order_a,
    enc_done_valid_i && enc_done_ready_o |-> (enc_done_i.job.id == enc_close_id) && (enc_done_i.job.ring_index == enc_close_index),
    clk_i, rst_ni)
  `PCP_ASSERT(dec_record_order_a, dec_free |-> free_index == dec_head_index, clk_i, rst_ni)
  `PCP_ASSERT(enc_record_order_a, enc_free |-> free_index == enc_head_index, clk_i, rst_ni)
  `PCP_ASSERT(dec_prefetch_order_a,
              dec_job_valid_o |-> dec_head.job.ring_index == dec_cons - RING_IDX_W'(dec_fifo_count),
              clk_i, rst_ni)
  `PCP_ASSERT(enc_prefetch_order_a,
              enc_job_valid_o |-> enc_head.job.ring_index == enc_cons - RING_IDX_W'(enc_fifo_count),
              clk_i, rst_ni)
  `PCP_ASSERT(dec_span_a, job_id_t'(dec_alloc_id - dec_head_id) == job_id_t'(dec_count), clk_i,
              rst_ni)
  `PCP_ASSERT(enc_span_a, job_id_t'(enc_alloc_id - enc_head_id) == job_id_t'(enc_count), clk_i,
              rst_ni)
  `PCP_ASSERT(
    dec_prefetch_id_a,
    dec_job_valid_o |-> dec_head.job.id == job_id_t'(dec_alloc_id - job_id_t'(dec_fifo_count)),
    clk_i, rst_ni)
  `PCP_ASSERT(
    enc_prefetch_id_a,
    enc_job_valid_o |-> enc_head.job.id == job_id_t'(enc_alloc_id - job_id_t'(enc_fifo_count)),
    clk_i, rst_ni)
  `PCP_ASSERT(prefetch_room_a, (dec_room <= FIFO_W'(PREFETCH)) && (enc_room <= FIFO_W'(PREFETCH)),
              clk_i, rst_ni)
  `PCP_ASSERT(dec_done_in_flight_a, dec_done_valid_i |-> dec_count != '0, clk_i, rst_ni)
  `PCP_ASSERT(enc_done_in_flight_a, enc_done_valid_i |-> enc_count != '0, clk_i, rst_ni)
  `PCP_ASSERT(retire_in_flight_a, retire_o.valid |-> $past(dec_free), clk_i, rst_ni)
  `PCP_ASSERT(dispatch_in_flight_a,
              (dec_count >= CNT_W'(dec_fifo_count)) && (enc_count >= CNT_W'(enc_fifo_count)),
              clk_i, rst_ni)
  `PCP_ASSERT(dec_cons_at_push_a, (dec_cons != $past(dec_cons)) |-> $past(dec_push), clk_i, rst_ni)
  `PCP_ASSERT(enc_cons_at_push_a, (enc_cons != $past(enc_cons)) |-> $past(enc_push), clk_i, rst_ni)
  `PCP_ASSERT(
    idle_quiet_a,
    status_o.idle |-> !rd_req_valid_o && !wr_req_valid_o && !dec_job_valid_o && !enc_job_valid_o,
    clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(dec_done_known_a, dec_done_valid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(enc_done_known_a, enc_done_valid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(dma_idle_known_a, dma_idle_i, clk_i, rst_ni)

endmodule

// The completion writer beside the DMA's write channel of its own client, with every other input
// free. The units' own assertions are compiled out (SYNTHESIS), because free inputs need not keep
// the protocols that those assertions check.

module pcp_cpl_beats_props
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  // completion side
  input  queue_cfg_t    cfg_i,
  input  logic          dec_done_valid_i,
  input  dec_token_t    dec_done_i,
  input  logic [1:0]    comb_pending_i,
  input  logic [1:0]    comb_written_i,
  input  status_e [1:0] comb_status_i,
  input  logic          enc_done_valid_i,
  input  enc_done_t     enc_done_i,

  // dma side
  input  logic          fetch_grant_i,
  input  logic          entry_valid_i,
  input  sg_entry_t     entry_i,
  input  logic          entry_err_i,
  input  logic          burst_grant_i,
  input  logic          data_ready_i,
  input  logic          resp_valid_i,
  input  logic          resp_err_i,

  output logic          beat_valid_o,
  output logic          beat_ready_o,
  output logic          cpl_written_o,
  output ring_idx_t     cpl_prod_o
);

  logic         req_valid;
  logic         req_ready;
  dma_req_t     req;
  logic         beat_valid;
  logic         beat_ready;
  dma_wr_beat_t beat;
  logic         done_valid;
  logic         done_ready;
  status_e      done_status;

  logic         dec_done_ready;
  logic         enc_done_ready;
  logic         dec_close;
  logic         enc_close;
  logic         dec_free;
  logic         enc_free;
  ring_idx_t    free_index;
  retire_t      retire;
  ring_idx_t    cpl_prod;
  logic         cpl_halt;
  logic         cpl_written;
  logic         cpl_error;
  logic         ring_full;
  logic         cpl_busy;
  logic         fetch_valid;
  addr_t        fetch_addr;
  logic         burst_valid;
  wr_addr_t     burst;
  logic         burst_drop;
  logic         data_valid;
  wr_entry_t    data;
  logic         busy;

  pcp_queue_cpl u_cpl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .dec_done_valid_i (dec_done_valid_i),
    .dec_done_ready_o (dec_done_ready),
    .dec_done_i       (dec_done_i),
    .comb_pending_i   (comb_pending_i),
    .comb_written_i   (comb_written_i),
    .comb_status_i    (comb_status_i),
    .enc_done_valid_i (enc_done_valid_i),
    .enc_done_ready_o (enc_done_ready),
    .enc_done_i       (enc_done_i),
    .dec_close_o      (dec_close),
    .enc_close_o      (enc_close),
    .dec_free_o       (dec_free),
    .enc_free_o       (enc_free),
    .free_index_o     (free_index),
    .retire_o         (retire),
    .cpl_prod_o       (cpl_prod),
    .cpl_halt_o       (cpl_halt),
    .cpl_written_o    (cpl_written),
    .cpl_error_o      (cpl_error),
    .ring_full_o      (ring_full),
    .busy_o           (cpl_busy),
    .wr_req_valid_o   (req_valid),
    .wr_req_ready_i   (req_ready),
    .wr_req_o         (req),
    .wr_beat_valid_o  (beat_valid),
    .wr_beat_ready_i  (beat_ready),
    .wr_beat_o        (beat),
    .wr_done_valid_i  (done_valid),
    .wr_done_ready_o  (done_ready),
    .wr_done_status_i (done_status)
  );

  pcp_dma_wr_ch #(
    .BUF_DEPTH   (WR_BUF_DEPTH_SMALL),
    .OPEN_MAX    (WR_OPEN_MAX),
    .OUTSTANDING (WR_OUTSTANDING)
  ) u_ch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid),
    .req_ready_o   (req_ready),
    .req_i         (req),
    .beat_valid_i  (beat_valid),
    .beat_ready_o  (beat_ready),
    .beat_i        (beat),
    .done_valid_o  (done_valid),
    .done_ready_i  (done_ready),
    .done_status_o (done_status),
    .fetch_valid_o (fetch_valid),
    .fetch_addr_o  (fetch_addr),
    .fetch_grant_i (fetch_grant_i),
    .entry_valid_i (entry_valid_i),
    .entry_i       (entry_i),
    .entry_err_i   (entry_err_i),
    .burst_valid_o (burst_valid),
    .burst_o       (burst),
    .burst_drop_o  (burst_drop),
    .burst_grant_i (burst_grant_i),
    .data_valid_o  (data_valid),
    .data_o        (data),
    .data_ready_i  (data_ready_i),
    .resp_valid_i  (resp_valid_i),
    .resp_err_i    (resp_err_i),
    .busy_o        (busy)
  );

  assign beat_valid_o  = beat_valid;
  assign beat_ready_o  = beat_ready;
  assign cpl_written_o = cpl_written;
  assign cpl_prod_o    = cpl_prod;

  logic unused;

  assign unused = ^{dec_done_ready, enc_done_ready, dec_close, enc_close, dec_free, enc_free,
                    free_index, retire, cpl_halt, cpl_error, ring_full, cpl_busy,
                    fetch_valid, fetch_addr, burst_valid, burst, burst_drop, data_valid, data,
                    busy};

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
`endif

  // a record's two beats follow its accepted request, into a packing stage that holds two beats
  open_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !beat_valid || (u_ch.input_q && !u_ch.last_taken_q));
  first_empty_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(beat_valid && !beat.last) || (u_ch.fill_q == '0));
  second_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(beat_valid && beat.last) || (32'(u_ch.fill_q) <= BEAT_BYTES));

  // the case that no test reaches
  beat_taken_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !beat_valid || beat_ready);

  beat_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid && beat_ready && beat.last);
  done_c : cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid && done_ready);

endmodule

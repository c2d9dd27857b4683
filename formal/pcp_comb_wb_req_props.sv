// The combining write-back beside the DMA's write channel of its own client, with every other
// input free. The units' own assertions are compiled out (SYNTHESIS), because free inputs need
// not keep the protocols that those assertions check.

module pcp_comb_wb_req_props
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // write-back side
  input  logic                            start_i,
  input  logic                            start_buf_i,
  input  logic [3:0]                      start_n_log2_i,
  input  dma_req_t                        start_req_i,
  input  logic [1:0]                      clear_i,
  input  logic                            ch_grant_i,
  input  logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data_i,

  // dma side
  input  logic                            fetch_grant_i,
  input  logic                            entry_valid_i,
  input  sg_entry_t                       entry_i,
  input  logic                            entry_err_i,
  input  logic                            burst_grant_i,
  input  logic                            data_ready_i,
  input  logic                            resp_valid_i,
  input  logic                            resp_err_i,

  output logic                            req_valid_o,
  output logic                            req_ready_o,
  output logic                            idle_o,
  output logic                            done_ready_o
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
  logic         idle;

  logic [1:0]            pending;
  logic [1:0]            written;
  status_e [1:0]         status;
  logic                  ch_rd_en;
  logic                  ch_rd_buf;
  logic [CH_ADDR_W-1:0]  ch_rd_addr;
  logic                  fetch_valid;
  addr_t                 fetch_addr;
  logic                  burst_valid;
  wr_addr_t              burst;
  logic                  burst_drop;
  logic                  data_valid;
  wr_entry_t             data;
  logic                  busy;

  pcp_comb_wb u_wb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .start_i          (start_i),
    .start_buf_i      (start_buf_i),
    .start_n_log2_i   (start_n_log2_i),
    .start_req_i      (start_req_i),
    .idle_o           (idle),
    .clear_i          (clear_i),
    .pending_o        (pending),
    .written_o        (written),
    .status_o         (status),
    .ch_grant_i       (ch_grant_i),
    .ch_rd_en_o       (ch_rd_en),
    .ch_rd_buf_o      (ch_rd_buf),
    .ch_rd_addr_o     (ch_rd_addr),
    .ch_rd_data_i     (ch_rd_data_i),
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
    .BUF_DEPTH   (WR_BUF_DEPTH),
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

  assign req_valid_o  = req_valid;
  assign req_ready_o  = req_ready;
  assign idle_o       = idle;
  assign done_ready_o = done_ready;

  logic unused;

  assign unused = ^{pending, written, status, ch_rd_en, ch_rd_buf, ch_rd_addr, fetch_valid,
                    fetch_addr, burst_valid, burst, burst_drop, data_valid, data, busy};

  localparam int unsigned SLOT_W = $clog2(WR_OPEN_MAX);

  // write-back states from the unit's outputs
  logic closed;

  assign closed = idle || req_valid;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
`endif

  // the write-back holds its one transfer open from the request until the done report
  closed_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !closed || ((u_ch.open_q == '0) && !u_ch.input_q));
  open_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    closed || (u_ch.open_q == 1));
  ring_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    SLOT_W'(u_ch.tail_q - u_ch.head_q) == SLOT_W'(u_ch.open_q));
  input_head_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_ch.input_q || (u_ch.input_slot_q == u_ch.head_q));

  // the case that no test reaches
  req_taken_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !req_valid || req_ready);

  req_c : cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid && req_ready);
  done_c : cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid && done_ready);

endmodule

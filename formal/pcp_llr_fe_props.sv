// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_llr_fe_props
  import pcp_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 job_valid_i,
  input  logic                 job_error_i,
  input  logic                 job_combine_i,
  input  logic                 job_puncture_i,
  input  logic [3:0]           job_n_log2_i,
  input  logic [15:0]          job_e_len_i,
  input  logic                 job_ready_i,
  input  logic [JOB_SLOTS-1:0] abort_i,
  input  logic                 retire_valid_i,
  input  logic                 retire_buf_valid_i,
  input  logic                 retire_buf_id_i,
  input  logic                 rd_req_ready_i,
  input  logic                 rd_beat_valid_i,
  input  logic                 rd_beat_last_i,
  input  logic                 rd_beat_ok_i,
  input  logic                 comb_req_ready_i,
  input  logic                 comb_beat_valid_i,
  input  logic                 comb_beat_last_i,
  input  logic                 comb_beat_ok_i,
  input  logic                 wb_req_ready_i,
  input  logic                 wb_beat_ready_i,
  input  logic                 wb_done_valid_i,
  input  logic                 wb_done_ok_i,
  input  logic                 comb_start_ready_i,
  input  logic                 ch_rd_en_i,
  input  logic                 ch_rd_buf_i,
  output logic                 job_ready_o,
  output logic                 job_valid_o,
  output logic [1:0]           down_o,
  output logic [1:0]           comb_pending_o,
  output logic [3:0]           wb_open_o
);

  dec_token_t   job;
  dec_token_t   job_out;
  retire_t      retire;
  dma_rd_beat_t rd_beat;
  dma_rd_beat_t comb_beat;
  dma_req_t     rd_req;
  dma_req_t     comb_req;
  dma_req_t     wb_req;
  dma_wr_beat_t wb_beat;
  logic         rd_req_valid;
  logic         rd_cancel;
  logic         rd_beat_ready;
  logic         comb_req_valid;
  logic         comb_cancel;
  logic         comb_beat_ready;
  logic         wb_req_valid;
  logic         wb_beat_valid;
  logic         wb_done_ready;
  logic         comb_start_valid;
  job_id_t      comb_start_id;
  logic [1:0]   comb_written;
  status_e [1:0] comb_status;
  logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data;
  chase_rank_t [1:0] ch_rank;

  always_comb begin
    job                      = '0;
    job.status               = job_error_i ? ST_INVALID : ST_OK;
    job.job.n_log2           = job_n_log2_i;
    job.job.e_len            = job_e_len_i;
    job.job.flags.combine    = job_combine_i;
    job.job.flags.puncture   = job_puncture_i;

    retire           = '0;
    retire.valid     = retire_valid_i;
    retire.buf_valid = retire_buf_valid_i;
    retire.buf_id    = retire_buf_id_i;

    rd_beat        = '0;
    rd_beat.bytes  = 5'd16;
    rd_beat.last   = rd_beat_last_i;
    rd_beat.status = rd_beat_ok_i ? ST_OK : ST_DMA_ERROR;

    comb_beat        = '0;
    comb_beat.bytes  = 5'd16;
    comb_beat.last   = comb_beat_last_i;
    comb_beat.status = comb_beat_ok_i ? ST_OK : ST_DMA_ERROR;
  end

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
    .rd_req_valid_o     (rd_req_valid),
    .rd_req_ready_i     (rd_req_ready_i),
    .rd_req_o           (rd_req),
    .rd_cancel_o        (rd_cancel),
    .rd_beat_valid_i    (rd_beat_valid_i),
    .rd_beat_ready_o    (rd_beat_ready),
    .rd_beat_i          (rd_beat),
    .comb_req_valid_o   (comb_req_valid),
    .comb_req_ready_i   (comb_req_ready_i),
    .comb_req_o         (comb_req),
    .comb_cancel_o      (comb_cancel),
    .comb_beat_valid_i  (comb_beat_valid_i),
    .comb_beat_ready_o  (comb_beat_ready),
    .comb_beat_i        (comb_beat),
    .wb_req_valid_o     (wb_req_valid),
    .wb_req_ready_i     (wb_req_ready_i),
    .wb_req_o           (wb_req),
    .wb_beat_valid_o    (wb_beat_valid),
    .wb_beat_ready_i    (wb_beat_ready_i),
    .wb_beat_o          (wb_beat),
    .wb_done_valid_i    (wb_done_valid_i),
    .wb_done_ready_o    (wb_done_ready),
    .wb_done_status_i   (wb_done_ok_i ? ST_OK : ST_DMA_ERROR),
    .comb_start_valid_o (comb_start_valid),
    .comb_start_ready_i (comb_start_ready_i),
    .comb_start_id_o    (comb_start_id),
    .comb_pending_o     (comb_pending_o),
    .comb_written_o     (comb_written),
    .comb_status_o      (comb_status),
    .ch_rd_en_i         (ch_rd_en_i),
    .ch_rd_buf_i        (ch_rd_buf_i),
    .ch_rd_addr_i       ('0),
    .ch_rd_data_o       (ch_rd_data),
    .ch_rank_o          (ch_rank)
  );

  logic unused_out;

  assign unused_out = ^{rd_req, rd_cancel, comb_req, comb_cancel, wb_req, wb_beat.data,
                        comb_start_id, comb_written, comb_status, ch_rd_data, job_out.job, job_out.status};

  // channel buffers held by jobs past the front end, from their token's hand-over to retire
  logic [1:0] down_q;
  logic       out_hs;
  logic       retire_buf;

  assign out_hs     = job_valid_o && job_ready_i;
  assign retire_buf = retire_valid_i && retire_buf_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (out_hs && job_out.buf_valid && (job_out.buf_id == 1'(b))) begin
          down_q[b] <= 1'b1;
        end else if (retire_buf && (retire_buf_id_i == 1'(b))) begin
          down_q[b] <= 1'b0;
        end
      end
    end
  end

  assign down_o = down_q;

  // combining writes from their request to their response
  logic [3:0] wb_open_q;
  logic       wb_req_hs;
  logic       wb_done_hs;

  assign wb_req_hs  = wb_req_valid && wb_req_ready_i;
  assign wb_done_hs = wb_done_valid_i && wb_done_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_open_q <= '0;
    end else begin
      wb_open_q <= wb_open_q + 4'(wb_req_hs) - 4'(wb_done_hs);
    end
  end

  assign wb_open_o = wb_open_q;

  // ranked positions of a buffer past the front end, one cycle apart
  logic [1:0]        rank_down_q;
  chase_rank_t [1:0] rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_down_q <= '0;
    end else begin
      rank_down_q <= down_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rank_q <= ch_rank;
  end

  // what the front end loads, hands over and takes
  logic       load;
  logic       load_buf;
  logic       take;
  logic       take_buf;
  logic       held;

  assign load     = u_fe.u_chan_mem.wr_en_i;
  assign load_buf = u_fe.u_chan_mem.wr_buf_i;
  assign take     = u_fe.take_buf;
  assign take_buf = u_fe.free_buf;
  assign held     = job_out.buf_valid && (u_fe.state_q != 3'd0);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // jobs fit the build, only a job past the front end retires its buffer, once its combining
  // write-back has ended, and the decoder reads only a buffer past the front end
  job_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !job_valid_i || ((job_n_log2_i >= 4'(N_MIN_LOG2)) && (job_n_log2_i <= 4'(N_MAX_LOG2)) &&
                     (job_e_len_i != '0) && (job_e_len_i <= (16'd1 << job_n_log2_i))));
  retire_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !retire_buf || (down_q[retire_buf_id_i] && !comb_pending_o[retire_buf_id_i]));
  ch_read_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !ch_rd_en_i || down_q[ch_rd_buf_i]);
  wb_done_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !wb_done_valid_i || (wb_open_q != '0));

  load_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load || (held && (job_out.buf_id == load_buf) && !down_q[load_buf]));
  hand_over_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(out_hs && job_out.buf_valid) || !down_q[job_out.buf_id]);
  take_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take || (!down_q[take_buf] && !u_fe.owned_q[take_buf]));
  comb_read_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !comb_req_valid || ((wb_open_q == '0) && !wb_req_valid && (comb_pending_o == '0)));

  both_down_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (down_q == 2'b11) && job_valid_i && retire_buf);
  comb_waits_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (u_fe.state_q == 3'd2) && wb_done_hs);
  killed_load_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_hs && job_out.buf_valid && (job_out.status == ST_DMA_ERROR));
`else
  job_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i |-> ((job_n_log2_i >= 4'(N_MIN_LOG2)) && (job_n_log2_i <= 4'(N_MAX_LOG2)) &&
                     (job_e_len_i != '0) && (job_e_len_i <= (16'd1 << job_n_log2_i))));
  retire_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    retire_buf |-> (down_q[retire_buf_id_i] && !comb_pending_o[retire_buf_id_i]));
  ch_read_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    ch_rd_en_i |-> down_q[ch_rd_buf_i]);
  wb_done_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    wb_done_valid_i |-> (wb_open_q != '0));

  load_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> (held && (job_out.buf_id == load_buf) && !down_q[load_buf]));
  hand_over_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_hs && job_out.buf_valid) |-> !down_q[job_out.buf_id]);
  take_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> (!down_q[take_buf] && !u_fe.owned_q[take_buf]));
  comb_read_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    comb_req_valid |-> ((wb_open_q == '0) && !wb_req_valid && (comb_pending_o == '0)));
`endif

  rank_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(rank_down_q[0] && down_q[0]) || (ch_rank[0] == rank_q[0])) &&
    (!(rank_down_q[1] && down_q[1]) || (ch_rank[1] == rank_q[1])));

  // inductive strengthening: a buffer is owned while the front end's job or a later one holds it
  logic [1:0] front_buf;

  always_comb begin
    front_buf = '0;
    if (held) begin
      front_buf[job_out.buf_id] = 1'b1;
    end
  end

  owned_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_fe.owned_q == (down_q | front_buf)) && ((down_q & front_buf) == '0));
  wb_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wb_open_q == 4'(u_fe.g_write_back.u_comb_wb.state_q inside {2'd2, 2'd3})) &&
    (comb_pending_o != 2'b11) &&
    ((u_fe.g_write_back.u_comb_wb.state_q == 2'd0) ? (comb_pending_o == '0) :
     ((comb_pending_o == (2'b01 << u_fe.g_write_back.u_comb_wb.buf_q)) &&
      u_fe.owned_q[u_fe.g_write_back.u_comb_wb.buf_q])) &&
    (!((u_fe.state_q inside {3'd3, 3'd4, 3'd5, 3'd6}) && u_fe.combining) || u_fe.wb_idle));
  load_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(u_fe.state_q inside {3'd2, 3'd3, 3'd4, 3'd5, 3'd6}) || job_out.buf_valid) &&
    ((u_fe.state_q != 3'd1) || !job_out.buf_valid) &&
    (!(u_fe.chunk_valid_q || u_fe.wr_en_q) ||
     (job_out.buf_valid && (u_fe.state_q inside {3'd4, 3'd5, 3'd6, 3'd7}))));

endmodule

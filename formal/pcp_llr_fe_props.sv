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
  input  frames_t              job_frames_i,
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
    job.job.frames           = job_frames_i;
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

  // a packed job's frames, rounded up to a power of two, fit the channel buffer
  logic [FRAMES_LOG2:0] frames_pow2;
  logic                 packed_fits;

  always_comb begin
    frames_pow2 = 1;
    for (int unsigned i = 0; i < FRAMES_LOG2; i++) begin
      if (((FRAMES_LOG2 + 1)'(1) << i) <= (FRAMES_LOG2 + 1)'(job_frames_i)) begin
        frames_pow2 = (FRAMES_LOG2 + 1)'(2) << i;
      end
    end
  end

  assign packed_fits = ((32'(frames_pow2) << job_n_log2_i) <= 32'(N_MAX));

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
                     (job_e_len_i != '0) && (job_e_len_i <= (16'd1 << job_n_log2_i)) &&
                     ((job_frames_i == '0) || (!job_combine_i && packed_fits))));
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
                     (job_e_len_i != '0) && (job_e_len_i <= (16'd1 << job_n_log2_i)) &&
                     ((job_frames_i == '0) || (!job_combine_i && packed_fits))));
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
    (!(u_fe.chunk_valid || u_fe.wr_en) ||
     (job_out.buf_valid && (u_fe.state_q inside {3'd4, 3'd5, 3'd6, 3'd7}))));

  // the frame split starts each load from its first chunk, and the placement trails it by the
  // chunk in flight
  localparam int unsigned SPLIT_IDX_W = N_MAX_LOG2 - 4;
  localparam int unsigned RUN_W = N_MAX_LOG2 + 3;

  logic [3:0]             tok_n_log2;
  frames_t                tok_frames;
  logic [15:0]            tok_e_len;
  logic                   split_clear;
  logic                   place_clear;
  logic                   loading_job;
  logic [SPLIT_IDX_W:0]   chunks_total;
  logic [SPLIT_IDX_W:0]   half_chunks;
  logic [SPLIT_IDX_W:0]   back_chunk;
  frames_t                back_frame;
  logic [SPLIT_IDX_W+5:0] back_base;
  logic [SPLIT_IDX_W+5:0] low_count;
  logic [SPLIT_IDX_W+5:0] high_count;
  logic [SPLIT_IDX_W:0]   back_in_half;
  logic [N_MAX_LOG2+1:0]  frame_sent;

  assign tok_n_log2   = u_fe.tok_q.job.n_log2;
  assign tok_frames   = u_fe.tok_q.job.frames;
  assign tok_e_len    = u_fe.tok_q.job.e_len;
  assign split_clear  = (u_fe.state_q inside {3'd0, 3'd1, 3'd2, 3'd3});
  assign place_clear  = (u_fe.state_q inside {3'd1, 3'd2, 3'd3});
  assign loading_job  = (u_fe.state_q inside {3'd4, 3'd5, 3'd6});
  assign chunks_total = u_fe.u_split.chunks_total;
  assign frame_sent   = ((u_fe.u_split.chunk_pos > u_fe.u_split.end_pos) ? u_fe.u_split.end_pos :
                         (u_fe.u_split.chunk_pos > u_fe.u_split.start_pos) ?
                         u_fe.u_split.chunk_pos : u_fe.u_split.start_pos) - u_fe.u_split.start_pos;
  assign half_chunks  = u_fe.u_split.half_chunks;

  always_comb begin
    back_chunk = u_fe.u_split.chunk_q;
    back_frame = u_fe.u_split.frame_q;
    if (u_fe.u_place.chunk_valid_q) begin
      if (u_fe.u_split.chunk_q == '0) begin
        back_chunk = chunks_total - 1'b1;
        back_frame = u_fe.u_split.frame_q - 1'b1;
      end else begin
        back_chunk = u_fe.u_split.chunk_q - 1'b1;
      end
    end
    back_base    = (SPLIT_IDX_W + 6)'(back_frame) << (tok_n_log2 - 4'd5);
    back_in_half = (back_chunk >= half_chunks) ? back_chunk - half_chunks : back_chunk;
    low_count    = back_base + (SPLIT_IDX_W + 6)'((back_chunk < half_chunks) ? back_chunk : half_chunks);
    high_count   = back_base + (SPLIT_IDX_W + 6)'((back_chunk > half_chunks) ?
                                                  back_chunk - half_chunks : '0);
  end

  // a token past the idle state is a job that the assumptions allow
  logic [FRAMES_LOG2:0] tok_pow2;

  always_comb begin
    tok_pow2 = 1;
    for (int unsigned i = 0; i < FRAMES_LOG2; i++) begin
      if (((FRAMES_LOG2 + 1)'(1) << i) <= (FRAMES_LOG2 + 1)'(tok_frames)) begin
        tok_pow2 = (FRAMES_LOG2 + 1)'(2) << i;
      end
    end
  end

  tok_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_fe.state_q == 3'd0) ||
    ((tok_n_log2 >= 4'(N_MIN_LOG2)) && (tok_n_log2 <= 4'(N_MAX_LOG2)) && (tok_e_len != '0) &&
     (tok_e_len <= (16'd1 << tok_n_log2)) &&
     ((tok_frames == '0) ||
      (!u_fe.tok_q.job.flags.combine && ((32'(tok_pow2) << tok_n_log2) <= 32'(N_MAX))))));

  split_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!split_clear || ((u_fe.u_split.chunk_q == '0) && (u_fe.u_split.frame_q == '0) &&
                      (u_fe.u_split.base_q == '0) && (u_fe.u_split.run_q == '0) &&
                      (u_fe.u_split.total_q == '0) && (u_fe.u_split.frame_bytes_q == '0) &&
                      (u_fe.u_split.beats_q == '0) && !u_fe.u_place.chunk_valid_q)) &&
    (!(u_fe.state_q inside {3'd2, 3'd3, 3'd4, 3'd5, 3'd6}) ||
     ((32'(u_fe.u_split.in_len_q) == (32'(tok_frames) + 32'd1) * 32'(tok_e_len)) &&
      (u_fe.u_split.start_pos == u_fe.u_split.start_next) &&
      (32'(u_fe.u_split.end_pos) == 32'(u_fe.u_split.start_next) + 32'(tok_e_len)) &&
      (u_fe.u_split.wrap_step_q ==
       (N_MAX_LOG2 + 3)'(32'(tok_e_len) - (32'd1 << tok_n_log2) + 32'd16)))) &&
    (!(u_fe.state_q inside {3'd4, 3'd5, 3'd6, 3'd7}) ||
     ((u_fe.u_split.frame_q <= tok_frames) && (u_fe.u_split.chunk_q <= chunks_total) &&
      ((u_fe.u_split.chunk_q < chunks_total) || (u_fe.u_split.frame_q == tok_frames)) &&
      (32'(u_fe.u_split.base_q) == (32'(u_fe.u_split.frame_q) << (tok_n_log2 - 4'd5))) &&
      (32'(u_fe.u_split.total_q) ==
       32'(u_fe.u_split.frame_q) * 32'(tok_e_len) + 32'(u_fe.u_split.frame_bytes_q)) &&
      (32'(u_fe.u_split.frame_bytes_q) == 32'(frame_sent)) &&
      (u_fe.u_split.run_q == u_fe.u_split.run_expect) &&
      ((32'(u_fe.u_split.beats_q) << 4) >= 32'(u_fe.u_split.total_q)) &&
      ((32'(u_fe.u_split.beats_q) << 4) < 32'(u_fe.u_split.total_q) + 32'd16))));

  // every byte of every frame is taken once, from the two beats held, and the load ends with
  // every beat of the job taken
  split_window_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_fe.u_split.go_i && u_fe.u_split.chunk_sent) ||
    ((!u_fe.u_split.first_lead[RUN_W-1] || (u_fe.u_split.first_lead >= -RUN_W'(16))) &&
     (u_fe.u_split.last_lead[RUN_W-1] || (u_fe.u_split.last_lead < RUN_W'(16)))));
  split_frame_bytes_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_fe.u_split.go_i && u_fe.u_split.frame_end) ||
    (u_fe.u_split.frame_bytes_q + 16'(u_fe.u_split.chunk_bytes) == tok_e_len));
  split_job_bytes_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_fe.u_split.go_i && u_fe.u_split.frame_end && u_fe.u_split.last_frame) ||
    (32'(u_fe.u_split.total_next) == (32'(tok_frames) + 32'd1) * 32'(tok_e_len)));
  split_beats_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((u_fe.state_q == 3'd4) && u_fe.loaded) ||
    ((32'(u_fe.u_split.beats_q) << 4) >= (32'(tok_frames) + 32'd1) * 32'(tok_e_len)) &&
    ((32'(u_fe.u_split.beats_q) << 4) < (32'(tok_frames) + 32'd1) * 32'(tok_e_len) + 32'd16));

  // each half word slot of every frame is written once, in order, and inside the frame's region
  place_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_fe.u_place.chunk_valid_q ||
    (32'(u_fe.u_place.chunk_slot_q) == 32'(u_fe.u_place.next_slot_q[u_fe.u_place.chunk_half_q])));
  place_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_fe.u_place.chunk_valid_q ||
    ((32'(u_fe.u_place.chunk_slot_q) >= 32'(u_fe.u_place.frame_base)) &&
     (32'(u_fe.u_place.chunk_slot_q) <
      32'(u_fe.u_place.frame_base) + 32'(u_fe.u_place.frame_slots))));
  place_count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_fe.u_place.chunk_valid_q && u_fe.u_place.chunk_last_q) ||
    (32'(u_fe.u_place.frame_placed_q) + 32'd16 == 32'd1 << tok_n_log2));
  place_tail_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_fe.u_place.chunk_valid_q && u_fe.u_place.chunk_tail_q) ||
    (32'(u_fe.u_place.chunk_slot_q) + 32'd1 == 32'(u_fe.u_place.job_slots)));
  place_region_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_fe.u_place.wr_en_q || (32'(u_fe.u_place.wr_addr_q) < 32'(u_fe.u_place.job_slots)));

  // frame ends inside beats
  two_bounds_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_fe.u_split.go_i && u_fe.u_split.frame_end && (u_fe.u_split.frame_q != '0) &&
    (u_fe.u_split.beats_next == u_fe.u_split.end_beat_q));
  frame_crosses_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_fe.u_split.go_i && u_fe.u_split.need_beat_o && (u_fe.u_split.frame_q != '0) &&
    u_fe.u_split.first_lead[RUN_W-1]);
  last_mid_beat_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_fe.u_split.go_i && u_fe.u_split.frame_end && u_fe.u_split.last_frame &&
    (u_fe.u_split.frame_q != '0) && (u_fe.u_split.total_next[3:0] != '0));
  packed_out_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_hs && (job_out.job.frames != '0) && (job_out.status == ST_OK));

  place_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!place_clear || ((u_fe.u_place.next_slot_q == '0) && (u_fe.u_place.frame_placed_q == '0) &&
                      !u_fe.u_place.wr_en_q)) &&
    (!loading_job ||
     ((32'(u_fe.u_place.next_slot_q[0]) == 32'(low_count)) &&
      (32'(u_fe.u_place.next_slot_q[1]) == 32'(high_count)) &&
      (32'(u_fe.u_place.frame_placed_q) ==
       ((back_chunk == chunks_total) ? 32'd0 : 32'(back_chunk) << 4)) &&
      (!u_fe.u_place.chunk_valid_q ||
       ((u_fe.u_place.chunk_frame_q == back_frame) &&
        (32'(u_fe.u_place.chunk_idx_q) == 32'(back_chunk)) &&
        (u_fe.u_place.chunk_half_q == (back_chunk >= half_chunks)) &&
        (32'(u_fe.u_place.chunk_slot_q) == 32'(back_base) + 32'(back_in_half)) &&
        (u_fe.u_place.chunk_last_q == (back_chunk + 1'b1 == chunks_total)) &&
        (u_fe.u_place.chunk_tail_q ==
         ((back_frame == tok_frames) && (back_in_half + 1'b1 == half_chunks))))))));

endmodule

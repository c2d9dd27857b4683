`include "pcp_assert.svh"

module pcp_llr_fe
  import pcp_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // jobs from the profile stage
  input  logic                                job_valid_i,
  output logic                                job_ready_o,
  input  dec_token_t                          job_i,

  // loaded jobs to the decode core
  output logic                                job_valid_o,
  input  logic                                job_ready_i,
  output dec_token_t                          job_o,

  input  logic [JOB_SLOTS-1:0]                abort_i,
  input  retire_t                             retire_i,

  // llr input client
  output logic                                rd_req_valid_o,
  input  logic                                rd_req_ready_i,
  output dma_req_t                            rd_req_o,
  output logic                                rd_cancel_o,
  input  logic                                rd_beat_valid_i,
  output logic                                rd_beat_ready_o,
  input  dma_rd_beat_t                        rd_beat_i,

  // combining buffer read client
  output logic                                comb_req_valid_o,
  input  logic                                comb_req_ready_i,
  output dma_req_t                            comb_req_o,
  output logic                                comb_cancel_o,
  input  logic                                comb_beat_valid_i,
  output logic                                comb_beat_ready_o,
  input  dma_rd_beat_t                        comb_beat_i,

  // combining buffer write client
  output logic                                wb_req_valid_o,
  input  logic                                wb_req_ready_i,
  output dma_req_t                            wb_req_o,
  output logic                                wb_beat_valid_o,
  input  logic                                wb_beat_ready_i,
  output dma_wr_beat_t                        wb_beat_o,
  input  logic                                wb_done_valid_i,
  output logic                                wb_done_ready_o,
  input  status_e                             wb_done_status_i,

  // write-back start, which closes the job's abort window
  output logic                                comb_start_valid_o,
  input  logic                                comb_start_ready_i,
  output job_id_t                             comb_start_id_o,

  // per channel buffer: write-back not yet done, done with every response OKAY, and the
  // status of a failed one
  output logic [1:0]                          comb_pending_o,
  output logic [1:0]                          comb_written_o,
  output status_e [1:0]                       comb_status_o,

  // channel buffer port for the decode core, RAM_RD_LAT cycles
  input  logic                                ch_rd_en_i,
  input  logic                                ch_rd_buf_i,
  input  logic [CH_ADDR_W-1:0]                ch_rd_addr_i,
  output logic [1:0][LANES-1:0][CH_W-1:0]     ch_rd_data_o,

  // ranked positions of each buffer, stable while the buffer is decoded
  output chase_rank_t [1:0]                   ch_rank_o
);

  localparam int unsigned CHUNK = BEAT_BYTES;
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK);
  localparam int unsigned CHUNK_IDX_W = N_MAX_LOG2 - CHUNK_LOG2;

  if (LANES < CHUNK) begin : g_lanes_check
    $error("pcp_llr_fe needs at least 16 lanes");
  end

  typedef enum logic [2:0] {
    F_IDLE,
    F_BUF,
    F_HOLD,
    F_REQ,
    F_LOAD,
    F_FINAL,
    F_START,
    F_OUT
  } fe_state_e;

  fe_state_e             state_q;
  dec_token_t            tok_q;
  logic [1:0]            owned_q;
  logic                  killed_q;
  logic                  seen_last_q;
  logic                  comb_last_q;
  logic                  llr_req_done_q;
  logic                  comb_req_done_q;
  logic                  combining;
  logic                  wb_idle;
  logic                  wb_start;
  logic                  aborted;
  logic                  free_buf;
  logic                  single;
  logic                  take_buf;

  assign aborted      = abort_i[tok_q.job.id];
  assign combining    = COMBINE_EN && tok_q.job.flags.combine;
  assign free_buf     = owned_q[0];
  assign single       = (tok_q.job.frames == '0);

  // requests, the combining buffer beside the input
  logic        draining;
  logic        req_done;
  logic [31:0] in_len;

  assign draining = ((state_q == F_LOAD) || (state_q == F_FINAL)) && killed_q;
  assign req_done = (llr_req_done_q || rd_req_ready_i) &&
                    (!combining || comb_req_done_q || comb_req_ready_i);

  assign rd_req_valid_o = (state_q == F_REQ) && !llr_req_done_q;
  assign rd_req_o.addr  = tok_q.job.in_addr;
  assign rd_req_o.len   = in_len;
  assign rd_req_o.sg    = tok_q.job.flags.in_sg;
  assign rd_cancel_o    = draining && !seen_last_q;

  assign comb_req_valid_o = (state_q == F_REQ) && combining && !comb_req_done_q;
  assign comb_req_o.addr  = tok_q.job.comb_addr;
  assign comb_req_o.len   = 32'(1) << tok_q.job.n_log2;
  assign comb_req_o.sg    = tok_q.job.flags.comb_sg;
  assign comb_cancel_o    = draining && combining && !comb_last_q;

  // chunk of sixteen positions per cycle, from both streams at once
  logic       loading;
  logic       pending;
  logic       need_beat;
  logic       chunk_go;
  logic       beat_take;
  logic       beat_error;
  logic       llr_ok;
  logic       comb_take;
  logic       comb_error;
  logic       comb_ok;
  logic       load_fail;
  logic       streams_end;

  assign loading    = (state_q == F_LOAD) && pending;
  assign beat_error = rd_beat_valid_i && rd_beat_i.status != ST_OK;
  assign comb_error = comb_beat_valid_i && comb_beat_i.status != ST_OK;
  assign llr_ok     = !need_beat || (rd_beat_valid_i && !beat_error);
  assign comb_ok    = !combining || (comb_beat_valid_i && !comb_error);
  assign chunk_go   = loading && !aborted && llr_ok && comb_ok;

  // a failed or aborted load takes what either stream offers, and its data is dropped
  assign rd_beat_ready_o   = (loading && need_beat &&
                              (!combining || comb_beat_valid_i || beat_error || aborted)) ||
                             ((state_q == F_FINAL) && !seen_last_q);
  assign comb_beat_ready_o = combining &&
                             ((loading && (llr_ok || beat_error || aborted)) ||
                              ((state_q == F_FINAL) && !comb_last_q));
  assign beat_take       = rd_beat_valid_i && rd_beat_ready_o;
  assign comb_take         = comb_beat_valid_i && comb_beat_ready_o;
  assign load_fail         = (beat_take && beat_error) || (comb_take && comb_error);
  assign streams_end       = (seen_last_q || (beat_take && rd_beat_i.last)) &&
                             (!combining || comb_last_q || (comb_take && comb_beat_i.last));

  // frames split from the byte stream, then placed in half words
  logic [CHUNK-1:0][CH_W-1:0] split_llr;
  logic [CHUNK_IDX_W-1:0]     split_idx;
  frames_t                    split_frame;
  logic                       split_last;
  logic                       split_half;
  logic [CHUNK_IDX_W-2:0]     split_slot;
  logic                       split_tail;
  logic [N_MAX_LOG2:0]        sent_first;
  logic [N_MAX_LOG2:0]        sent_end;
  logic                       chunk_valid;
  logic [CHUNK_IDX_W-1:0]     chunk_idx;
  logic [CHUNK-1:0][CH_W-1:0] chunk_sum;
  logic                       wr_en;
  logic                       wr_half;
  logic [CH_ADDR_W-1:0]       wr_addr;
  logic [LANES-1:0][CH_W-1:0] wr_data;

  pcp_llr_split u_split (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .n_log2_i      (tok_q.job.n_log2),
    .e_len_i       (tok_q.job.e_len),
    .puncture_i    (tok_q.job.flags.puncture),
    .frames_i      (tok_q.job.frames),
    .in_len_o      (in_len),
    .restart_i     ((state_q == F_OUT) && job_ready_i),
    .go_i          (chunk_go),
    .beat_i        (rd_beat_i.data),
    .pending_o     (pending),
    .need_beat_o   (need_beat),
    .chunk_llr_o   (split_llr),
    .chunk_idx_o   (split_idx),
    .chunk_frame_o (split_frame),
    .chunk_last_o  (split_last),
    .chunk_half_o  (split_half),
    .chunk_slot_o  (split_slot),
    .chunk_tail_o  (split_tail),
    .sent_first_o  (sent_first),
    .sent_end_o    (sent_end)
  );

  pcp_llr_place u_place (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (state_q == F_IDLE),
    .combining_i   (combining),
    .n_log2_i      (tok_q.job.n_log2),
    .frames_i      (tok_q.job.frames),
    .go_i          (chunk_go),
    .chunk_llr_i   (split_llr),
    .stored_i      (comb_beat_i.data),
    .chunk_idx_i   (split_idx),
    .chunk_frame_i (split_frame),
    .chunk_last_i  (split_last),
    .chunk_half_i  (split_half),
    .chunk_slot_i  (split_slot),
    .chunk_tail_i  (split_tail),
    .chunk_valid_o (chunk_valid),
    .chunk_idx_o   (chunk_idx),
    .chunk_sum_o   (chunk_sum),
    .wr_en_o       (wr_en),
    .wr_half_o     (wr_half),
    .wr_addr_o     (wr_addr),
    .wr_data_o     (wr_data)
  );

  // least reliable transmitted positions, ranked from the values written into the buffer; a packed
  // job has no Chase stage, so its frames are left out
  logic rank_idle;

  pcp_llr_rank u_rank (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (take_buf),
    .clear_buf_i   (free_buf),
    .load_i        ((state_q == F_LOAD) && single),
    .load_buf_i    (tok_q.buf_id),
    .chunk_valid_i (chunk_valid),
    .chunk_idx_i   (chunk_idx),
    .chunk_llr_i   (chunk_sum),
    .sent_first_i  (sent_first),
    .sent_end_i    (sent_end),
    .idle_o        (rank_idle),
    .rank_o        (ch_rank_o)
  );

  // combining buffer write-back, from the sums in the channel buffer
  logic                            wb_rd_en;
  logic                            wb_rd_buf;
  logic [CH_ADDR_W-1:0]            wb_rd_addr;
  logic [1:0][LANES-1:0][CH_W-1:0] wb_rd_data;

  pcp_chan_mem u_chan_mem (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_en_i      (wr_en),
    .wr_buf_i     (tok_q.buf_id),
    .wr_half_i    (wr_half),
    .wr_addr_i    (wr_addr),
    .wr_data_i    (wr_data),
    .rd_en_i      (ch_rd_en_i),
    .rd_buf_i     (ch_rd_buf_i),
    .rd_addr_i    (ch_rd_addr_i),
    .rd_data_o    (ch_rd_data_o),
    .wb_rd_en_i   (wb_rd_en),
    .wb_rd_buf_i  (wb_rd_buf),
    .wb_rd_addr_i (wb_rd_addr),
    .wb_rd_data_o (wb_rd_data)
  );

  assign take_buf = (state_q == F_BUF) && !aborted && (owned_q != 2'b11);

  if (COMBINE_EN) begin : g_write_back
    dma_req_t wb_start_req;

    assign wb_start_req.addr = tok_q.job.comb_addr;
    assign wb_start_req.len  = 32'(1) << tok_q.job.n_log2;
    assign wb_start_req.sg   = tok_q.job.flags.comb_sg;

    pcp_comb_wb u_comb_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (wb_start),
      .start_buf_i      (tok_q.buf_id),
      .start_n_log2_i   (tok_q.job.n_log2),
      .start_req_i      (wb_start_req),
      .idle_o           (wb_idle),
      .clear_i          ({take_buf && free_buf, take_buf && !free_buf}),
      .pending_o        (comb_pending_o),
      .written_o        (comb_written_o),
      .status_o         (comb_status_o),
      .ch_grant_i       (!(ch_rd_en_i && ch_rd_buf_i == wb_rd_buf)),
      .ch_rd_en_o       (wb_rd_en),
      .ch_rd_buf_o      (wb_rd_buf),
      .ch_rd_addr_o     (wb_rd_addr),
      .ch_rd_data_i     (wb_rd_data),
      .wr_req_valid_o   (wb_req_valid_o),
      .wr_req_ready_i   (wb_req_ready_i),
      .wr_req_o         (wb_req_o),
      .wr_beat_valid_o  (wb_beat_valid_o),
      .wr_beat_ready_i  (wb_beat_ready_i),
      .wr_beat_o        (wb_beat_o),
      .wr_done_valid_i  (wb_done_valid_i),
      .wr_done_ready_o  (wb_done_ready_o),
      .wr_done_status_i (wb_done_status_i)
    );
  end else begin : g_no_write_back
    assign wb_idle         = 1'b1;
    assign wb_rd_en        = 1'b0;
    assign wb_rd_buf       = 1'b0;
    assign wb_rd_addr      = '0;
    assign wb_req_valid_o  = 1'b0;
    assign wb_req_o        = '0;
    assign wb_beat_valid_o = 1'b0;
    assign wb_beat_o       = '0;
    assign wb_done_ready_o = 1'b1;
    assign comb_pending_o  = '0;
    assign comb_written_o  = '0;
    assign comb_status_o   = {ST_OK, ST_OK};

    // the combining clients are tied off in this build
    logic unused_comb;
    assign unused_comb = ^{wb_start, wb_rd_data, wb_req_ready_i, wb_beat_ready_i, wb_done_valid_i,
                           wb_done_status_i, comb_beat_i.data, comb_beat_i.bytes};
  end

  // job control
  logic loaded;
  logic abortable;

  assign loaded    = !pending && !chunk_valid && !wr_en && rank_idle;
  assign abortable = (state_q == F_BUF) || (state_q == F_HOLD) || (state_q == F_LOAD) ||
                     (state_q == F_FINAL) || (state_q == F_START);

  assign job_ready_o = (state_q == F_IDLE);
  assign job_valid_o = (state_q == F_OUT);
  assign job_o       = tok_q;

  assign comb_start_valid_o = (state_q == F_START) && !aborted && (tok_q.status == ST_OK);
  assign comb_start_id_o    = tok_q.job.id;
  assign wb_start           = comb_start_valid_o && comb_start_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= F_IDLE;
      owned_q         <= '0;
      killed_q        <= 1'b0;
      seen_last_q     <= 1'b0;
      comb_last_q     <= 1'b0;
      llr_req_done_q  <= 1'b0;
      comb_req_done_q <= 1'b0;
    end else begin
      if (retire_i.valid && retire_i.buf_valid) begin
        owned_q[retire_i.buf_id] <= 1'b0;
      end
      if (take_buf) begin
        owned_q[free_buf] <= 1'b1;
      end
      if (rd_req_valid_o && rd_req_ready_i) begin
        llr_req_done_q <= 1'b1;
      end
      if (comb_req_valid_o && comb_req_ready_i) begin
        comb_req_done_q <= 1'b1;
      end
      if (beat_take && rd_beat_i.last) begin
        seen_last_q <= 1'b1;
      end
      if (comb_take && comb_beat_i.last) begin
        comb_last_q <= 1'b1;
      end
      unique case (state_q)
        F_IDLE: begin
          if (job_valid_i) begin
            state_q <= (job_i.status != ST_OK) ? F_OUT : F_BUF;
          end
        end
        F_BUF: begin
          if (aborted) begin
            state_q <= F_OUT;
          end else if (take_buf) begin
            state_q <= combining ? F_HOLD : F_REQ;
          end
        end
        // the combining read waits for every earlier write-back to be done
        F_HOLD: begin
          if (aborted) begin
            state_q <= F_OUT;
          end else if (wb_idle) begin
            state_q <= F_REQ;
          end
        end
        F_REQ: begin
          if (req_done) begin
            state_q <= F_LOAD;
          end
        end
        F_LOAD: begin
          if (load_fail || aborted) begin
            killed_q <= 1'b1;
            state_q  <= streams_end ? F_OUT : F_FINAL;
          end else if (loaded) begin
            state_q <= !streams_end ? F_FINAL : combining ? F_START : F_OUT;
          end
        end
        F_FINAL: begin
          if (streams_end) begin
            state_q <= (combining && !killed_q) ? F_START : F_OUT;
          end
        end
        F_START: begin
          if (wb_start || aborted || tok_q.status != ST_OK) begin
            state_q <= F_OUT;
          end
        end
        // the load state returns to its reset values for the next job
        F_OUT: begin
          if (job_ready_i) begin
            state_q         <= F_IDLE;
            killed_q        <= 1'b0;
            seen_last_q     <= 1'b0;
            comb_last_q     <= 1'b0;
            llr_req_done_q  <= 1'b0;
            comb_req_done_q <= 1'b0;
          end
        end
        default: state_q <= F_IDLE;
      endcase
    end
  end

  // token
  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      tok_q           <= job_i;
      tok_q.buf_valid <= 1'b0;
      tok_q.buf_id    <= 1'b0;
    end else begin
      if (take_buf) begin
        tok_q.buf_valid <= 1'b1;
        tok_q.buf_id    <= free_buf;
      end
      // a failed read is taken from the port, because the load may not be ready for its beat
      // for many cycles, for example over a punctured head or while the other stream waits
      if (beat_error && tok_q.status == ST_OK) begin
        tok_q.status <= rd_beat_i.status;
      end else if (comb_error && tok_q.status == ST_OK) begin
        tok_q.status <= comb_beat_i.status;
      end else if (abortable && aborted && tok_q.status == ST_OK) begin
        tok_q.status <= ST_ABORTED;
      end
    end
  end

  // buffers handed to the core, until they retire
  logic [1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (job_valid_o && job_ready_i && tok_q.buf_valid && (tok_q.buf_id == 1'(b))) begin
          passed_q[b] <= 1'b1;
        end else if (retire_i.valid && retire_i.buf_valid && (retire_i.buf_id == 1'(b))) begin
          passed_q[b] <= 1'b0;
        end
      end
    end
  end

  chase_rank_t out_rank;
  assign out_rank = ch_rank_o[tok_q.buf_id];

  // the slot half of retire belongs to the profile cache
  logic unused_retire;
  assign unused_retire = ^retire_i.slots;

  // checks
  `PCP_ASSERT_HANDSHAKE(job_in_hs_a, job_valid_i, job_ready_o, job_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(job_out_hs_a, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(req_hs_a, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(comb_req_hs_a, comb_req_valid_o, comb_req_ready_i, comb_req_o, clk_i,
                        rst_ni)
  `PCP_ASSERT(retire_owned_a, !(retire_i.valid && retire_i.buf_valid) || owned_q[retire_i.buf_id],
              clk_i, rst_ni)
  `PCP_ASSERT(retire_written_back_a,
              !(retire_i.valid && retire_i.buf_valid) || !comb_pending_o[retire_i.buf_id], clk_i,
              rst_ni)
  `PCP_ASSERT(take_free_a, !take_buf || !owned_q[free_buf], clk_i, rst_ni)
  `PCP_ASSERT(write_owned_a, !wr_en || (owned_q[tok_q.buf_id] && tok_q.buf_valid), clk_i, rst_ni)
  `PCP_ASSERT(write_not_passed_a, !wr_en || !passed_q[tok_q.buf_id], clk_i, rst_ni)
  `PCP_ASSERT(load_not_passed_a,
              (state_q != F_LOAD) || (tok_q.buf_valid && !passed_q[tok_q.buf_id]), clk_i, rst_ni)
  `PCP_ASSERT(take_not_passed_a, !take_buf || !passed_q[free_buf], clk_i, rst_ni)
  `PCP_ASSERT(rank_final_a, !job_valid_o || (tok_q.status != ST_OK) || rank_idle, clk_i, rst_ni)
  `PCP_ASSERT(rank_out_stable_a, (job_valid_o && tok_q.buf_valid) |=> $stable(out_rank), clk_i,
              rst_ni)
  `PCP_ASSERT(wb_read_owned_a, !wb_rd_en || owned_q[wb_rd_buf], clk_i, rst_ni)
  `PCP_ASSERT(beat_bytes_a, !beat_take || rd_beat_i.last || rd_beat_i.bytes == 5'd16, clk_i, rst_ni)
  `PCP_ASSERT(comb_bytes_a,
              !(comb_take && comb_beat_i.status == ST_OK) || comb_beat_i.bytes == 5'd16, clk_i,
              rst_ni)
  `PCP_ASSERT(error_last_a, !beat_take || rd_beat_i.status == ST_OK || rd_beat_i.last, clk_i,
              rst_ni)
  `PCP_ASSERT(comb_error_last_a, !comb_take || comb_beat_i.status == ST_OK || comb_beat_i.last,
              clk_i, rst_ni)
  `PCP_ASSERT(no_beat_after_last_a, !beat_take || !seen_last_q, clk_i, rst_ni)
  `PCP_ASSERT(no_comb_after_last_a, !comb_take || !comb_last_q, clk_i, rst_ni)
  `PCP_ASSERT(comb_lockstep_a, !(chunk_go && combining) || comb_take, clk_i, rst_ni)
  `PCP_ASSERT(error_raised_a, $past(beat_error || comb_error) |-> (tok_q.status != ST_OK), clk_i,
              rst_ni)
  `PCP_ASSERT(cancel_held_a, (rd_cancel_o && !(beat_take && rd_beat_i.last)) |=> rd_cancel_o,
              clk_i, rst_ni)
  `PCP_ASSERT(comb_cancel_held_a,
              (comb_cancel_o && !(comb_take && comb_beat_i.last)) |=> comb_cancel_o, clk_i, rst_ni)
  `PCP_ASSERT(start_idle_a, !comb_start_valid_o || wb_idle, clk_i, rst_ni)
  `PCP_ASSERT(combine_accepted_a,
              !(job_valid_i && job_i.status == ST_OK && job_i.job.flags.combine) || COMBINE_EN,
              clk_i, rst_ni)
  `PCP_ASSERT(
    packed_plain_a,
    !(job_valid_i && job_i.status == ST_OK && job_i.job.frames != '0) || (!job_i.job.flags.combine && ((32'({1'b0, job_i.job.frames}) + 32'd1) << job_i.job.n_log2 <= 32'(N_MAX))),
    clk_i, rst_ni)
  `PCP_ASSERT(out_buffer_a, !job_valid_o || job_o.status != ST_OK || job_o.buf_valid, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(job_valid_known_a, job_valid_i, clk_i, rst_ni)

  for (genvar b = 0; b < 2; b++) begin : g_rank_check
    `PCP_ASSERT(rank_passed_stable_a, passed_q[b] |=> $stable(ch_rank_o[b]), clk_i, rst_ni)
  end

endmodule

`include "pcp_assert.svh"

module pcp_select
  import pcp_pkg::*;
  import pcp_core_pkg::path_t;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // decoded jobs from the core
  input  logic                   job_valid_i,
  output logic                   job_ready_o,
  input  dec_token_t             job_i,

  // finished jobs to the queue, after the result's last write response
  output logic                   done_valid_o,
  input  logic                   done_ready_i,
  output dec_token_t             done_o,

  input  logic [JOB_SLOTS-1:0]   abort_i,
  output logic                   wb_start_valid_o,
  output job_id_t                wb_start_id_o,

  // codeword port of the core
  output logic                   cw_rd_en_o,
  output logic [CW_ADDR_W-1:0]   cw_rd_addr_o,
  output path_t                  cw_rd_rank_o,
  input  logic [LANES-1:0]       cw_rd_data_i,
  output logic                   sel_release_o,

  // decision on a further attempt, which comes back on the job port
  output logic                   decide_valid_o,
  input  logic                   decide_ready_i,
  output logic                   decide_retry_o,
  output chase_tag_t             decide_tag_o,

  // mask port of the profile cache
  output logic                   mask_rd_en_o,
  output logic [MASK_ADDR_W-1:0] mask_rd_addr_o,
  input  logic [LANES-1:0]       mask_rd_data_i,

  // result write client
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

  localparam int unsigned CNT_W = LANES_LOG2 + 1;
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2;
  localparam int unsigned LINE_ADDR_W = N_MAX_LOG2 - $clog2(AXI_DATA_W);
  localparam int unsigned WORD_BYTES_W = $clog2(LANES / 8 + 1);
  localparam int unsigned FRAME_CNT_W = FRAMES_LOG2 + 1;

  if (LANES > AXI_DATA_W || LANES < 16) begin : g_lanes_check
    $error("pcp_select supports 16 to 128 lanes");
  end

  typedef enum logic [2:0] {
    A_IDLE,
    A_RUN,
    A_TAIL,
    A_FLUSH,
    A_CRC,
    A_DRAIN,
    A_PUSH,
    A_HOLD
  } sel_state_e;

  typedef struct packed {
    dec_token_t token;
    logic       uses_buf;
  } handoff_t;

  sel_state_e        state_q;
  dec_token_t        tok_q;
  logic              uses_q;
  logic              res_busy_q;
  logic              released_q;
  logic [31:0]       cycles_q;
  logic              counting_q;
  logic              aborted;
  logic [15:0]       payload_len;
  logic [WORD_IDX_W:0] words;

  // packed jobs, whose frames are read in turn as ranks
  logic              pack_job;
  logic              take_packed;
  frames_t           read_frame;
  logic [FRAMES_MAX-1:0] frame_mask;

  // list jobs
  path_t             rank;
  logic              retry;
  logic [31:0]       mark_q;
  logic              final_pass;
  logic              crc_done;
  logic              restart;
  logic              rewrite;
  logic              found;

  logic              handoff_in_ready;
  logic              handoff_push;
  logic              res_free;
  logic              take;
  logic              take_again;

  // further attempts
  logic              decide_owed;
  logic              decide_again;
  logic              decide_end;
  logic              quiet;
  logic [31:0]       resume_cycles;

  assign aborted     = abort_i[tok_q.job.id];
  assign quiet       = tok_q.chase.ran && !tok_q.chase.passed;
  assign payload_len = restart ? (tok_q.job.k_len - 16'(tok_q.job.crc_len)) :
                                 (job_i.job.k_len - 16'(job_i.job.crc_len));
  assign words       = (tok_q.job.n_log2 > 4'(LANES_LOG2)) ?
                       (WORD_IDX_W + 1)'(1) << (tok_q.job.n_log2 - 4'(LANES_LOG2)) :
                       (WORD_IDX_W + 1)'(1);
  assign pack_job      = (tok_q.job.frames != '0);
  assign take_packed = (job_i.job.frames != '0);
  assign frame_mask  = FRAMES_MAX'(((FRAMES_MAX + 1)'(2) << tok_q.job.frames) - 1'b1);

  // the result buffer is taken at the start of a selection and freed with its last beat
  // every further attempt comes back to the buffer its first attempt holds
  assign job_ready_o = handoff_in_ready && (((state_q == A_IDLE) && !res_busy_q) ||
                                            (state_q == A_HOLD));
  assign take        = job_valid_i && job_ready_o;
  assign take_again  = take && (state_q == A_HOLD);

  // codeword reads of the ranked path, information bit extraction
  logic             rd_idle;
  logic             rd_last;
  logic             word_valid;
  logic             word_last;
  logic             word_end;
  logic [LANES-1:0] word_cw;
  logic [LANES-1:0] word_bits;
  logic [CNT_W-1:0] word_count;
  logic             word_pop;
  logic             word_flush;

  // an abort waits for the reads in flight and for the crc to take a word it was offered
  logic             drain_done;
  logic             pack_out_valid;

  assign drain_done = rd_idle && !pack_out_valid;
  assign word_flush = (state_q == A_DRAIN) && drain_done;

  pcp_sel_read u_read (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (take || restart),
    .run_i          (state_q == A_RUN),
    .words_i        (words),
    .n_log2_i       (tok_q.job.n_log2),
    .prof_slot_i    (tok_q.prof.order[0]),
    .frames_i       (tok_q.job.frames),
    .frame_o        (read_frame),
    .cw_rd_en_o     (cw_rd_en_o),
    .cw_rd_addr_o   (cw_rd_addr_o),
    .cw_rd_data_i   (cw_rd_data_i),
    .mask_rd_en_o   (mask_rd_en_o),
    .mask_rd_addr_o (mask_rd_addr_o),
    .mask_rd_data_i (mask_rd_data_i),
    .flush_i        (word_flush),
    .word_valid_o   (word_valid),
    .word_ready_i   (word_pop),
    .word_last_o    (word_last),
    .word_end_o     (word_end),
    .word_cw_o      (word_cw),
    .word_bits_o    (word_bits),
    .word_count_o   (word_count),
    .idle_o         (rd_idle),
    .last_read_o    (rd_last)
  );

  assign cw_rd_rank_o = pack_job ? path_t'(read_frame) : rank;

  // payload packing and crc check
  logic             pack_in_ready;
  logic             pack_empty;
  logic             pack_out_taken;
  logic [LANES-1:0] pack_out_word;
  logic             crc_on;
  logic             crc_idle;
  logic             crc_match;
  logic             pack_clear;
  logic [CNT_W-1:0] pack_out_bits;
  logic             pack_out_end;
  logic [FRAMES_MAX-1:0]  frame_pass;
  logic [FRAME_CNT_W-1:0] frames_checked;
  logic             frames_done;
  logic             crc_init;
  logic             init_framed;

  assign crc_on     = (tok_q.job.crc_len != '0);
  assign pack_clear = take || word_flush || restart;
  assign word_pop   = (state_q == A_RUN) && word_valid && pack_in_ready;
  assign crc_init   = (take && job_i.status == ST_OK && job_i.job.crc_len != '0) || restart;
  assign init_framed = !restart && take_packed;

  pcp_sel_crc u_crc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_i        (crc_init),
    .init_poly_i   (restart ? tok_q.job.crc_poly : job_i.job.crc_poly),
    .init_len_i    (restart ? tok_q.job.crc_len : job_i.job.crc_len),
    .init_seed_i   (restart ? tok_q.job.crc_init : job_i.job.crc_init),
    .init_framed_i (init_framed),
    .init_tail_i   (init_framed ? CNT_W'(payload_len[LANES_LOG2-1:0]) : '0),
    .crc_len_i     (tok_q.job.crc_len),
    .frames_i      (tok_q.job.frames),
    .payload_len_i (payload_len),
    .clear_i       (pack_clear),
    .in_valid_i    (word_pop),
    .in_ready_o    (pack_in_ready),
    .in_bits_i     (word_bits),
    .in_count_i    (word_count),
    .in_end_i      (word_end),
    .tail_i        (state_q == A_TAIL),
    .empty_o       (pack_empty),
    .word_valid_o  (pack_out_valid),
    .word_taken_o  (pack_out_taken),
    .word_o        (pack_out_word),
    .word_bits_o   (pack_out_bits),
    .word_end_o    (pack_out_end),
    .idle_o        (crc_idle),
    .match_o       (crc_match),
    .frame_pass_o  (frame_pass),
    .frames_checked_o (frames_checked),
    .frames_done_o (frames_done)
  );

  // path choice
  assign crc_done = (state_q == A_CRC) && (!crc_on || (pack_job ? frames_done : crc_idle));

  pcp_sel_path u_path (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .take_i       (take),
    .paths_i      (pack_job ? LIST_W'(1) : tok_q.paths),
    .crc_on_i     (crc_on),
    .quiet_i      (quiet),
    .check_done_i (crc_done),
    .match_i      (crc_match),
    .aborted_i    (aborted),
    .hold_i       (decide_again),
    .rank_o       (rank),
    .retry_o      (retry),
    .final_pass_o (final_pass),
    .restart_o    (restart),
    .rewrite_o    (rewrite)
  );

  // an attempt that fails with a further one to follow goes back to the core
  // a pattern that passes lets the next job into the core before its result is written
  assign found         = crc_on && crc_match && !retry;
  assign decide_again  = crc_done && decide_owed && final_pass && !found && !aborted;
  assign decide_end    = decide_owed && (rewrite || (state_q == A_PUSH));
  assign resume_cycles = (tok_q.select_cycles != '1) ? tok_q.select_cycles + 1'b1 :
                         tok_q.select_cycles;

  pcp_sel_adapt u_adapt (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .take_i          (take),
    .again_i         (take_again),
    .id_i            (job_i.job.id),
    .status_i        (job_i.status),
    .adaptive_i      (job_i.job.flags.adaptive),
    .crc_on_i        (job_i.job.crc_len != '0),
    .chase_t_i       (job_i.job.flags.chase_t),
    .chase_p_i       (job_i.job.flags.chase_p),
    .attempts_i      (job_i.attempts),
    .chase_ran_i     (job_i.chase.ran),
    .chase_pattern_i (job_i.chase.pattern),
    .end_i           (decide_end),
    .retry_i         (decide_again),
    .owed_o          (decide_owed),
    .decide_valid_o  (decide_valid_o),
    .decide_ready_i  (decide_ready_i),
    .decide_retry_o  (decide_retry_o),
    .decide_tag_o    (decide_tag_o)
  );

  // result lines of 128 bits, each frame of a packed job from its own byte
  logic                    line_in;
  logic [LANES-1:0]        line_word;
  logic [WORD_BYTES_W-1:0] line_bytes;
  logic [WORD_BYTES_W-1:0] cw_bytes;
  logic                    line_end;
  logic                   res_wr_en;
  logic                   res_rd_en;
  logic [LINE_ADDR_W-1:0] res_rd_addr;
  beat_t                  res_rd_data;

  assign line_in   = !quiet && (tok_q.job.flags.out_codeword ? word_pop :
                                 (pack_out_taken && state_q != A_DRAIN));
  assign line_word = tok_q.job.flags.out_codeword ? word_cw : pack_out_word;
  assign line_end  = tok_q.job.flags.out_codeword ? word_end : pack_out_end;
  assign cw_bytes  = (tok_q.job.n_log2 >= 4'(LANES_LOG2)) ? WORD_BYTES_W'(LANES / 8) :
                     WORD_BYTES_W'(32'(1) << (tok_q.job.n_log2 - 4'd3));

  always_comb begin
    line_bytes = WORD_BYTES_W'(LANES / 8);
    if (pack_job) begin
      line_bytes = tok_q.job.flags.out_codeword ? cw_bytes :
                   WORD_BYTES_W'((pack_out_bits + CNT_W'(7)) >> 3);
    end
  end

  pcp_sel_line u_line (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (take || restart),
    .in_valid_i (line_in),
    .in_word_i  (line_word),
    .in_bytes_i (line_bytes),
    .flush_i    ((state_q == A_FLUSH) && !quiet),
    .wr_en_o    (res_wr_en),
    .rd_en_i    (res_rd_en),
    .rd_addr_i  (res_rd_addr),
    .rd_data_o  (res_rd_data)
  );

  // job control
  logic last_popped;
  assign last_popped = word_pop && word_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= A_IDLE;
      res_busy_q <= 1'b0;
      released_q <= 1'b0;
      uses_q     <= 1'b0;
      cycles_q   <= '0;
      counting_q <= 1'b0;
      mark_q     <= '0;
    end else begin
      if (res_free) begin
        res_busy_q <= 1'b0;
      end
      if (counting_q && cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
      case (state_q)
        A_IDLE: begin
          if (take) begin
            released_q <= 1'b0;
            if (job_i.status == ST_OK) begin
              res_busy_q <= 1'b1;
              uses_q     <= 1'b1;
              cycles_q   <= 32'd1;
              counting_q <= 1'b1;
              state_q    <= A_RUN;
            end else begin
              uses_q  <= 1'b0;
              state_q <= A_PUSH;
            end
          end
        end
        A_RUN: begin
          if (aborted) begin
            counting_q <= 1'b0;
            state_q    <= A_DRAIN;
          end else if (last_popped) begin
            state_q <= A_TAIL;
          end
        end
        A_TAIL: begin
          if (aborted) begin
            counting_q <= 1'b0;
            state_q    <= A_DRAIN;
          end else if (pack_empty) begin
            state_q <= A_FLUSH;
          end
        end
        A_FLUSH: begin
          if (final_pass && !quiet) begin
            counting_q <= 1'b0;
          end
          mark_q  <= (cycles_q != '1) ? cycles_q + 1'b1 : cycles_q;
          state_q <= A_CRC;
        end
        A_CRC: begin
          if (decide_again) begin
            counting_q <= 1'b0;
            state_q    <= A_HOLD;
          end else if (restart) begin
            state_q <= A_RUN;
          end else if (crc_done && aborted && (quiet || (!final_pass && !crc_match))) begin
            counting_q <= 1'b0;
            state_q    <= A_DRAIN;
          end else if (crc_done) begin
            counting_q <= 1'b0;
            state_q    <= A_PUSH;
          end
        end
        A_DRAIN: begin
          if (drain_done) begin
            state_q <= A_PUSH;
          end
        end
        A_PUSH: begin
          state_q <= A_IDLE;
        end
        A_HOLD: begin
          if (take) begin
            released_q <= 1'b0;
            if (job_i.status == ST_OK) begin
              cycles_q   <= resume_cycles;
              counting_q <= 1'b1;
              state_q    <= A_RUN;
            end else begin
              state_q <= A_PUSH;
            end
          end
        end
        default: state_q <= A_IDLE;
      endcase
      if (sel_release_o) begin
        released_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      tok_q               <= job_i;
      tok_q.crc_ok        <= 1'b0;
      tok_q.crc_pass      <= '0;
      tok_q.chase.passed  <= 1'b0;
      if (take_again) begin
        tok_q.select_cycles <= tok_q.select_cycles;
      end
    end else begin
      case (state_q)
        A_CRC: begin
          tok_q.crc_ok        <= pack_job ? (crc_on && frame_pass == frame_mask) : found;
          tok_q.crc_pass      <= (pack_job && crc_on) ? frame_pass : '0;
          tok_q.select_cycles <= (final_pass || quiet) ? cycles_q : mark_q;
          if (rewrite) begin
            tok_q.chase.passed <= 1'b1;
          end
        end
        A_DRAIN: begin
          tok_q.status        <= ST_ABORTED;
          tok_q.select_cycles <= cycles_q;
        end
        default: ;
      endcase
    end
  end

  // release the codeword once its last word has been read, or when an abort ends the reads
  // a list job can read it again until a rank passes the crc, so it releases at that check
  // a quiet attempt reads a passing rank again, so it releases only when its last rank fails
  assign sel_release_o = !released_q && (
                           (!quiet && final_pass && rd_last) ||
                           (!quiet && crc_done && !final_pass && crc_match) ||
                           (quiet && crc_done && final_pass && !crc_match) ||
                           ((state_q == A_DRAIN) && drain_done));

  // write-back
  handoff_t handoff_in;
  handoff_t handoff_out;
  logic     handoff_out_valid;
  logic     handoff_out_ready;
  logic [1:0] handoff_count;

  // the record names a pattern only when it passed
  always_comb begin
    handoff_in.token = tok_q;
    if (!tok_q.chase.passed) begin
      handoff_in.token.chase.pattern = '0;
    end
    handoff_in.uses_buf = uses_q;
  end

  assign handoff_push = (state_q == A_PUSH);

  pcp_fifo #(
    .data_t (handoff_t),
    .DEPTH  (2)
  ) u_handoff (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (handoff_push),
    .in_ready_o  (handoff_in_ready),
    .in_data_i   (handoff_in),
    .out_valid_o (handoff_out_valid),
    .out_ready_i (handoff_out_ready),
    .out_data_o  (handoff_out),
    .count_o     (handoff_count)
  );

  pcp_sel_wb u_wb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in_valid_i       (handoff_out_valid),
    .in_ready_o       (handoff_out_ready),
    .in_token_i       (handoff_out.token),
    .in_uses_buf_i    (handoff_out.uses_buf),
    .done_valid_o     (done_valid_o),
    .done_ready_i     (done_ready_i),
    .done_o           (done_o),
    .abort_i          (abort_i),
    .wb_start_valid_o (wb_start_valid_o),
    .wb_start_id_o    (wb_start_id_o),
    .res_rd_en_o      (res_rd_en),
    .res_rd_addr_o    (res_rd_addr),
    .res_rd_data_i    (res_rd_data),
    .res_free_o       (res_free),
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

`ifdef PCP_ASSERTIONS_ON
  logic pushed_ok;
  logic again_ok;
  logic more_attempts;

  assign pushed_ok     = handoff_push && (tok_q.status == ST_OK) && !aborted;
  assign again_ok      = take_again && (job_i.status == ST_OK);

  assign more_attempts = attempt_follows(
      tok_q.status,
      tok_q.job.flags.adaptive,
      crc_on,
      tok_q.job.flags.chase_t,
      tok_q.job.flags.chase_p,
      tok_q.attempts,
      tok_q.chase.ran,
      tok_q.chase.pattern
  );

  // bytes and frames in the result buffer so far
  logic [15:0]            result_bytes_q;
  logic [FRAME_CNT_W-1:0] frames_out_q;
  logic [15:0]            frame_bytes;

  // payload_len follows the job port outside a restart, so the length is taken from the token
  assign frame_bytes = tok_q.job.flags.out_codeword ? (16'(1) << (tok_q.job.n_log2 - 4'd3)) :
                       ((tok_q.job.k_len - 16'(tok_q.job.crc_len) + 16'd7) >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_bytes_q <= '0;
      frames_out_q   <= '0;
    end else if (take) begin
      result_bytes_q <= '0;
      frames_out_q   <= '0;
    end else if (line_in && pack_job) begin
      result_bytes_q <= result_bytes_q + 16'(line_bytes);
      if (line_end) begin
        frames_out_q <= frames_out_q + 1'b1;
      end
    end
  end
`endif

  // checks
  `PCP_ASSERT(handoff_count_a, handoff_count <= 2'd2, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(job_in_hs_a, job_valid_i, job_ready_o, job_i, clk_i, rst_ni)
  `PCP_ASSERT(handoff_room_a, !handoff_push || handoff_in_ready, clk_i, rst_ni)
  `PCP_ASSERT(buffer_single_owner_a, !(take && !take_again && job_i.status == ST_OK && res_busy_q),
              clk_i, rst_ni)
  `PCP_ASSERT(retry_keeps_buffer_a, state_q != A_HOLD || (res_busy_q && uses_q), clk_i, rst_ni)
  `PCP_ASSERT(retry_writes_nothing_a,
              !(handoff_push && decide_owed && !tok_q.crc_ok && !aborted && tok_q.status == ST_OK),
              clk_i, rst_ni)
  `PCP_ASSERT(pattern_writes_after_pass_a, !(res_wr_en && quiet), clk_i, rst_ni)
  `PCP_ASSERT(rewrite_passes_a, !(crc_done && tok_q.chase.passed && !crc_match), clk_i, rst_ni)
  `PCP_ASSERT(rewrite_keeps_rank_a, !rewrite || restart, clk_i, rst_ni)
  `PCP_ASSERT(pattern_result_a,
              !(pushed_ok && tok_q.chase.ran) || (tok_q.crc_ok == tok_q.chase.passed), clk_i,
              rst_ni)
  `PCP_ASSERT(pattern_list_size_a,
              !(again_ok && job_i.chase.ran) || (job_i.list_used == tok_q.list_used), clk_i, rst_ni)
  `PCP_ASSERT(written_after_last_attempt_a, !(pushed_ok && !tok_q.crc_ok) || !more_attempts, clk_i,
              rst_ni)
  `PCP_COVER(pattern_passes_c, rewrite, clk_i, rst_ni)
  `PCP_COVER(patterns_fail_c, handoff_push && tok_q.status == ST_OK && quiet, clk_i, rst_ni)
  `PCP_COVER(pattern_aborted_c, (state_q == A_DRAIN) && quiet, clk_i, rst_ni)
  `PCP_ASSERT(result_write_owned_a, !res_wr_en || res_busy_q, clk_i, rst_ni)
  `PCP_ASSERT(free_when_busy_a, !res_free || res_busy_q, clk_i, rst_ni)
  `PCP_ASSERT(release_once_a, !(sel_release_o && released_q), clk_i, rst_ni)
  `PCP_ASSERT(no_read_after_release_a, !(cw_rd_en_o && released_q), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(job_valid_known_a, job_valid_i, clk_i, rst_ni)
  `PCP_ASSERT(rank_range_a, !cw_rd_en_o || tok_q.paths <= LIST_W'(1) || LIST_W'(rank) < tok_q.paths,
              clk_i, rst_ni)
  `PCP_ASSERT(paths_range_a, !take || job_i.paths <= LIST_W'(L_MAX), clk_i, rst_ni)
  `PCP_ASSERT(restart_quiet_a, !restart || (rd_idle && !word_valid && pack_empty), clk_i, rst_ni)
  `PCP_ASSERT(
    frame_result_at_offset_a,
    !(line_in && line_end && pack_job) || (32'(result_bytes_q) + 32'(line_bytes) == (32'(frames_out_q) + 1) * 32'(frame_bytes)),
    clk_i, rst_ni)
  `PCP_ASSERT(frames_written_in_order_a,
              !(line_in && pack_job) || frames_out_q <= FRAME_CNT_W'(tok_q.job.frames), clk_i,
              rst_ni)
  `PCP_ASSERT(
    every_frame_written_a,
    !(pushed_ok && pack_job && !quiet) || frames_out_q == FRAME_CNT_W'(tok_q.job.frames) + 1'b1,
    clk_i, rst_ni)
  `PCP_ASSERT(packed_crc_never_rebuilt_a, !(restart && pack_job), clk_i, rst_ni)
  `PCP_ASSERT(
    packed_single_attempt_a,
    !(take && take_packed && job_i.status == ST_OK) || (job_i.list_used == LIST_W'(1) && job_i.attempts == attempts_t'(1) && !take_again),
    clk_i, rst_ni)
  `PCP_ASSERT(
    crc_pass_packed_ok_only_a,
    !handoff_push || tok_q.crc_pass == '0 || (pack_job && crc_on && tok_q.status == ST_OK), clk_i,
    rst_ni)
  `PCP_ASSERT(crc_pass_within_frames_a, (tok_q.crc_pass & ~frame_mask) == '0 || state_q == A_IDLE,
              clk_i, rst_ni)
  `PCP_ASSERT(
    crc_ok_every_frame_a,
    !(handoff_push && pack_job) || tok_q.crc_ok == (crc_on && tok_q.crc_pass == frame_mask), clk_i,
    rst_ni)
  `PCP_COVER(
    packed_mixed_pass_c,
    handoff_push && pack_job && tok_q.status == ST_OK && tok_q.crc_pass != '0 && tok_q.crc_pass != frame_mask,
    clk_i, rst_ni)
  `PCP_COVER(packed_tail_table_c, crc_init && init_framed && payload_len[LANES_LOG2-1:0] != '0,
             clk_i, rst_ni)
  `PCP_COVER(frame_read_over_crc_c,
             cw_rd_en_o && pack_job && crc_on && FRAME_CNT_W'(read_frame) > frames_checked, clk_i,
             rst_ni)
  `PCP_COVER(packed_aborted_c, (state_q == A_DRAIN) && pack_job, clk_i, rst_ni)
  `PCP_ASSERT(single_rank_a,
              (state_q == A_IDLE) || tok_q.paths > LIST_W'(1) || (rank == '0 && !retry), clk_i,
              rst_ni)

endmodule

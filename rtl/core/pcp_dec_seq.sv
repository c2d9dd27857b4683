`include "pcp_assert.svh"

module pcp_dec_seq
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // job control
  input  logic                       start_i,
  input  logic [3:0]                 n_log2_i,
  input  list_log2_t                 list_log2_i,
  input  frames_t                    frames_i,
  input  logic [PROF_SLOTS-1:0][1:0] order_i,
  input  logic                       buf_i,
  input  chase_tag_t                 tag_i,
  input  logic                       abort_i,
  input  logic                       hold_i,
  output logic                       busy_o,
  output logic                       done_o,
  output logic                       aborted_o,
  output logic [31:0]                cycles_o,
  output spine_t                     spine_o,

  // list manager
  input  active_t                    active_i,
  input  ptr_tab_t                   ptr_i,
  input  logic                       list_busy_i,
  output ptr_set_t                   ptr_set_o,
  output list_cmd_t                  list_cmd_o,

  // schedule records
  output logic                       rec_rd_en_o,
  output logic [REC_ADDR_W-1:0]      rec_rd_addr_o,
  input  logic [REC_WORD_W-1:0]      rec_rd_data_i,

  // channel buffer
  output logic                       ch_rd_en_o,
  output logic                       ch_rd_buf_o,
  output logic [CH_ADDR_W-1:0]       ch_rd_addr_o,
  output chase_tag_t                 ch_rd_tag_o,

  // issued beats, one register per pipeline cycle
  output beat_ctl_t                  beat_c1_o,
  output beat_ctl_t                  beat_c2_o,
  output beat_ctl_t                  beat_c3_o,
  output beat_ctl_t                  beat_c4_o
);

  localparam int unsigned DRAIN_CYCLES = 6;
  localparam int unsigned STEPS_W = $clog2(LRB_MAX + 1);
  localparam list_log2_t LIST_LOG2_MAX = list_log2_t'(L_MAX_LOG2);
  localparam int unsigned CAND_MAX = 32'(cand_cycles(LIST_LOG2_MAX));
  localparam int unsigned COPY_MAX = 32'(copy_cycles(LIST_LOG2_MAX));
  localparam int unsigned PHASE_MAX = RES_LAT + LRB_MAX * CAND_MAX + COPY_MAX;
  localparam int unsigned WAIT_W = $clog2(PHASE_MAX + 1);
  localparam int unsigned QUIET_W = $clog2(RES_LAT + 1);
  localparam int unsigned SHIFT_W = $clog2(LANES_LOG2 + 1);
  localparam int unsigned STRIDE_W = PATH_W + 2;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_RUN   = 2'd1,
    SEQ_DRAIN = 2'd2
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e state_d;

  list_log2_t                        list_log2_q;
  frames_t                           frames_q;
  logic                              list_q;
  logic                              pack_job;
  logic                              aborted_q;
  logic                              started_q;
  logic [31:0]                       cycles_q;
  logic [$clog2(DRAIN_CYCLES+1)-1:0] drain_q;
  logic [QUIET_W-1:0]                quiet_q;
  logic                              settled;

  // head record and next step
  logic                      rec_valid;
  rec_e                      rec_head;
  logic                      fetch_busy;
  logic                      cand_valid;
  logic                      cand_finish;
  op_e                       cand_op;
  stage_t                    cand_stage;
  logic                      cand_record;
  logic                      cand_expand;
  logic                      cand_beta;
  logic                      cand_pack;
  logic [SHIFT_W-1:0]        cand_shift;
  logic [DUR_W-1:0]          cand_beats;
  spine_t                    spine;

  // step being issued
  logic                      cur_valid_q;
  op_e                       cur_op_q;
  stage_t                    cur_stage_q;
  logic [DUR_W-1:0]          cur_beats_q;
  logic [DUR_W-1:0]          cur_beat_q;
  logic [DUR_W-1:0]          cur_left_q;
  logic [DUR_W-1:0]          cur_count_q;
  logic                      cur_pack_q;
  logic [SHIFT_W-1:0]        cur_shift_q;
  path_t                     cur_path_q;
  logic [WAIT_W-1:0]         cur_phase_q;
  logic [WAIT_W-1:0]         wait_q;

  // beats of the step, every active path in turn at L > 1 and every frame in turn otherwise
  logic                      beat_go;
  logic                      path_end;
  logic                      path_last;
  logic                      frame_last;
  logic [STRIDE_W-1:0]       stride;
  path_t                     span;
  logic                      beats_end;
  logic                      forks;
  logic                      slot_free;
  logic                      issue;
  logic                      finish;
  logic                      stop;

  // job state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SEQ_IDLE: begin
        if (start_i) begin
          state_d = SEQ_RUN;
        end
      end
      SEQ_RUN: begin
        if (finish || stop) begin
          state_d = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        if (drain_q == '0 && !fetch_busy && settled) begin
          state_d = SEQ_IDLE;
        end
      end
      default: begin
        state_d = SEQ_IDLE;
      end
    endcase
  end

  // decode cycles run from the first issue to the cycle that finds no further step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SEQ_IDLE;
      list_log2_q <= '0;
      frames_q    <= '0;
      aborted_q   <= 1'b0;
      started_q   <= 1'b0;
      cycles_q    <= '0;
      drain_q     <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == SEQ_IDLE && start_i) begin
        list_log2_q <= list_log2_i;
        frames_q    <= frames_i;
        aborted_q   <= 1'b0;
        started_q   <= 1'b0;
        cycles_q    <= '0;
      end
      if (issue) begin
        started_q <= 1'b1;
      end
      if (state_q == SEQ_RUN && started_q && cycles_q != '1) begin
        cycles_q <= cycles_q + 32'd1;
      end
      if (state_q == SEQ_RUN && stop) begin
        aborted_q <= 1'b1;
      end
      if (state_q == SEQ_RUN) begin
        drain_q <= ($bits(drain_q))'(DRAIN_CYCLES);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  // at L > 1 the drain also waits for the last node result, a trailing rate-0 metric update
  // included, and for the list phase, so that the path order is final when the job leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (beat_go) begin
      quiet_q <= '0;
    end else if (quiet_q != QUIET_W'(RES_LAT)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign list_q   = (list_log2_q != '0);
  assign pack_job = (frames_q != '0);
  assign settled = !list_q || (quiet_q == QUIET_W'(RES_LAT) && !list_busy_i);

  assign busy_o    = (state_q != SEQ_IDLE);
  assign done_o    = (state_q == SEQ_DRAIN) && (state_d == SEQ_IDLE);
  assign aborted_o = aborted_q;
  assign cycles_o  = cycles_q;
  assign spine_o   = spine;

  pcp_dec_fetch u_fetch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (state_q == SEQ_IDLE && start_i),
    .order_i       (order_i),
    .run_i         (state_q == SEQ_RUN),
    .idle_i        (state_q == SEQ_IDLE),
    .valid_o       (rec_valid),
    .head_o        (rec_head),
    .pop_i         (issue && cand_record),
    .busy_o        (fetch_busy),
    .rec_rd_en_o   (rec_rd_en_o),
    .rec_rd_addr_o (rec_rd_addr_o),
    .rec_rd_data_i (rec_rd_data_i)
  );

  pcp_dec_walk u_walk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (state_q == SEQ_IDLE && start_i),
    .n_i         (stage_t'(n_log2_i)),
    .list_i      (list_q),
    .rec_valid_i (rec_valid),
    .rec_head_i  (rec_head),
    .ready_i     (state_q == SEQ_RUN && slot_free),
    .issue_i     (issue),
    .valid_o     (cand_valid),
    .finish_o    (cand_finish),
    .op_o        (cand_op),
    .stage_o     (cand_stage),
    .record_o    (cand_record),
    .expand_o    (cand_expand),
    .spine_o     (spine)
  );

  // the slot frees a cycle early, so that steps issue back to back
  assign slot_free = !cur_valid_q || (list_q ? ((beats_end && !forks) || wait_q == WAIT_W'(1)) :
    (cur_left_q == DUR_W'(1)));

  // steps that write partial sums wait while the selector still reads the last codeword
  assign cand_beta = !(cand_op inside {OP_F, OP_RATE0, OP_REP});

  // an abort ends the step in progress, because a root step can take 260 cycles
  assign stop   = (state_q == SEQ_RUN) && abort_i;
  assign finish = (state_q == SEQ_RUN) && slot_free && cand_finish && !abort_i;
  assign issue  = (state_q == SEQ_RUN) && slot_free && cand_valid && !abort_i
                  && !(cand_beta && hold_i);

  // beats of a step over all frames: one beat per group of frames when packed, and otherwise
  // the beats of one frame for each frame
  function automatic logic [DUR_W-1:0] all_beats(input logic pack, input logic [SHIFT_W-1:0] shift,
                                                 input stage_t stage, input frames_t frames);
    logic [DUR_W-1:0] count;
    if (pack) begin
      return DUR_W'(frames >> shift) + DUR_W'(1);
    end
    count = DUR_W'(frames) + DUR_W'(1);
    if (stage > stage_t'(LANES_LOG2)) begin
      count = count << (stage - stage_t'(LANES_LOG2) - 1'b1);
    end
    return count;
  endfunction

  // the fixed latency of a node decoder is charged once per step
  function automatic logic [DUR_W-1:0] step_cycles(input op_e op, input stage_t stage,
                                                   input logic [DUR_W-1:0] beats);
    unique case (op)
      OP_F, OP_G, OP_LEAF_IF: return beats;
      OP_RATE1: begin
        if (stage > stage_t'(SMALL_MAX + 1) && beats < DUR_W'(3)) begin
          return DUR_W'(3);
        end
        return beats;
      end
      OP_REP, OP_SPC: return beats + DUR_W'(4);
      OP_REPSPC:      return beats + DUR_W'(1);
      default:        return DUR_W'(1);
    endcase
  endfunction

  // at L > 1 a rate-0 leaf is issued too, so that every path adds its penalty
  function automatic logic [DUR_W-1:0] step_beats(input op_e op, input stage_t stage,
                                                  input logic list);
    return (op == OP_RATE0 && !list) ? '0 : beats_of(stage);
  endfunction

  // candidate steps of a list phase
  function automatic logic [STEPS_W-1:0] cand_steps(input op_e op, input stage_t stage,
                                                    input list_log2_t list_log2);
    logic [STEPS_W:0] list_size;
    logic [STEPS_W:0] node_size;
    list_size = (STEPS_W + 1)'(1) << list_log2;
    node_size = (stage >= stage_t'(STEPS_W)) ? (STEPS_W + 1)'(1) << STEPS_W :
      (STEPS_W + 1)'(1) << stage;
    unique case (op)
      OP_RATE1: return STEPS_W'((list_size - 1'b1 < node_size) ? list_size - 1'b1 : node_size);
      OP_SPC:   return STEPS_W'(((list_size < node_size) ? list_size : node_size) - 1'b1);
      default:  return STEPS_W'(1);
    endcase
  endfunction

  // cycles the list manager is busy after the command: the node results, the candidate steps
  // and the row copy
  function automatic logic [WAIT_W-1:0] phase_cycles(input op_e op, input stage_t stage,
                                                     input list_log2_t list_log2);
    return WAIT_W'(RES_LAT) + WAIT_W'(cand_steps(op, stage, list_log2)) *
      WAIT_W'(cand_cycles(list_log2)) + WAIT_W'(copy_cycles(list_log2));
  endfunction

  // a step of a packed job reads a node of a stage no longer than a word in groups of frames
  assign cand_pack  = pack_job && (cand_stage <= stage_t'(LANES_LOG2));
  assign cand_shift = cand_pack ? SHIFT_W'(stage_t'(LANES_LOG2 + 1) - cand_stage) : '0;
  assign cand_beats = all_beats(cand_pack, cand_shift, cand_stage, frames_q);

  // path loop at L > 1, held while a list phase runs, and frame loop of a packed job
  assign forks      = (cur_op_q inside {OP_REP, OP_RATE1, OP_SPC, OP_LEAF_IF});
  assign beat_go    = cur_valid_q && (cur_beat_q != cur_beats_q) && (state_q != SEQ_IDLE)
                      && !(list_q && (list_busy_i || stop));
  assign path_end   = (cur_beat_q == cur_beats_q - 1'b1);
  assign frame_last = ((cur_path_q ^ path_t'(frames_q)) >> cur_shift_q) == '0;
  assign path_last  = list_q ? (active_t'(cur_path_q) + 1'b1 == active_i) : frame_last;
  assign beats_end  = beat_go && path_end && path_last;
  assign stride     = STRIDE_W'(1) << cur_shift_q;

  // frames in a packed beat, less one
  always_comb begin
    span = '0;
    if (cur_pack_q) begin
      span = frame_last ? path_t'(frames_q) - cur_path_q : path_t'(stride - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_op_q    <= OP_F;
      cur_stage_q <= '0;
      cur_beats_q <= '0;
      cur_beat_q  <= '0;
      cur_left_q  <= '0;
      cur_count_q <= '0;
      cur_pack_q  <= 1'b0;
      cur_shift_q <= '0;
      cur_path_q  <= '0;
      cur_phase_q <= '0;
      wait_q      <= '0;
    end else begin
      if (cur_valid_q) begin
        cur_left_q <= cur_left_q - 1'b1;
      end
      if (beat_go) begin
        cur_count_q <= cur_count_q + 1'b1;
        if (path_end && !path_last) begin
          cur_beat_q <= '0;
          cur_path_q <= cur_path_q + path_t'(stride);
        end else begin
          cur_beat_q <= cur_beat_q + 1'b1;
        end
      end

      // list phase of a forking leaf, its length worked out when the step was issued
      if (stop) begin
        wait_q <= '0;
      end else if (list_q && beats_end && forks) begin
        wait_q <= cur_phase_q;
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      if (issue) begin
        cur_valid_q <= 1'b1;
        cur_op_q    <= cand_op;
        cur_stage_q <= cand_stage;
        cur_beats_q <= step_beats(cand_op, cand_stage, list_q);
        cur_beat_q  <= '0;
        cur_count_q <= '0;
        cur_pack_q  <= cand_pack;
        cur_shift_q <= cand_shift;
        cur_path_q  <= '0;
        cur_left_q  <= step_cycles(cand_op, cand_stage, cand_beats);
        cur_phase_q <= phase_cycles(cand_op, cand_stage, list_log2_q);
      end else if (slot_free || stop) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  pcp_dec_beat u_beat (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (state_q == SEQ_IDLE && start_i),
    .n_i          (stage_t'(n_log2_i)),
    .list_i       (list_log2_i != '0),
    .buf_i        (buf_i),
    .tag_i        (tag_i),
    .go_i         (beat_go),
    .op_i         (cur_op_q),
    .stage_i      (cur_stage_q),
    .beat_i       (cur_beat_q),
    .beats_i      (cur_beats_q),
    .count_i      (cur_count_q),
    .path_i       (cur_path_q),
    .pack_i       (cur_pack_q),
    .span_i       (span),
    .spine_i      (spine),
    .ptr_i        (ptr_i),
    .ptr_set_o    (ptr_set_o),
    .ch_rd_en_o   (ch_rd_en_o),
    .ch_rd_buf_o  (ch_rd_buf_o),
    .ch_rd_addr_o (ch_rd_addr_o),
    .ch_rd_tag_o  (ch_rd_tag_o),
    .beat_c1_o    (beat_c1_o),
    .beat_c2_o    (beat_c2_o),
    .beat_c3_o    (beat_c3_o),
    .beat_c4_o    (beat_c4_o)
  );

  // list phase with the last beat of the last path
  always_comb begin
    list_cmd_o       = '0;
    list_cmd_o.valid = list_q && beats_end && forks;
    list_cmd_o.op    = cur_op_q;
    list_cmd_o.stage = cur_stage_q;
  end

  `PCP_ASSERT(start_idle_a, !start_i || state_q == SEQ_IDLE, clk_i, rst_ni)
  `PCP_ASSERT(channel_read_in_attempt_a, !ch_rd_en_o || state_q != SEQ_IDLE, clk_i, rst_ni)
  `PCP_ASSERT(
    path_active_a,
    !beat_go || (list_q ? active_t'(cur_path_q) < active_i : cur_path_q <= path_t'(frames_q)),
    clk_i, rst_ni)
  `PCP_ASSERT(list_cmd_idle_a, !list_cmd_o.valid || !list_busy_i, clk_i, rst_ni)
  `PCP_ASSERT(no_repspc_in_list_a, !(beat_go && list_q && cur_op_q == OP_REPSPC), clk_i, rst_ni)
  `PCP_ASSERT(list_size_in_build_a, !start_i || 32'(list_log2_i) <= L_MAX_LOG2, clk_i, rst_ni)

  // list phase: the list manager is busy for exactly the sequencer's wait, so no beat reads
  // through a pointer row before the row copy has ended
  `PCP_ASSERT(
    list_phase_on_time_a,
    !(state_q == SEQ_RUN && list_q && list_busy_i && cur_valid_q && cur_beat_q != cur_beats_q),
    clk_i, rst_ni)
  `PCP_ASSERT(no_beat_in_list_phase_a, !(beat_go && list_q && list_busy_i), clk_i, rst_ni)
  `PCP_ASSERT(list_busy_through_wait_a, wait_q == '0 || list_busy_i, clk_i, rst_ni)
  `PCP_ASSERT(list_idle_after_wait_a, !(state_q == SEQ_RUN && wait_q == '0) || !list_busy_i, clk_i,
              rst_ni)
  `PCP_ASSERT(phase_within_span_a, 32'(cur_phase_q) <= PHASE_MAX, clk_i, rst_ni)
  `PCP_ASSERT(no_list_phase_at_one_path_a, list_q || wait_q == '0, clk_i, rst_ni)

  // packed jobs
  `PCP_ASSERT(pack_at_one_path_a, !start_i || frames_i == '0 || list_log2_i == '0, clk_i, rst_ni)
  `PCP_ASSERT(
    pack_of_short_node_a,
    !(beat_go && cur_pack_q) || (cur_stage_q <= stage_t'(LANES_LOG2) && pack_job && !list_q),
    clk_i, rst_ni)
  `PCP_ASSERT(pack_span_within_frames_a,
              !(beat_go && cur_pack_q) || 32'(cur_path_q) + 32'(span) <= 32'(frames_q), clk_i,
              rst_ni)
  `PCP_ASSERT(pack_span_within_group_a,
              !(beat_go && cur_pack_q) || 32'(span) < (32'd1 << cur_shift_q), clk_i, rst_ni)
  `PCP_ASSERT(pack_group_aligned_a,
              !(beat_go && cur_pack_q) || (32'(cur_path_q) & ((32'd1 << cur_shift_q) - 1)) == 0,
              clk_i, rst_ni)
  `PCP_ASSERT(no_span_unpacked_a, cur_pack_q || span == '0, clk_i, rst_ni)
  `PCP_ASSERT(step_within_charge_a,
              !(issue && !list_q && cand_op != OP_RATE0 && cand_beats > step_cycles(
              cand_op, cand_stage, cand_beats)), clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // frames whose beats of the current step have all been issued, and the beats of the step
  logic [L_MAX-1:0] frames_done_q;
  logic [L_MAX-1:0] beat_frames;
  logic [L_MAX-1:0] frames_all;
  logic [DUR_W-1:0] beats_done_q;
  logic             step_end;
  int unsigned      group;
  int unsigned      beats_expected;

  always_comb begin
    for (int unsigned k = 0; k < L_MAX; k++) begin
      beat_frames[k] = beat_go && path_end && k >= 32'(cur_path_q)
                       && k <= 32'(cur_path_q) + 32'(span);
      frames_all[k]  = k <= 32'(frames_q) && cur_beats_q != '0;
    end
    group          = 32'd1 << cur_shift_q;
    beats_expected = (32'(frames_q) + 1) * 32'(cur_beats_q);
    if (cur_pack_q && cur_beats_q != '0) begin
      beats_expected = (32'(frames_q) + group) >> cur_shift_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_done_q <= '0;
      beats_done_q  <= '0;
    end else if (issue) begin
      frames_done_q <= '0;
      beats_done_q  <= '0;
    end else if (beat_go) begin
      frames_done_q <= frames_done_q | beat_frames;
      beats_done_q  <= beats_done_q + 1'b1;
    end
  end

  assign step_end = cur_valid_q && !list_q && slot_free && !stop && state_q == SEQ_RUN;

  `PCP_ASSERT(frame_beats_once_a, list_q || (frames_done_q & beat_frames) == '0, clk_i, rst_ni)
  `PCP_ASSERT(frame_beats_all_a, !step_end || (frames_done_q | beat_frames) == frames_all, clk_i,
              rst_ni)
  `PCP_ASSERT(step_beats_of_charge_a,
              !step_end || 32'(beats_done_q) + 32'(beat_go) == beats_expected, clk_i, rst_ni)
`endif

  // packed steps at every group size, G = 2^(LANES_LOG2 + 1 - stage)
  `PCP_COVER(pack_stage_1_c, beat_go && cur_pack_q && cur_stage_q == stage_t'(1), clk_i, rst_ni)
  `PCP_COVER(pack_stage_2_c, beat_go && cur_pack_q && cur_stage_q == stage_t'(2), clk_i, rst_ni)
  if (LANES_LOG2 >= 3) begin : g_pack_stage_3
    `PCP_COVER(pack_stage_3_c, beat_go && cur_pack_q && cur_stage_q == stage_t'(3), clk_i, rst_ni)
  end
  if (LANES_LOG2 >= 4) begin : g_pack_stage_4
    `PCP_COVER(pack_stage_4_c, beat_go && cur_pack_q && cur_stage_q == stage_t'(4), clk_i, rst_ni)
  end
  if (LANES_LOG2 >= 5) begin : g_pack_stage_5
    `PCP_COVER(pack_stage_5_c, beat_go && cur_pack_q && cur_stage_q == stage_t'(5), clk_i, rst_ni)
  end
  if (LANES_LOG2 >= 6) begin : g_pack_stage_6
    `PCP_COVER(pack_stage_6_c, beat_go && cur_pack_q && cur_stage_q == stage_t'(6), clk_i, rst_ni)
  end
  `PCP_COVER(pack_partial_beat_c,
             beat_go && cur_pack_q && frame_last && path_t'(span) != path_t'(stride - 1'b1), clk_i,
             rst_ni)
  `PCP_COVER(
    pack_partial_last_beat_c,
    beat_go && cur_pack_q && frame_last && path_t'(span) != path_t'(stride - 1'b1) && 32'(stride) <= 32'(frames_q),
    clk_i, rst_ni)
  `PCP_COVER(frame_loop_c, beat_go && !list_q && !cur_pack_q && cur_path_q != '0, clk_i, rst_ni)
  `PCP_COVER(pack_hold_stall_c,
             pack_job && state_q == SEQ_RUN && slot_free && cand_valid && cand_beta && hold_i,
             clk_i, rst_ni)

  `PCP_COVER(list_phase_c, list_cmd_o.valid, clk_i, rst_ni)
  `PCP_COVER(list_phase_long_c, list_cmd_o.valid && list_log2_q == LIST_LOG2_MAX, clk_i, rst_ni)
  `PCP_COVER(list_phase_31_steps_c, list_cmd_o.valid && cand_steps(
             cur_op_q, cur_stage_q, list_log2_q) == STEPS_W'(31), clk_i, rst_ni)
  `PCP_COVER(repspc_expand_c, issue && cand_expand, clk_i, rst_ni)
  `PCP_COVER(abort_in_list_phase_c, stop && wait_q != '0, clk_i, rst_ni)
  `PCP_COVER(abort_in_copy_c, stop && wait_q != '0 && wait_q <= WAIT_W'(copy_cycles(list_log2_q)),
             clk_i, rst_ni)
  `PCP_COVER(hold_stall_c, state_q == SEQ_RUN && slot_free && cand_valid && cand_beta && hold_i,
             clk_i, rst_ni)

endmodule

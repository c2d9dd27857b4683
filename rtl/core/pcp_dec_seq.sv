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

  localparam int unsigned REC_FIFO_DEPTH = 4;
  localparam int unsigned REC_CNT_W = $clog2(REC_FIFO_DEPTH + 1);
  localparam int unsigned REC_WORDS = PROF_SLOTS * SLOT_REC_WORDS;
  localparam int unsigned REC_WORD_CNT_W = $clog2(REC_WORDS + 1);
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_REC_WORDS);
  localparam int unsigned REC_IDX_W = $clog2(REC_PER_WORD);
  localparam int unsigned DRAIN_CYCLES = 6;
  localparam int unsigned SP_W = $clog2(STAGES + 1);
  localparam int unsigned STACK_DEPTH = 1 << SP_W;
  localparam int unsigned STEPS_W = $clog2(LRB_MAX + 1);
  localparam int unsigned WAIT_W = $clog2(RES_LAT + CAND_CYCLES * LRB_MAX + 1);
  localparam int unsigned QUIET_W = $clog2(RES_LAT + 1);

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_RUN   = 2'd1,
    SEQ_DRAIN = 2'd2
  } seq_state_e;

  // a REP-SPC record at L > 1 runs as an internal node with a REP and an SPC leaf
  typedef enum logic [1:0] {
    EXP_NONE = 2'd0,
    EXP_REP  = 2'd1,
    EXP_SPC  = 2'd2
  } expand_e;

  seq_state_e state_q;
  seq_state_e state_d;

  stage_t                            n_q;
  list_log2_t                        list_log2_q;
  logic                              list_q;
  logic [PROF_SLOTS-1:0][1:0]        order_q;
  logic                              buf_q;
  chase_tag_t                        tag_q;
  logic                              aborted_q;
  logic                              started_q;
  logic [31:0]                       cycles_q;
  logic [$clog2(DRAIN_CYCLES+1)-1:0] drain_q;
  logic [QUIET_W-1:0]                quiet_q;
  logic                              settled;

  // record prefetch
  logic [REC_WORD_CNT_W-1:0] fetch_word_q;
  logic                      fetch_en;
  logic [RAM_RD_LAT-1:0]     fetch_pipe_q;
  logic [1:0]                in_flight;
  logic                      rec_fifo_flush;
  logic                      rec_fifo_ready;
  logic                      rec_fifo_valid;
  logic                      rec_fifo_pop;
  logic [REC_WORD_W-1:0]     rec_fifo_data;
  logic [REC_CNT_W-1:0]      rec_fifo_count;
  logic [REC_IDX_W-1:0]      rec_idx_q;
  rec_e                      rec_head;

  // traversal
  stage_t                    stack_q [STACK_DEPTH];
  logic [SP_W-1:0]           sp_q;
  logic                      next_pop_q;
  stage_t                    next_stage_q;
  spine_t                    spine_q;
  expand_e                   expand_q;

  // step being issued
  logic                      cur_valid_q;
  op_e                       cur_op_q;
  stage_t                    cur_stage_q;
  logic [DUR_W-1:0]          cur_beats_q;
  logic [DUR_W-1:0]          cur_beat_q;
  logic [DUR_W-1:0]          cur_left_q;
  path_t                     cur_path_q;
  logic [WAIT_W-1:0]         wait_q;

  // beats of the step, every active path in turn at L > 1
  logic                      beat_go;
  logic                      path_end;
  logic                      path_last;
  logic                      beats_end;
  logic                      forks;
  path_t                     rd_slot;

  // next step
  logic                      slot_free;
  logic                      cand_valid;
  logic                      cand_finish;
  op_e                       cand_op;
  stage_t                    cand_stage;
  logic                      cand_internal;
  logic                      cand_beta;
  logic                      cand_expand;
  logic                      cand_record;
  logic                      issue;
  logic                      finish;
  logic                      stop;

  beat_ctl_t                 beat_c0;
  beat_ctl_t                 beat_c1_q;
  beat_ctl_t                 beat_c2_q;
  beat_ctl_t                 beat_c3_q;
  beat_ctl_t                 beat_c4_q;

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
        if (drain_q == '0 && in_flight == '0 && settled) begin
          state_d = SEQ_IDLE;
        end
      end
      default: begin
        state_d = SEQ_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SEQ_IDLE;
      n_q         <= '0;
      list_log2_q <= '0;
      order_q     <= '0;
      buf_q       <= 1'b0;
      tag_q       <= '0;
      aborted_q   <= 1'b0;
      started_q   <= 1'b0;
      cycles_q    <= '0;
      drain_q     <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == SEQ_IDLE && start_i) begin
        n_q         <= stage_t'(n_log2_i);
        list_log2_q <= list_log2_i;
        order_q     <= order_i;
        buf_q       <= buf_i;
        tag_q       <= tag_i;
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

  // at L > 1 the drain also covers the node results in flight and the list phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (beat_c0.valid) begin
      quiet_q <= '0;
    end else if (quiet_q != QUIET_W'(RES_LAT)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign list_q  = (list_log2_q != '0);
  assign settled = !list_q || (quiet_q == QUIET_W'(RES_LAT) && !list_busy_i);

  assign busy_o    = (state_q != SEQ_IDLE);
  assign done_o    = (state_q == SEQ_DRAIN) && (state_d == SEQ_IDLE);
  assign aborted_o = aborted_q;
  assign cycles_o  = cycles_q;
  assign spine_o   = spine_q;

  // record prefetch
  assign in_flight = 2'(fetch_pipe_q[0]) + 2'(fetch_pipe_q[RAM_RD_LAT-1]);
  assign fetch_en  = (state_q == SEQ_RUN) && (fetch_word_q != REC_WORD_CNT_W'(REC_WORDS))
                     && (32'(rec_fifo_count) + 32'(in_flight) < REC_FIFO_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_word_q <= '0;
      fetch_pipe_q <= '0;
    end else begin
      fetch_pipe_q <= {fetch_pipe_q[RAM_RD_LAT-2:0], fetch_en};
      if (state_q == SEQ_IDLE) begin
        fetch_word_q <= '0;
      end else if (fetch_en) begin
        fetch_word_q <= fetch_word_q + 1'b1;
      end
    end
  end

  assign rec_rd_en_o   = fetch_en;
  assign rec_rd_addr_o = {order_q[fetch_word_q[SLOT_WORD_W +: 2]],
                          fetch_word_q[SLOT_WORD_W-1:0]};

  assign rec_fifo_flush = (state_q == SEQ_IDLE);
  assign rec_fifo_pop   = issue && cand_record && (rec_idx_q == REC_IDX_W'(REC_PER_WORD - 1));

  pcp_fifo #(
    .data_t (logic [REC_WORD_W-1:0]),
    .DEPTH  (REC_FIFO_DEPTH)
  ) u_rec_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (rec_fifo_flush),
    .in_valid_i  (fetch_pipe_q[RAM_RD_LAT-1] && state_q != SEQ_IDLE),
    .in_ready_o  (rec_fifo_ready),
    .in_data_i   (rec_rd_data_i),
    .out_valid_o (rec_fifo_valid),
    .out_ready_i (rec_fifo_pop),
    .out_data_o  (rec_fifo_data),
    .count_o     (rec_fifo_count)
  );

  assign rec_head = rec_e'(rec_fifo_data[rec_idx_q*REC_W+:REC_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_idx_q <= '0;
    end else if (state_q == SEQ_IDLE) begin
      rec_idx_q <= '0;
    end else if (issue && cand_record) begin
      rec_idx_q <= rec_idx_q + 1'b1;
    end
  end

  // next step, the g step of the innermost open node after a leaf and otherwise a record
  assign slot_free = !cur_valid_q || (list_q ? ((beats_end && !forks) || wait_q == WAIT_W'(1)) :
    (cur_left_q == DUR_W'(1)));

  always_comb begin
    cand_valid    = 1'b0;
    cand_finish   = 1'b0;
    cand_op       = OP_F;
    cand_stage    = next_stage_q;
    cand_internal = 1'b0;
    cand_expand   = 1'b0;
    if (next_pop_q) begin
      if (sp_q == '0) begin
        cand_finish = 1'b1;
      end else begin
        cand_valid = 1'b1;
        cand_op    = OP_G;
        cand_stage = stack_q[sp_q-1'b1];
      end
    end else if (expand_q == EXP_REP) begin
      cand_valid = 1'b1;
      cand_op    = OP_REP;
    end else if (expand_q == EXP_SPC) begin
      cand_valid = 1'b1;
      cand_op    = OP_SPC;
    end else if (rec_fifo_valid) begin
      cand_valid = 1'b1;
      unique case (rec_head)
        REC_INTERNAL: begin
          cand_op       = OP_F;
          cand_internal = 1'b1;
        end
        REC_RATE0:   cand_op = OP_RATE0;
        REC_RATE1:   cand_op = OP_RATE1;
        REC_REP:     cand_op = OP_REP;
        REC_SPC:     cand_op = OP_SPC;
        REC_REPSPC: begin
          cand_op       = list_q ? OP_F : OP_REPSPC;
          cand_internal = list_q;
          cand_expand   = list_q;
        end
        REC_LEAF_IF: cand_op = OP_LEAF_IF;
        default:     cand_valid = 1'b0;
      endcase
    end
  end

  // the head record is used up by its last step
  assign cand_record = !next_pop_q && !cand_expand && (expand_q != EXP_REP);

  // steps that write partial sums wait while the selector still reads the last codeword
  assign cand_beta = !(cand_op inside {OP_F, OP_RATE0, OP_REP});

  // an abort ends the step in progress, because a root step can take 260 cycles
  assign stop      = (state_q == SEQ_RUN) && abort_i;
  assign finish    = (state_q == SEQ_RUN) && slot_free && cand_finish && !abort_i;
  assign issue     = (state_q == SEQ_RUN) && slot_free && cand_valid && !abort_i
                     && !(cand_beta && hold_i);

  function automatic logic [DUR_W-1:0] step_cycles(input op_e op, input stage_t stage);
    logic [DUR_W-1:0] beats;
    beats = beats_of(stage);
    unique case (op)
      OP_F, OP_G: return beats;
      OP_RATE1: begin
        if (stage > stage_t'(SMALL_MAX + 1) && beats < DUR_W'(3)) begin
          return DUR_W'(3);
        end
        return beats;
      end
      OP_REP, OP_SPC: return beats + DUR_W'(4);
      OP_REPSPC:      return DUR_W'(2);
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

  function automatic logic [WAIT_W-1:0] list_cycles(input op_e op, input stage_t stage,
                                                    input list_log2_t list_log2);
    return WAIT_W'(RES_LAT) + (WAIT_W'(cand_steps(op, stage, list_log2)) << $clog2(CAND_CYCLES));
  endfunction

  // path loop at L > 1, held while a list phase runs
  assign forks     = (cur_op_q inside {OP_REP, OP_RATE1, OP_SPC, OP_LEAF_IF});
  assign beat_go   = cur_valid_q && (cur_beat_q != cur_beats_q) && (state_q != SEQ_IDLE)
                     && !(list_q && (list_busy_i || stop));
  assign path_end  = (cur_beat_q == cur_beats_q - 1'b1);
  assign path_last = !list_q || (active_t'(cur_path_q) + 1'b1 == active_i);
  assign beats_end = beat_go && path_end && path_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_op_q     <= OP_F;
      cur_stage_q  <= '0;
      cur_beats_q  <= '0;
      cur_beat_q   <= '0;
      cur_left_q   <= '0;
      cur_path_q   <= '0;
      wait_q       <= '0;
      expand_q     <= EXP_NONE;
      sp_q         <= '0;
      next_pop_q   <= 1'b0;
      next_stage_q <= '0;
      spine_q      <= '0;
      for (int unsigned i = 0; i < STACK_DEPTH; i++) begin
        stack_q[i] <= '0;
      end
    end else begin
      if (state_q == SEQ_IDLE && start_i) begin
        sp_q         <= '0;
        next_pop_q   <= 1'b0;
        next_stage_q <= stage_t'(n_log2_i);
        spine_q      <= '{lo: stage_t'(n_log2_i), tail: TAIL_NONE};
        expand_q     <= EXP_NONE;
      end

      if (cur_valid_q) begin
        cur_left_q <= cur_left_q - 1'b1;
      end
      if (beat_go) begin
        if (list_q && path_end && !path_last) begin
          cur_beat_q <= '0;
          cur_path_q <= cur_path_q + 1'b1;
        end else begin
          cur_beat_q <= cur_beat_q + 1'b1;
        end
      end

      // list phase of a forking leaf
      if (list_q && beats_end && forks) begin
        wait_q <= list_cycles(cur_op_q, cur_stage_q, list_log2_q);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      if (issue) begin
        cur_valid_q <= 1'b1;
        cur_op_q    <= cand_op;
        cur_stage_q <= cand_stage;
        cur_beats_q <= step_beats(cand_op, cand_stage, list_q);
        cur_beat_q  <= '0;
        cur_path_q  <= '0;
        cur_left_q  <= step_cycles(cand_op, cand_stage);
        if (next_pop_q) begin
          sp_q         <= sp_q - 1'b1;
          next_pop_q   <= 1'b0;
          next_stage_q <= cand_stage - 1'b1;
        end else if (cand_internal) begin
          stack_q[sp_q] <= cand_stage;
          sp_q          <= sp_q + 1'b1;
          next_stage_q  <= cand_stage - 1'b1;
          if (cand_expand) begin
            expand_q <= EXP_REP;
          end
        end else begin
          next_pop_q <= 1'b1;
          unique case (expand_q)
            EXP_REP: expand_q <= EXP_SPC;
            default: expand_q <= EXP_NONE;
          endcase
          unique case (cand_op)
            OP_RATE0:   spine_q <= '{lo: cand_stage, tail: TAIL_NONE};
            OP_REP:     spine_q <= '{lo: cand_stage, tail: TAIL_REP};
            OP_SPC:     spine_q <= '{lo: cand_stage - 1'b1, tail: TAIL_SPC};
            OP_LEAF_IF: spine_q <= '{lo: '0, tail: list_q ? TAIL_IF : TAIL_NONE};
            default:    spine_q <= '{lo: cand_stage - 1'b1, tail: TAIL_MEM};
          endcase
        end
      end else if (slot_free || stop) begin
        cur_valid_q <= 1'b0;
      end
      if (stop) begin
        wait_q <= '0;
      end
    end
  end

  // alpha slot of the node being read, the channel buffer at the root
  always_comb begin
    rd_slot = '0;
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (list_q && cur_stage_q == stage_t'(s) && cur_stage_q != n_q) begin
        rd_slot = ptr_i[cur_path_q].alpha[s];
      end
    end
  end

  // beat generation
  always_comb begin
    stage_t              child;
    logic [A_ADDR_W-1:0] path_off;
    logic [A_ADDR_W-1:0] rd_off;
    logic [DUR_W-1:0]    half_words;

    beat_c0         = '0;
    child           = cur_stage_q - 1'b1;
    half_words      = beats_of(child);
    beat_c0.valid   = beat_go;
    beat_c0.op      = cur_op_q;
    beat_c0.stage   = cur_stage_q;
    beat_c0.word    = BEAT_W'(cur_beat_q);
    beat_c0.first   = (cur_beat_q == '0);
    beat_c0.last    = (cur_beat_q == cur_beats_q - 1'b1);
    beat_c0.path    = cur_path_q;
    beat_c0.rd_slot = rd_slot;
    beat_c0.spine   = spine_q;

    // a path writes its own slot and reads the alpha its pointer row names
    path_off = A_ADDR_W'(beat_c0.path * alpha_path_words(n_q));
    rd_off   = A_ADDR_W'(rd_slot * alpha_path_words(n_q));

    if (cur_stage_q == n_q) begin
      beat_c0.src     = SRC_CH;
      beat_c0.rd_addr = RD_ADDR_W'(cur_beat_q);
    end else if (cur_stage_q > stage_t'(SMALL_MAX)) begin
      beat_c0.src     = SRC_SRAM;
      beat_c0.rd_addr = RD_ADDR_W'(alpha_base(cur_stage_q) + A_ADDR_W'(cur_beat_q) + rd_off);
    end else begin
      beat_c0.src     = SRC_REG;
      beat_c0.rd_addr = '0;
    end

    if (cur_op_q inside {OP_F, OP_G}) begin
      if (child > stage_t'(SMALL_MAX)) begin
        beat_c0.wr_sram = 1'b1;
        beat_c0.wr_bank = |(cur_beat_q & half_words);
        beat_c0.wr_addr = alpha_base(child) + A_ADDR_W'(cur_beat_q & (half_words - 1'b1))
                          + path_off;
      end else begin
        beat_c0.wr_reg = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_c1_q <= '0;
      beat_c2_q <= '0;
      beat_c3_q <= '0;
      beat_c4_q <= '0;
    end else begin
      beat_c1_q <= beat_c0;
      beat_c2_q <= beat_c1_q;
      beat_c3_q <= beat_c2_q;
      beat_c4_q <= beat_c3_q;
    end
  end

  // pointer update with a path's first beat, list phase with the last beat of the last path
  always_comb begin
    ptr_set_o       = '0;
    ptr_set_o.valid = list_q && beat_go && (cur_beat_q == '0);
    ptr_set_o.path  = cur_path_q;
    ptr_set_o.op    = cur_op_q;
    ptr_set_o.stage = cur_stage_q;

    list_cmd_o       = '0;
    list_cmd_o.valid = list_q && beats_end && forks;
    list_cmd_o.op    = cur_op_q;
    list_cmd_o.stage = cur_stage_q;
  end

  assign beat_c1_o = beat_c1_q;
  assign beat_c2_o = beat_c2_q;
  assign beat_c3_o = beat_c3_q;
  assign beat_c4_o = beat_c4_q;

  assign ch_rd_en_o   = beat_c1_q.valid && (beat_c1_q.src == SRC_CH);
  assign ch_rd_buf_o  = buf_q;
  assign ch_rd_addr_o = CH_ADDR_W'(beat_c1_q.rd_addr);
  assign ch_rd_tag_o  = tag_q;

  `PCP_ASSERT(rec_fifo_room_a,
              !(fetch_pipe_q[RAM_RD_LAT-1] && state_q != SEQ_IDLE) || rec_fifo_ready, clk_i, rst_ni)
  `PCP_ASSERT(
    record_known_a,
    !(state_q == SEQ_RUN && slot_free && !next_pop_q && rec_fifo_valid) || (rec_head inside {REC_INTERNAL, REC_RATE0, REC_RATE1, REC_REP, REC_SPC, REC_REPSPC, REC_LEAF_IF}),
    clk_i, rst_ni)
  `PCP_ASSERT(
    record_fits_a,
    !issue || next_pop_q || (cand_op == OP_F && cand_stage >= stage_t'(2)) || (cand_op inside {OP_RATE0, OP_RATE1} && cand_stage >= stage_t'(1)) || (cand_op == OP_REP && cand_stage >= stage_t'(1)) || (cand_op == OP_SPC && cand_stage >= stage_t'(2)) || (cand_op == OP_REPSPC && cand_stage == stage_t'(3)) || (cand_op == OP_LEAF_IF && cand_stage == stage_t'(1)),
    clk_i, rst_ni)
  `PCP_ASSERT(start_idle_a, !start_i || state_q == SEQ_IDLE, clk_i, rst_ni)
  `PCP_ASSERT(channel_read_in_attempt_a, !ch_rd_en_o || state_q != SEQ_IDLE, clk_i, rst_ni)
  `PCP_ASSERT(tag_held_in_attempt_a, !(state_q != SEQ_IDLE && $past(state_q)
              != SEQ_IDLE) || $stable(tag_q), clk_i, rst_ni)
  `PCP_ASSERT(buffer_held_in_attempt_a, !(state_q != SEQ_IDLE && $past(state_q)
              != SEQ_IDLE) || $stable(buf_q), clk_i, rst_ni)
  `PCP_ASSERT(
    list_phase_on_time_a,
    !(state_q == SEQ_RUN && list_q && list_busy_i && cur_valid_q && cur_beat_q != cur_beats_q),
    clk_i, rst_ni)
  `PCP_ASSERT(path_active_a, !beat_c0.valid || active_t'(beat_c0.path) < active_i, clk_i, rst_ni)
  `PCP_ASSERT(list_cmd_idle_a, !list_cmd_o.valid || !list_busy_i, clk_i, rst_ni)
  `PCP_ASSERT(no_repspc_in_list_a, !(beat_c0.valid && list_q && beat_c0.op == OP_REPSPC), clk_i,
              rst_ni)
  `PCP_ASSERT_KNOWN(beat_valid_known_a, beat_c1_q.valid, clk_i, rst_ni)
  `PCP_COVER(list_phase_c, list_cmd_o.valid, clk_i, rst_ni)
  `PCP_COVER(repspc_expand_c, issue && cand_expand, clk_i, rst_ni)
  `PCP_COVER(abort_in_list_phase_c, stop && wait_q != '0, clk_i, rst_ni)
  `PCP_COVER(hold_stall_c, state_q == SEQ_RUN && slot_free && cand_valid && cand_beta && hold_i,
             clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_dec_core
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // loaded jobs from the front end
  input  logic                            job_valid_i,
  output logic                            job_ready_o,
  input  dec_token_t                      job_i,

  // decoded jobs to the selector
  output logic                            job_valid_o,
  input  logic                            job_ready_i,
  output dec_token_t                      job_o,

  input  logic [JOB_SLOTS-1:0]            abort_i,

  // schedule records
  output logic                            rec_rd_en_o,
  output logic [REC_ADDR_W-1:0]           rec_rd_addr_o,
  input  logic [REC_WORD_W-1:0]           rec_rd_data_i,

  // channel buffer
  output logic                            ch_rd_en_o,
  output logic                            ch_rd_buf_o,
  output logic [CH_ADDR_W-1:0]            ch_rd_addr_o,
  input  logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data_i,
  input  chase_rank_t [1:0]               ch_rank_i,

  // codeword port for the selector, CW_RD_LAT cycles
  input  logic                            cw_rd_en_i,
  input  logic [CW_ADDR_W-1:0]            cw_rd_addr_i,
  input  path_t                           cw_rd_rank_i,
  output logic [LANES-1:0]                cw_rd_data_o,
  input  logic                            sel_release_i,

  // decision of the selector on a further attempt of the held job
  input  logic                            decide_valid_i,
  output logic                            decide_ready_o,
  input  logic                            decide_retry_i,
  input  chase_tag_t                      decide_tag_i
);

  typedef enum logic [1:0] {
    CORE_IDLE   = 2'd0,
    CORE_DECODE = 2'd1,
    CORE_OUT    = 2'd2,
    CORE_WAIT   = 2'd3
  } core_state_e;

  core_state_e state_q;
  dec_token_t  job_q;
  logic        out_valid_q;
  logic        out_ok_q;
  dec_token_t  out_q;
  logic        out_load;
  logic        job_take;

  // a job that can need another attempt keeps the core until the selector decides
  logic                       crc_on;
  logic                       more;
  logic                       retry_go;
  logic                       retry_start;
  logic [31:0]                cycles_sum;

  // sequencer start, a new job or a further attempt of the held one
  list_log2_t                 start_list_log2;
  frames_t                    start_frames;
  list_log2_t                 start_slots_log2;
  logic [3:0]                 start_n_log2;
  logic [PROF_SLOTS-1:0][1:0] start_order;
  logic                       start_buf;
  chase_tag_t                 start_tag;

  // the codeword of the last decoded job stays readable until the selector releases it
  logic        cw_busy_q;
  logic        cw_handed_q;

  logic        seq_start;
  logic        seq_busy;
  logic        seq_done;
  logic        seq_aborted;
  logic [31:0] seq_cycles;
  spine_t      seq_spine;

  // channel reads through the pattern override
  chase_tag_t                      ch_rd_tag;
  logic [1:0][LANES-1:0][CH_W-1:0] ch_data;

  // list decoding
  list_log2_t        job_list_log2;
  list_log2_t        list_log2_q;
  list_log2_t        slots_log2_q;
  logic              pack_q;
  logic              seq_abort;
  ptr_set_t          ptr_set;
  list_cmd_t         list_cmd;
  logic              list_busy;
  active_t           active;
  ptr_tab_t          ptr;
  dec_rec_tab_t      rec;
  flip_pos_tab_t     flip_pos;
  path_t [L_MAX-1:0] order;
  logic              order_valid;
  logic              beat_in_flight;

  beat_ctl_t       beat_c1;
  beat_ctl_t       beat_c2;
  beat_ctl_t       beat_c3;
  beat_ctl_t       beat_c4;

  llr_vec_t         sram_a;
  llr_vec_t         sram_b;
  llr_vec_t         reg_a;
  llr_vec_t         reg_b;
  llr_vec_t         opnd_a;
  llr_vec_t         opnd_b;
  llr_vec_t         res;
  llr_vec_t         res_q;
  logic [LANES-1:0] beta;
  bwr_t             bwr_rate1;
  bwr_t             bwr_leaf_if;
  bwr_t             bwr_repspc;
  bwr_t             bwr;
  rep_tab_t         rep_sign;
  spc_tab_t         flip;
  logic             cw_active;

  // the trees of the node decoders and the stage layout need these
  if (LANES < 4 || LANES > 64 || N_MAX_LOG2 < 8) begin : g_build_check
    $error("pcp_dec_core needs 4 to 64 lanes and N_MAX of 256 or more");
  end

  function automatic list_log2_t list_log2_of(input logic [LIST_W-1:0] list_size);
    unique case (list_size)
      LIST_W'(2):  return list_log2_t'(1);
      LIST_W'(4):  return list_log2_t'(2);
      LIST_W'(8):  return list_log2_t'(3);
      LIST_W'(16): return list_log2_t'(4);
      LIST_W'(32): return list_log2_t'(5);
      default:     return '0;
    endcase
  endfunction

  // slots of a packed job, log2 of the frames rounded up to a power of two
  function automatic list_log2_t slots_log2_of(input frames_t frames);
    list_log2_t slots_log2;
    slots_log2 = '0;
    for (int unsigned b = 0; b < FRAMES_LOG2; b++) begin
      if (frames[b]) begin
        slots_log2 = list_log2_t'(b + 1);
      end
    end
    return slots_log2;
  endfunction

  // job flow
  assign job_ready_o = (state_q == CORE_IDLE);
  assign job_take    = job_valid_i && job_ready_o;
  assign seq_start   = (job_take && (job_i.status == ST_OK) && !abort_i[job_i.job.id]) ||
                       retry_start;
  assign seq_abort   = (state_q == CORE_DECODE) && abort_i[job_q.job.id];

  // the first attempt of an adaptive job runs at L = 1, its retry at Lmax
  assign job_list_log2 = (LIST_EN && !job_i.job.flags.adaptive) ?
                         list_log2_of(job_i.job.list_size) : '0;

  // further attempts of the held job
  assign crc_on      = (job_q.job.crc_len != '0);
  assign more        = attempt_follows(job_q.status, job_q.job.flags.adaptive, crc_on,
                                       job_q.job.flags.chase_t, job_q.job.flags.chase_p,
                                       job_q.attempts, job_q.chase.ran, job_q.chase.pattern);
  assign retry_go    = (state_q == CORE_WAIT) && decide_valid_i && decide_retry_i;
  assign retry_start = retry_go && !abort_i[job_q.job.id];
  assign cycles_sum  = (job_q.decode_cycles > ~seq_cycles) ? '1 : job_q.decode_cycles + seq_cycles;

  assign decide_ready_o  = (state_q == CORE_WAIT);
  assign start_n_log2    = retry_start ? job_q.job.n_log2 : job_i.job.n_log2;
  assign start_order     = retry_start ? job_q.prof.order : job_i.prof.order;
  assign start_buf       = retry_start ? job_q.buf_id : job_i.buf_id;
  assign start_tag       = retry_start ? decide_tag_i : '0;

  // packed jobs need the path slots of list decoding
  assign start_frames = !LIST_EN ? '0 : retry_start ? job_q.job.frames : job_i.job.frames;

  // the adaptive retry runs at Lmax, and every pattern at the list size of the attempt before it
  always_comb begin
    start_list_log2 = job_list_log2;
    if (retry_start) begin
      start_list_log2 = decide_tag_i.en ?
        list_log2_q : (LIST_EN ? list_log2_of(job_q.job.list_size) : '0);
    end
    start_slots_log2 = start_list_log2;
    if (start_frames != '0) begin
      start_list_log2  = '0;
      start_slots_log2 = slots_log2_of(start_frames);
    end
  end

  // the codeword port latches the path order, so it must have settled
  assign out_load    = (state_q == CORE_OUT) && (!out_valid_q || job_ready_i)
                       && !(job_q.status == ST_OK && (cw_busy_q || !order_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CORE_IDLE;
      job_q        <= '0;
      list_log2_q  <= '0;
      slots_log2_q <= '0;
      pack_q       <= 1'b0;
      out_valid_q <= 1'b0;
      out_ok_q    <= 1'b0;
      out_q       <= '0;
      cw_busy_q   <= 1'b0;
      cw_handed_q <= 1'b0;
    end else begin
      unique case (state_q)
        CORE_IDLE: begin
          if (job_take) begin
            job_q <= job_i;
            if (seq_start) begin
              job_q.attempts      <= attempts_t'(1);
              job_q.list_used     <= LIST_W'(1) << job_list_log2;
              job_q.chase         <= '0;
              job_q.decode_cycles <= '0;
              list_log2_q         <= start_list_log2;
              slots_log2_q        <= start_slots_log2;
              pack_q              <= (start_frames != '0);
              state_q             <= CORE_DECODE;
            end else begin
              if (job_i.status == ST_OK) begin
                job_q.status <= ST_ABORTED;
              end
              state_q <= CORE_OUT;
            end
          end
        end
        CORE_DECODE: begin
          if (seq_done) begin
            job_q.decode_cycles <= cycles_sum;
            job_q.paths         <= LIST_W'(active);
            if (seq_aborted) begin
              job_q.status <= ST_ABORTED;
            end
            state_q <= CORE_OUT;
          end
        end
        CORE_OUT: begin
          if (out_load) begin
            state_q <= more ? CORE_WAIT : CORE_IDLE;
          end
        end
        CORE_WAIT: begin
          if (retry_start) begin
            job_q.attempts  <= job_q.attempts + 1'b1;
            job_q.list_used <= LIST_W'(1) << start_list_log2;
            if (decide_tag_i.en) begin
              job_q.chase.ran     <= 1'b1;
              job_q.chase.pattern <= decide_tag_i.j;
            end
            list_log2_q  <= start_list_log2;
            slots_log2_q <= start_slots_log2;
            pack_q       <= (start_frames != '0);
            state_q      <= CORE_DECODE;
          end else if (retry_go) begin
            job_q.status <= ST_ABORTED;
            state_q      <= CORE_OUT;
          end else if (decide_valid_i) begin
            state_q <= CORE_IDLE;
          end
        end
        default: begin
          state_q <= CORE_IDLE;
        end
      endcase

      if (out_valid_q && job_ready_i) begin
        out_valid_q <= 1'b0;
        if (out_ok_q) begin
          cw_handed_q <= 1'b1;
        end
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_q       <= job_q;
        out_ok_q    <= (job_q.status == ST_OK);
        if (job_q.status == ST_OK) begin
          cw_busy_q   <= 1'b1;
          cw_handed_q <= 1'b0;
        end
      end
      if (cw_busy_q && cw_handed_q && sel_release_i) begin
        cw_busy_q   <= 1'b0;
        cw_handed_q <= 1'b0;
      end
    end
  end

  assign job_valid_o = out_valid_q;
  assign job_o       = out_q;

  pcp_dec_seq u_seq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (seq_start),
    .n_log2_i      (start_n_log2),
    .list_log2_i   (start_list_log2),
    .frames_i      (start_frames),
    .order_i       (start_order),
    .buf_i         (start_buf),
    .tag_i         (start_tag),
    .abort_i       (seq_abort),
    .hold_i        (cw_busy_q),
    .busy_o        (seq_busy),
    .done_o        (seq_done),
    .aborted_o     (seq_aborted),
    .cycles_o      (seq_cycles),
    .spine_o       (seq_spine),
    .active_i      (active),
    .ptr_i         (ptr),
    .list_busy_i   (list_busy),
    .ptr_set_o     (ptr_set),
    .list_cmd_o    (list_cmd),
    .rec_rd_en_o   (rec_rd_en_o),
    .rec_rd_addr_o (rec_rd_addr_o),
    .rec_rd_data_i (rec_rd_data_i),
    .ch_rd_en_o    (ch_rd_en_o),
    .ch_rd_buf_o   (ch_rd_buf_o),
    .ch_rd_addr_o  (ch_rd_addr_o),
    .ch_rd_tag_o   (ch_rd_tag),
    .beat_c1_o     (beat_c1),
    .beat_c2_o     (beat_c2),
    .beat_c3_o     (beat_c3),
    .beat_c4_o     (beat_c4)
  );

  // list manager and node results, tied to a single path without list decoding
  if (LIST_EN) begin : g_list
    node_res_t         node_res;
    ptr_tab_t          list_ptr;
    path_t [L_MAX-1:0] list_order;

    pcp_list u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (seq_start),
      .list_log2_i   (start_list_log2),
      .abort_i       (seq_abort),
      .set_i         (ptr_set),
      .res_i         (node_res),
      .cmd_i         (list_cmd),
      .busy_o        (list_busy),
      .active_o      (active),
      .ptr_o         (list_ptr),
      .rec_o         (rec),
      .flip_pos_o    (flip_pos),
      .order_o       (list_order),
      .order_valid_o (order_valid)
    );

    pcp_node_list u_node_list (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .list_i    (list_log2_q != '0),
      .beat_c3_i (beat_c3),
      .opnd_a_i  (opnd_a),
      .opnd_b_i  (opnd_b),
      .res_o     (node_res)
    );

    // frame f of a packed job stays in slot f and is rank f
    for (genvar p = 0; p < L_MAX; p++) begin : g_path
      assign order[p] = pack_q ? path_t'(p) : list_order[p];
      for (genvar s = 0; s < STAGES; s++) begin : g_stage
        assign ptr[p].alpha[s] = pack_q ? path_t'(p) : list_ptr[p].alpha[s];
        assign ptr[p].bl[s]    = pack_q ? path_t'(p) : list_ptr[p].bl[s];
        assign ptr[p].br[s]    = pack_q ? path_t'(p) : list_ptr[p].br[s];
      end
    end

    `PCP_ASSERT(list_quiet_after_done_a, seq_busy || !(node_res.valid || list_busy), clk_i, rst_ni)
  end else begin : g_single
    logic unused_list;

    assign unused_list = ^{ptr_set, list_cmd, pack_q};
    assign list_busy   = 1'b0;
    assign active      = active_t'(1);
    assign rec         = '0;
    assign order_valid = 1'b1;

    for (genvar p = 0; p < L_MAX; p++) begin : g_path
      assign order[p]    = path_t'(p);
      assign flip_pos[p] = '0;
      for (genvar s = 0; s < STAGES; s++) begin : g_stage
        assign ptr[p].alpha[s] = path_t'(p);
        assign ptr[p].bl[s]    = path_t'(p);
        assign ptr[p].br[s]    = path_t'(p);
      end
    end
  end

  // root reads see the pattern of their own attempt, on their own buffer
  pcp_chase u_chase (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_en_i     (ch_rd_en_o),
    .rd_buf_i    (ch_rd_buf_o),
    .rd_addr_i   (ch_rd_addr_o),
    .rd_n_log2_i (beat_c1.stage),
    .rd_tag_i    (ch_rd_tag),
    .rank_i      (ch_rank_i),
    .rd_data_i   (ch_rd_data_i),
    .rd_data_o   (ch_data)
  );

  pcp_pe_array u_pe_array (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c1_i (beat_c1),
    .beat_c2_i (beat_c2),
    .beat_c3_i (beat_c3),
    .beat_c4_i (beat_c4),
    .sram_a_i  (sram_a),
    .sram_b_i  (sram_b),
    .ch_i      (ch_data),
    .reg_a_i   (reg_a),
    .reg_b_i   (reg_b),
    .beta_i    (beta),
    .opnd_a_o  (opnd_a),
    .opnd_b_o  (opnd_b),
    .res_o     (res),
    .res_q_o   (res_q)
  );

  pcp_node_rate1 u_node_rate1 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3),
    .opnd_a_i  (opnd_a),
    .opnd_b_i  (opnd_b),
    .bwr_o     (bwr_rate1)
  );

  pcp_node_rep u_node_rep (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3),
    .opnd_a_i  (opnd_a),
    .opnd_b_i  (opnd_b),
    .sign_o    (rep_sign)
  );

  pcp_node_spc u_node_spc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3),
    .opnd_a_i  (opnd_a),
    .opnd_b_i  (opnd_b),
    .flip_o    (flip)
  );

  pcp_node_repspc u_node_repspc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3),
    .opnd_a_i  (opnd_a),
    .opnd_b_i  (opnd_b),
    .bwr_o     (bwr_repspc)
  );

  pcp_node_leaf_if u_node_leaf_if (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3),
    .opnd_a_i  (opnd_a),
    .opnd_b_i  (opnd_b),
    .bwr_o     (bwr_leaf_if)
  );

  // node decoders write partial sums in different cycles
  always_comb begin
    bwr = bwr_rate1;
    if (bwr_leaf_if.valid_l) begin
      bwr = bwr_leaf_if;
    end
    if (bwr_repspc.valid_l) begin
      bwr = bwr_repspc;
    end
  end

  pcp_abmem u_abmem (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_c1_i    (beat_c1),
    .beat_c2_i    (beat_c2),
    .beat_c3_i    (beat_c3),
    .beat_c4_i    (beat_c4),
    .sram_a_o     (sram_a),
    .sram_b_o     (sram_b),
    .reg_a_o      (reg_a),
    .reg_b_o      (reg_b),
    .res_i        (res),
    .res_q_i      (res_q),
    .bwr_i        (bwr),
    .rep_sign_i   (rep_sign),
    .flip_i       (flip),
    .beta_o       (beta),
    .list_log2_i  (list_log2_q),
    .slots_log2_i (slots_log2_q),
    .ptr_i        (ptr),
    .rec_i        (rec),
    .flip_pos_i   (flip_pos),
    .cw_latch_i   (out_load && job_q.status == ST_OK),
    .cw_n_i       (stage_t'(job_q.job.n_log2)),
    .cw_spine_i   (seq_spine),
    .cw_rd_en_i   (cw_rd_en_i),
    .cw_rd_addr_i (cw_rd_addr_i),
    .cw_rank_i    (cw_rd_rank_i),
    .cw_order_i   (order),
    .cw_rd_data_o (cw_rd_data_o),
    .cw_active_o  (cw_active)
  );

  // nothing of a job reaches the memories once the sequencer is done with it
  assign beat_in_flight = beat_c1.valid || beat_c2.valid || beat_c3.valid || beat_c4.valid
                          || bwr.valid_l || bwr.valid_r;

  `PCP_ASSERT_HANDSHAKE(job_out_hs_a, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(job_out_valid_known_a, job_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(node_writes_apart_a,
              32'(bwr_rate1.valid_l) + 32'(bwr_leaf_if.valid_l) + 32'(bwr_repspc.valid_l) <= 1,
              clk_i, rst_ni)
  `PCP_ASSERT(seq_busy_in_decode_a, (state_q == CORE_DECODE) || !seq_busy, clk_i, rst_ni)
  `PCP_ASSERT(codeword_read_owned_a, !cw_rd_en_i || (cw_busy_q && cw_handed_q), clk_i, rst_ni)
  `PCP_ASSERT(release_of_handed_codeword_a, !sel_release_i || (cw_busy_q && cw_handed_q), clk_i,
              rst_ni)
  `PCP_ASSERT(no_beta_write_before_release_a,
              !cw_busy_q || !(bwr.valid_l || bwr.valid_r || (beat_c3.valid && beat_c3.op == OP_G)),
              clk_i, rst_ni)
  `PCP_ASSERT(
    list_size_supported_a,
    !job_take || !seq_start || !LIST_EN || job_i.job.list_size inside {LIST_W'(1), LIST_W'(2), LIST_W'(4), LIST_W'(8), LIST_W'(16), LIST_W'(32)},
    clk_i, rst_ni)
  `PCP_ASSERT(list_length_supported_a,
              !seq_start || start_list_log2 == '0 || start_n_log2 <= 4'(LIST_N_MAX_LOG2), clk_i,
              rst_ni)
  `PCP_ASSERT(list_paths_fit_a,
              !seq_start || 32'(start_n_log2) + 32'(start_list_log2) <= N_MAX_LOG2, clk_i, rst_ni)
  `PCP_ASSERT(beats_quiet_after_done_a, seq_busy || !beat_in_flight, clk_i, rst_ni)
  `PCP_ASSERT(list_idle_at_start_a, !seq_start || !list_busy, clk_i, rst_ni)
  `PCP_ASSERT(paths_within_list_a, !seq_done || 32'(active) <= (32'd1 << list_log2_q), clk_i,
              rst_ni)
  `PCP_ASSERT(n_supported_a, !seq_start || start_n_log2 >= 4'(N_MIN_LOG2), clk_i, rst_ni)

  // packed jobs
  `PCP_ASSERT(pack_length_supported_a,
              !seq_start || start_frames == '0 || start_n_log2 <= 4'(LIST_N_MAX_LOG2), clk_i,
              rst_ni)
  `PCP_ASSERT(pack_slots_fit_a,
              !seq_start || 32'(start_n_log2) + 32'(start_slots_log2) <= N_MAX_LOG2, clk_i, rst_ni)
  `PCP_ASSERT(pack_single_attempt_a, !(state_q == CORE_WAIT && pack_q), clk_i, rst_ni)
  `PCP_COVER(pack_job_done_c, seq_done && !seq_aborted && pack_q, clk_i, rst_ni)
  `PCP_COVER(pack_32_job_done_c,
             seq_done && !seq_aborted && pack_q && slots_log2_q == list_log2_t'(5), clk_i, rst_ni)
  `PCP_COVER(abort_in_pack_c, seq_done && seq_aborted && pack_q, clk_i, rst_ni)

  // hold and further attempts
  `PCP_ASSERT(decide_when_waiting_a, !decide_valid_i || state_q == CORE_WAIT, clk_i, rst_ni)
  `PCP_ASSERT(hold_keeps_next_job_out_a, !(state_q == CORE_WAIT && (job_ready_o || job_take)),
              clk_i, rst_ni)
  `PCP_ASSERT(wait_only_when_attempt_follows_a, state_q != CORE_WAIT || more, clk_i, rst_ni)
  `PCP_ASSERT(decide_tag_agrees_a, !retry_go || decide_tag_i == next_attempt(
              job_q.job.flags.adaptive, job_q.job.flags.chase_t, job_q.attempts, job_q.chase.ran,
              job_q.chase.pattern), clk_i, rst_ni)
  `PCP_ASSERT(adaptive_retry_at_list_size_a,
              !retry_start || decide_tag_i.en || start_list_log2 != '0, clk_i, rst_ni)
  `PCP_ASSERT(attempts_within_max_a, !retry_go || job_q.attempts < attempts_t'(ATTEMPTS_MAX),
              clk_i, rst_ni)
  `PCP_COVER(retry_start_c, retry_start && !decide_tag_i.en, clk_i, rst_ni)
  `PCP_COVER(pattern_start_c, retry_start && decide_tag_i.en, clk_i, rst_ni)
  `PCP_COVER(retry_aborted_before_start_c, retry_go && !retry_start, clk_i, rst_ni)
  `PCP_COVER(abort_in_retry_c, seq_done && seq_aborted && job_q.attempts == attempts_t'(2), clk_i,
             rst_ni)
  `PCP_COVER(abort_in_pattern_c, seq_done && seq_aborted && job_q.chase.ran, clk_i, rst_ni)
  `PCP_COVER(pattern_before_release_c, retry_start && decide_tag_i.en && cw_busy_q, clk_i, rst_ni)

  // pattern override
  `PCP_ASSERT(channel_read_of_own_buffer_a, !ch_rd_en_o || ch_rd_buf_o == job_q.buf_id, clk_i,
              rst_ni)
  `PCP_ASSERT(
    override_of_own_pattern_a,
    !(ch_rd_en_o && ch_rd_tag.en) || (job_q.chase.ran && ch_rd_tag.j == job_q.chase.pattern && ch_rd_tag.t == job_q.job.flags.chase_t && ch_rd_tag.t != '0),
    clk_i, rst_ni)
  `PCP_COVER(decode_while_read_c, seq_busy && cw_active, clk_i, rst_ni)
  `PCP_COVER(abort_in_decode_c, seq_done && seq_aborted, clk_i, rst_ni)
  `PCP_COVER(abort_in_list_c, seq_abort && list_busy, clk_i, rst_ni)
  `PCP_COVER(list_job_done_c, seq_done && !seq_aborted && list_log2_q == list_log2_t'(3), clk_i,
             rst_ni)
  `PCP_COVER(list_16_job_done_c, seq_done && !seq_aborted && list_log2_q == list_log2_t'(4), clk_i,
             rst_ni)
  `PCP_COVER(list_32_job_done_c, seq_done && !seq_aborted && list_log2_q == list_log2_t'(5), clk_i,
             rst_ni)
  `PCP_COVER(retry_at_32_c, retry_start && !decide_tag_i.en && start_list_log2 == list_log2_t'(5),
             clk_i, rst_ni)
  `PCP_COVER(pattern_at_32_c, retry_start && decide_tag_i.en && start_list_log2 == list_log2_t'(5),
             clk_i, rst_ni)

endmodule

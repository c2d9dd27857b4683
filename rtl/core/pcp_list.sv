`include "pcp_assert.svh"

module pcp_list
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,

  // job control
  input  logic              start_i,
  input  list_log2_t        list_log2_i,
  input  logic              abort_i,

  // issued steps, node results and list phases
  input  ptr_set_t          set_i,
  input  node_res_t         res_i,
  input  list_cmd_t         cmd_i,
  output logic              busy_o,

  // path state
  output active_t           active_o,
  output ptr_tab_t          ptr_o,
  output dec_rec_tab_t      rec_o,
  output flip_pos_tab_t     flip_pos_o,
  output path_t [L_MAX-1:0] order_o,
  output logic              order_valid_o
);

  localparam int unsigned CANDS = 2 * L_MAX;
  localparam int unsigned CAND_W = $clog2(CANDS);
  localparam int unsigned T_W = $clog2(LRB_MAX);
  localparam int unsigned WAIT_W = $clog2(RES_LAT);
  localparam int unsigned CYCLE_W = 3;
  localparam int unsigned GROUP_W = $clog2(COPY_CYCLES_LONG);
  localparam int unsigned ADD_W = ((PEN_W > PM_W) ? PEN_W : PM_W) + 1;

  typedef enum logic [1:0] {
    PHASE_IDLE = 2'd0,
    PHASE_WAIT = 2'd1,
    PHASE_STEP = 2'd2,
    PHASE_COPY = 2'd3
  } phase_e;

  function automatic pm_t add_sat(input pm_t metric, input pen_t term);
    logic [ADD_W-1:0] sum;
    sum = ADD_W'(metric) + ADD_W'(term);
    return (sum > ADD_W'({PM_W{1'b1}})) ? '1 : PM_W'(sum);
  endfunction

  // candidate steps of a list phase
  function automatic logic [T_W:0] steps_of(input op_e op, input stage_t stage,
                                            input list_log2_t list_log2);
    logic [T_W:0] list_size;
    logic [T_W:0] node_size;
    logic [T_W:0] used;
    list_size = (T_W + 1)'(1) << list_log2;
    node_size = (stage >= stage_t'(T_W)) ? (T_W + 1)'(LRB_MAX) : (T_W + 1)'(1) << stage;
    unique case (op)
      OP_RATE1: begin
        used = (list_size - 1'b1 < node_size) ? list_size - 1'b1 : node_size;
      end
      OP_SPC: begin
        used = ((list_size < node_size) ? list_size : node_size) - 1'b1;
      end
      default: begin
        used = (T_W + 1)'(1);
      end
    endcase
    return used;
  endfunction

  phase_e             phase_q;
  logic [WAIT_W-1:0]  wait_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic [GROUP_W-1:0] group_q;
  logic [T_W-1:0]     step_q;
  logic [T_W:0]       steps_q;
  op_e                op_q;
  stage_t             stage_q;
  list_log2_t         list_log2_q;
  logic               ignore_q;

  active_t            active_q;
  pm_t [L_MAX-1:0]    metric_q;
  dec_rec_tab_t       rec_q;
  path_t [L_MAX-1:0]  origin_q;
  ptr_tab_t           ptr;

  logic               shut;
  logic               cmd_take;
  logic               res_take;
  logic               set_take;
  logic [T_W:0]       cmd_steps;
  logic               long_list;
  logic [CYCLE_W-1:0] cycle_last;
  logic               in_step;
  logic               step_load;
  logic               step_compare;
  logic               step_rank_short;
  logic               step_count;
  logic               step_rank;
  logic               step_select;
  logic               step_write;
  logic               step_final;
  logic               copy_row;
  logic               copy_col;
  logic               first_step;
  logic [T_W-1:0]     position;
  active_t            keep;
  stage_t             leaf_below;

  // a raised abort ends the job for this unit until the next start
  assign shut       = ignore_q || abort_i;
  assign cmd_take   = cmd_i.valid && !shut;
  assign res_take   = res_i.valid && !shut;
  assign set_take   = set_i.valid && !shut;
  assign cmd_steps  = steps_of(cmd_i.op, cmd_i.stage, list_log2_q);

  // lists above 8 paths take 6 cycles a step, and copy the rows in 4 cycles after the last one
  assign long_list  = copy_cycles(list_log2_q) != '0;
  assign cycle_last = CYCLE_W'(cand_cycles(list_log2_q) - 3'd1);

  assign in_step         = (phase_q == PHASE_STEP);
  assign step_load       = in_step && (cycle_q == CYCLE_W'(0));
  assign step_compare    = in_step && (cycle_q == CYCLE_W'(1));
  assign step_rank_short = in_step && !long_list && (cycle_q == CYCLE_W'(2));
  assign step_count      = in_step && long_list && (cycle_q == CYCLE_W'(2));
  assign step_rank       = in_step && long_list && (cycle_q == CYCLE_W'(3));
  assign step_select     = in_step && long_list && (cycle_q == CYCLE_W'(4));
  assign step_write      = in_step && (cycle_q == cycle_last);
  assign step_final      = ((T_W + 1)'(step_q) + 1'b1 == steps_q) || shut;
  assign first_step      = (step_q == '0);
  assign position        = (op_q == OP_SPC) ? step_q + 1'b1 : step_q;
  assign leaf_below      = stage_q - 1'b1;

  // short lists copy whole rows in the last write, long lists a column group a cycle after it
  assign copy_row = step_write && step_final && !long_list;
  assign copy_col = (phase_q == PHASE_COPY) && !shut;

  always_comb begin
    logic [ACTIVE_W:0] list_size;
    logic [ACTIVE_W:0] doubled;
    list_size = (ACTIVE_W + 1)'(1) << list_log2_q;
    doubled   = (ACTIVE_W + 1)'(active_q) << 1;
    keep      = ACTIVE_W'((doubled < list_size) ? doubled : list_size);
  end

  // phase control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PHASE_IDLE;
      wait_q      <= '0;
      cycle_q     <= '0;
      group_q     <= '0;
      step_q      <= '0;
      steps_q     <= '0;
      op_q        <= OP_REP;
      stage_q     <= '0;
      list_log2_q <= '0;
      ignore_q    <= 1'b0;
    end else begin
      ignore_q <= !start_i && shut;
      if (start_i) begin
        list_log2_q <= list_log2_i;
      end

      unique case (phase_q)
        PHASE_IDLE: begin
          if (cmd_take) begin
            phase_q <= PHASE_WAIT;
            wait_q  <= WAIT_W'(RES_LAT - 1);
            step_q  <= '0;
            steps_q <= cmd_steps;
            op_q    <= cmd_i.op;
            stage_q <= cmd_i.stage;
          end
        end
        PHASE_WAIT: begin
          wait_q <= wait_q - 1'b1;
          if (shut) begin
            phase_q <= PHASE_IDLE;
          end else if (wait_q == '0) begin
            phase_q <= (steps_q == '0) ? PHASE_IDLE : PHASE_STEP;
            cycle_q <= '0;
          end
        end
        PHASE_STEP: begin
          cycle_q <= cycle_q + 1'b1;
          if (step_write) begin
            cycle_q <= '0;
            step_q  <= step_q + 1'b1;
            if (step_final) begin
              phase_q <= (long_list && !shut) ? PHASE_COPY : PHASE_IDLE;
              group_q <= '0;
            end
          end
        end
        PHASE_COPY: begin
          group_q <= group_q + 1'b1;
          if (shut || group_q == GROUP_W'(COPY_CYCLES_LONG - 1)) begin
            phase_q <= PHASE_IDLE;
          end
        end
        default: begin
          phase_q <= PHASE_IDLE;
        end
      endcase
    end
  end

  assign busy_o = (phase_q != PHASE_IDLE);

  // candidates
  path_t [L_MAX-1:0]            lrb_slot;
  path_t [L_MAX-1:0]            lrb_slot_d;
  path_t [L_MAX-1:0]            lrb_slot_q;
  logic [T_W-1:0]               position_d;
  logic [L_MAX-1:0][LMAG_W-1:0] slot_mag_t;
  logic [L_MAX-1:0][LMAG_W-1:0] slot_mag_0;
  logic [L_MAX-1:0]             slot_parity;
  pen_t [L_MAX-1:0]             pen0;
  pen_t [L_MAX-1:0]             pen1;
  logic [L_MAX-1:0]             flipped;
  pm_t [CANDS-1:0]              cand_metric;
  logic [CANDS-1:0]             cand_valid;

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      lrb_slot[p] = '0;
      for (int unsigned s = 0; s < STAGES; s++) begin
        if (leaf_below == stage_t'(s)) begin
          lrb_slot[p] = ptr[p].br[s];
        end
      end
      flipped[p] = rec_q[p].flips[0];
    end
  end

  pcp_list_cand u_cand (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .load_i     (step_load),
    .op_i       (op_q),
    .first_i    (first_step),
    .active_i   (active_q),
    .metric_i   (metric_q),
    .mag_t_i    (slot_mag_t),
    .mag_0_i    (slot_mag_0),
    .parity_i   (slot_parity),
    .pen0_i     (pen0),
    .pen1_i     (pen1),
    .flipped_i  (flipped),
    .metric_o   (cand_metric),
    .valid_o    (cand_valid)
  );

  // pruning
  logic [L_MAX-1:0][CAND_W-1:0] origin;
  pm_t [L_MAX-1:0]              surv_metric;

  pcp_list_prune u_prune (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .compare_i    (step_compare),
    .rank_short_i (step_rank_short),
    .count_i      (step_count),
    .rank_i       (step_rank),
    .select_i     (step_select),
    .keep_i       (keep),
    .metric_i     (cand_metric),
    .valid_i      (cand_valid),
    .origin_o     (origin),
    .metric_o     (surv_metric)
  );

  // leaf slot of each row, registered to keep the stage select out of the load cycle. The rows
  // stand still from the command to the end of the copy, so the slots follow them only when
  // idle or waiting, and a step write moves each slot with its path.
  always_comb begin
    lrb_slot_d = lrb_slot;
    if (phase_q == PHASE_STEP || phase_q == PHASE_COPY) begin
      lrb_slot_d = lrb_slot_q;
      if (step_write) begin
        for (int unsigned r = 0; r < L_MAX; r++) begin
          if (ACTIVE_W'(r) < keep) begin
            lrb_slot_d[r] = lrb_slot_q[origin[r][CAND_W-1:1]];
          end
        end
      end
    end
  end

  // position of the next cycle, as the phase control sets it
  always_comb begin
    position_d = position;
    if (phase_q == PHASE_IDLE && cmd_take) begin
      position_d = (cmd_i.op == OP_SPC) ? T_W'(1) : '0;
    end else if (step_write) begin
      position_d = position + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    lrb_slot_q <= lrb_slot_d;
  end

  // node results, and the operands of each row's leaf slot selected a cycle ahead, so that the
  // load cycle holds only the adders
  pcp_list_lrb u_lrb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .res_take_i (res_take),
    .res_i      (res_i),
    .slot_i     (lrb_slot_d),
    .position_i (position_d),
    .mag_t_o    (slot_mag_t),
    .mag_0_o    (slot_mag_0),
    .parity_o   (slot_parity),
    .pen0_o     (pen0),
    .pen1_o     (pen1),
    .flip_pos_o (flip_pos_o)
  );

  // composed origin: the row each path had before the first step of the phase
  path_t [L_MAX-1:0] origin_d;

  always_comb begin
    origin_d = origin_q;
    if (step_write) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < keep) begin
          origin_d[r] = origin_q[origin[r][CAND_W-1:1]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q <= '0;
    end else if (phase_q == PHASE_IDLE) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        origin_q[r] <= path_t'(r);
      end
    end else begin
      origin_q <= origin_d;
    end
  end

  // decision records move with their paths
  dec_rec_tab_t rec_next;

  always_comb begin
    for (int unsigned r = 0; r < L_MAX; r++) begin
      path_t    from;
      logic     decision;
      dec_rec_t inherited;

      from     = origin[r][CAND_W-1:1];
      decision = origin[r][0];

      inherited     = first_step ? '0 : rec_q[from];
      inherited.src = lrb_slot_q[from];
      if (first_step && op_q == OP_SPC) begin
        inherited.flips[0] = slot_parity[from];
      end

      rec_next[r] = inherited;
      unique case (op_q)
        OP_RATE1: begin
          rec_next[r].flips[position] = decision;
        end
        OP_SPC: begin
          rec_next[r].flips[position] = decision;
          rec_next[r].flips[0]        = inherited.flips[0] ^ decision;
        end
        default: begin
          rec_next[r].value = decision;
        end
      endcase
    end
  end

  // path tables
  logic rate0_take;
  assign rate0_take = res_take && res_i.op == OP_RATE0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= ACTIVE_W'(1);
      metric_q <= '0;
      rec_q    <= '0;
    end else if (start_i) begin
      active_q <= ACTIVE_W'(1);
      metric_q <= '0;
      rec_q    <= '0;
    end else if (step_write) begin
      active_q <= keep;
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < keep) begin
          metric_q[r] <= surv_metric[r];
          rec_q[r]    <= rec_next[r];
        end
      end
    end else if (rate0_take) begin
      metric_q[res_i.path] <= add_sat(metric_q[res_i.path], res_i.pen0);
    end
  end

  // pointer rows
  ptr_set_t set_gated;

  always_comb begin
    set_gated       = set_i;
    set_gated.valid = set_take;
  end

  pcp_list_ptr u_ptr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .set_i      (set_gated),
    .copy_row_i (copy_row),
    .copy_col_i (copy_col),
    .group_i    (group_q),
    .rows_i     (step_write ? keep : active_q),
    .origin_i   (origin_d),
    .ptr_o      (ptr)
  );

  // final order, offered once the copy is over
  logic order_valid;

  pcp_list_order u_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .update_i (start_i || step_write || rate0_take),
    .metric_i (metric_q),
    .active_i (active_q),
    .order_o  (order_o),
    .valid_o  (order_valid)
  );

  assign order_valid_o = order_valid && !busy_o;
  assign active_o      = active_q;
  assign ptr_o         = ptr;
  assign rec_o         = rec_q;

  // handshakes
  `PCP_ASSERT(start_idle_a, !start_i || !busy_o, clk_i, rst_ni)
  `PCP_ASSERT(cmd_idle_a, !cmd_i.valid || !busy_o, clk_i, rst_ni)
  `PCP_ASSERT(cmd_op_a, !cmd_i.valid || cmd_i.op inside {OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC},
              clk_i, rst_ni)
  `PCP_ASSERT(
    cmd_stage_a,
    !cmd_take || (cmd_i.stage != '0 && (cmd_i.op != OP_SPC || cmd_i.stage >= stage_t'(2))), clk_i,
    rst_ni)
  `PCP_ASSERT(set_idle_a, !set_i.valid || !busy_o, clk_i, rst_ni)
  `PCP_ASSERT(set_path_a, !set_take || ACTIVE_W'(set_i.path) < active_q, clk_i, rst_ni)
  `PCP_ASSERT(res_path_a, !res_take || ACTIVE_W'(res_i.path) < active_q, clk_i, rst_ni)
  `PCP_ASSERT(res_not_in_step_a, !res_i.valid || phase_q inside {PHASE_IDLE, PHASE_WAIT}, clk_i,
              rst_ni)
  `PCP_ASSERT(spc_order_a, !(step_load && op_q == OP_SPC) || position != '0, clk_i, rst_ni)
  `PCP_ASSERT(active_range_a,
              active_q != '0 && active_q <= (ACTIVE_W'(1) << list_log2_q) || list_log2_q == '0,
              clk_i, rst_ni)
  `PCP_ASSERT(list_size_a, !start_i || list_log2_i <= list_log2_t'(L_MAX_LOG2), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // busy from the cycle after the command through the last candidate step and the copy, shorter
  // only on abort
  localparam int unsigned LEFT_W = $clog2(
    RES_LAT + CAND_CYCLES_LONG * LRB_MAX + COPY_CYCLES_LONG + 1
  );

  logic [LEFT_W-1:0] left_q;
  logic              cut_q;
  logic [LEFT_W-1:0] expected;

  always_comb begin
    int unsigned list_size;
    int unsigned node_size;
    int unsigned count;
    list_size = 1 << list_log2_q;
    node_size = 1 << cmd_i.stage;
    if (cmd_i.op == OP_RATE1) begin
      count = (list_size - 1 < node_size) ? list_size - 1 : node_size;
    end else if (cmd_i.op == OP_SPC) begin
      count = ((list_size < node_size) ? list_size : node_size) - 1;
    end else begin
      count = 1;
    end
    expected = LEFT_W'(RES_LAT + cand_cycles(list_log2_q) * count + copy_cycles(list_log2_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      cut_q  <= 1'b0;
    end else if (cmd_take) begin
      left_q <= expected;
      cut_q  <= 1'b0;
    end else begin
      if (left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
      if (shut) begin
        cut_q <= 1'b1;
      end
    end
  end

  `PCP_ASSERT(busy_span_a, busy_o |-> (left_q != '0), clk_i, rst_ni)
  `PCP_ASSERT(busy_full_a, (left_q != '0 && !cut_q && !shut) |-> busy_o, clk_i, rst_ni)
  `PCP_ASSERT(busy_rise_a, cmd_take |=> busy_o, clk_i, rst_ni)

  // A write to a slot's column bumps its version, and a path keeps the versions that its history
  // saw. The histories move at every step write, the rows only at the copy, so the rows are
  // compared with them when no step is pending: waiting, and once the phase has ended.
  localparam int unsigned VER_W = 8;
  localparam int unsigned KINDS = 3;

  typedef logic [VER_W-1:0] ver_t;

  ver_t     slot_ver_q [L_MAX][KINDS][STAGES];
  ver_t     path_ver_q [L_MAX][KINDS][STAGES];
  logic     written_q  [L_MAX][KINDS][STAGES];
  logic     history_q  [L_MAX][KINDS][STAGES];
  logic     set_writes [KINDS][STAGES];
  logic     set_fresh;
  logic     rows_fresh;
  ptr_tab_t rows_before_q;
  logic     busy_q;
  logic     phase_end;
  logic     rows_copied;

  function automatic path_t ptr_entry(input ptr_row_t row, input int unsigned kind,
                                      input int unsigned stage);
    unique case (kind)
      0: return row.alpha[stage];
      1: return row.bl[stage];
      default: return row.br[stage];
    endcase
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < KINDS; k++) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        set_writes[k][s] = 1'b0;
      end
    end
    if (set_take && set_i.stage != '0) begin
      unique case (set_i.op)
        OP_F: set_writes[0][set_i.stage-1] = 1'b1;
        OP_G: begin
          set_writes[0][set_i.stage-1] = 1'b1;
          set_writes[1][set_i.stage-1] = 1'b1;
        end
        OP_RATE1, OP_SPC: begin
          set_writes[1][set_i.stage-1] = 1'b1;
          set_writes[2][set_i.stage-1] = 1'b1;
        end
        OP_LEAF_IF: set_writes[1][0] = 1'b1;
        default: ;
      endcase
    end
  end

  // a pointer is fresh when its slot still holds the version that the path saw, and a column
  // that the path's history wrote names a slot written in this attempt
  always_comb begin
    set_fresh  = 1'b1;
    rows_fresh = 1'b1;
    for (int unsigned k = 0; k < KINDS; k++) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        path_t slot;
        slot = ptr_entry(ptr[set_i.path], k, s);
        if (!set_writes[k][s] && (path_ver_q[set_i.path][k][s] != slot_ver_q[slot][k][s]
            || history_q[set_i.path][k][s] && !written_q[slot][k][s])) begin
          set_fresh = 1'b0;
        end
        for (int unsigned p = 0; p < L_MAX; p++) begin
          slot = ptr_entry(ptr[p], k, s);
          if (ACTIVE_W'(p) < active_q && (path_ver_q[p][k][s] != slot_ver_q[slot][k][s]
              || history_q[p][k][s] && !written_q[slot][k][s])) begin
            rows_fresh = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          for (int unsigned s = 0; s < STAGES; s++) begin
            slot_ver_q[q][k][s] <= '0;
            path_ver_q[q][k][s] <= '0;
            written_q[q][k][s]  <= 1'b0;
            history_q[q][k][s]  <= 1'b0;
          end
        end
      end
    end else if (start_i) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          for (int unsigned s = 0; s < STAGES; s++) begin
            slot_ver_q[q][k][s] <= '0;
            path_ver_q[q][k][s] <= '0;
            written_q[q][k][s]  <= 1'b0;
            history_q[q][k][s]  <= 1'b0;
          end
        end
      end
    end else if (step_write) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < keep) begin
          path_ver_q[r] <= path_ver_q[origin[r][CAND_W-1:1]];
          history_q[r]  <= history_q[origin[r][CAND_W-1:1]];
        end
      end
    end else if (set_take) begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        for (int unsigned s = 0; s < STAGES; s++) begin
          if (set_writes[k][s]) begin
            slot_ver_q[set_i.path][k][s] <= slot_ver_q[set_i.path][k][s] + 1'b1;
            path_ver_q[set_i.path][k][s] <= slot_ver_q[set_i.path][k][s] + 1'b1;
            written_q[set_i.path][k][s]  <= 1'b1;
            history_q[set_i.path][k][s]  <= 1'b1;
          end
        end
      end
    end
  end

  // every row against the row of its composed origin as it stood while waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == PHASE_WAIT) begin
      rows_before_q <= ptr;
    end
  end

  assign phase_end = busy_q && !busy_o && !ignore_q;

  always_comb begin
    rows_copied = 1'b1;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (ACTIVE_W'(r) < active_q && (ptr[r] != rows_before_q[origin_q[r]]
          || lrb_slot[r] != lrb_slot_q[r])) begin
        rows_copied = 1'b0;
      end
    end
  end

  `PCP_ASSERT(ptr_fresh_set_a, !set_take || set_fresh, clk_i, rst_ni)
  `PCP_ASSERT(ptr_fresh_wait_a, !(phase_q == PHASE_WAIT && !shut) || rows_fresh, clk_i, rst_ni)
  `PCP_ASSERT(ptr_fresh_end_a, !phase_end || rows_fresh, clk_i, rst_ni)
  `PCP_ASSERT(rows_copied_a, !phase_end || rows_copied, clk_i, rst_ni)
`endif

  `PCP_COVER(list_full_c,
             step_write && keep == (ACTIVE_W'(1) << list_log2_q) && list_log2_q == list_log2_t'(3),
             clk_i, rst_ni)
  `PCP_COVER(list_full_16_c,
             step_write && keep == (ACTIVE_W'(1) << list_log2_q) && list_log2_q == list_log2_t'(4),
             clk_i, rst_ni)
  `PCP_COVER(list_full_32_c,
             step_write && keep == (ACTIVE_W'(1) << list_log2_q) && list_log2_q == list_log2_t'(5),
             clk_i, rst_ni)
  `PCP_COVER(row_copy_c, copy_col && group_q == GROUP_W'(COPY_CYCLES_LONG - 1), clk_i, rst_ni)
  `PCP_COVER(metric_saturated_c, metric_q[0] == '1, clk_i, rst_ni)
  `PCP_COVER(abort_in_step_c, phase_q == PHASE_STEP && abort_i, clk_i, rst_ni)
  `PCP_COVER(abort_in_copy_c, phase_q == PHASE_COPY && abort_i && !ignore_q, clk_i, rst_ni)

endmodule

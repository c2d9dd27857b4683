// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_list_props
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  parameter int unsigned  LIST_LOG2 = 5,
  localparam int unsigned CANDS     = 2 * L_MAX,
  localparam int unsigned CAND_W    = $clog2(CANDS),
  localparam int unsigned KINDS     = 3,
  localparam int unsigned GROUPS    = COPY_CYCLES_LONG,
  localparam int unsigned SPAN_W    = $clog2(RES_LAT + CAND_CYCLES_LONG * LRB_MAX + GROUPS + 2)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               start_i,
  input  logic               abort_i,
  input  logic               set_valid_i,
  input  path_t              set_path_i,
  input  op_e                set_op_i,
  input  stage_t             set_stage_i,
  input  logic               res_valid_i,
  input  path_t              res_path_i,
  input  op_e                res_op_i,
  input  pen_t               res_pen0_i,
  input  pen_t               res_pen1_i,
  input  logic               res_parity_i,
  input  lrb_t [LRB_MAX-1:0] res_lrb_i,
  input  logic               cmd_valid_i,
  input  op_e                cmd_op_i,
  input  stage_t             cmd_stage_i,
  input  logic [1:0]         watch_kind_i,
  input  stage_t             watch_stage_i,
  output logic               busy_o,
  output active_t            active_o,
  output path_t              round_next_o,
  output op_e                round_op_o,
  output stage_t             round_stage_o,
  output logic               aborted_o
);

  localparam list_log2_t LIST = list_log2_t'(LIST_LOG2);
  localparam int unsigned CAND = cand_cycles(LIST);
  localparam int unsigned COPY = copy_cycles(LIST);

  ptr_set_t          set;
  node_res_t         res;
  list_cmd_t         cmd;
  ptr_tab_t          ptr;
  dec_rec_tab_t      rec;
  flip_pos_tab_t     flip_pos;
  path_t [L_MAX-1:0] order;
  logic              order_valid;

  assign set.valid  = set_valid_i;
  assign set.path   = set_path_i;
  assign set.op     = set_op_i;
  assign set.stage  = set_stage_i;
  assign res.valid  = res_valid_i;
  assign res.path   = res_path_i;
  assign res.op     = res_op_i;
  assign res.pen0   = res_pen0_i;
  assign res.pen1   = res_pen1_i;
  assign res.parity = res_parity_i;
  assign res.lrb    = res_lrb_i;
  assign cmd.valid  = cmd_valid_i;
  assign cmd.op     = cmd_op_i;
  assign cmd.stage  = cmd_stage_i;

  pcp_list u_list (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .list_log2_i   (LIST),
    .abort_i       (abort_i),
    .set_i         (set),
    .res_i         (res),
    .cmd_i         (cmd),
    .busy_o        (busy_o),
    .active_o      (active_o),
    .ptr_o         (ptr),
    .rec_o         (rec),
    .flip_pos_o    (flip_pos),
    .order_o       (order),
    .order_valid_o (order_valid)
  );

  logic unused_out;

  assign unused_out = ^{flip_pos, order, order_valid};

  // a job has started since reset
  logic job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= 1'b0;
    end else if (start_i) begin
      job_q <= 1'b1;
    end
  end

  // the sequencer's rounds: every active path issues the same step once, in path order
  path_t  round_next_q;
  op_e    round_op_q;
  stage_t round_stage_q;
  logic   set_last;

  assign set_last = (ACTIVE_W'(set_path_i) + 1'b1 == active_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_next_q  <= '0;
      round_op_q    <= OP_F;
      round_stage_q <= '0;
    end else if (start_i) begin
      round_next_q <= '0;
    end else if (set_valid_i) begin
      round_next_q  <= set_last ? '0 : set_path_i + 1'b1;
      round_op_q    <= set_op_i;
      round_stage_q <= set_stage_i;
    end
  end

  assign round_next_o  = round_next_q;
  assign round_op_o    = round_op_q;
  assign round_stage_o = round_stage_q;

  function automatic logic [KINDS-1:0][STAGES-1:0] writes_of(input op_e op, input stage_t stage);
    logic [KINDS-1:0][STAGES-1:0] writes;
    writes = '0;
    if (stage != '0) begin
      unique case (op)
        OP_F: writes[0][stage-1] = 1'b1;
        OP_G: begin
          writes[0][stage-1] = 1'b1;
          writes[1][stage-1] = 1'b1;
        end
        OP_RATE1, OP_SPC: begin
          writes[1][stage-1] = 1'b1;
          writes[2][stage-1] = 1'b1;
        end
        OP_LEAF_IF: writes[1][0] = 1'b1;
        default: ;
      endcase
    end
    return writes;
  endfunction

  // One pointer column, a kind and a stage, is followed; it may change only with a start, which
  // clears what is known of it. The proof leaves it free, so it holds for every column.
  logic [1:0] watch_kind_q;
  stage_t     watch_stage_q;
  logic       watch_ok;

  always_ff @(posedge clk_i) begin
    watch_kind_q  <= watch_kind_i;
    watch_stage_q <= watch_stage_i;
  end

  assign watch_ok = (watch_kind_i < 2'(KINDS)) && (watch_stage_i < stage_t'(STAGES));

  function automatic path_t watched(input ptr_row_t row, input logic [1:0] kind,
                                    input stage_t stage);
    unique case (kind)
      2'd0: return row.alpha[stage];
      2'd1: return row.bl[stage];
      default: return row.br[stage];
    endcase
  endfunction

  function automatic logic hits(input op_e op, input stage_t stage, input logic [1:0] kind,
                                input stage_t column);
    logic [KINDS-1:0][STAGES-1:0] writes;
    writes = writes_of(op, stage);
    return writes[kind][column];
  endfunction

  // the watched column of every row, and whether the step being issued writes it
  path_t [L_MAX-1:0] column;
  logic              set_hit;

  always_comb begin
    for (int unsigned r = 0; r < L_MAX; r++) begin
      column[r] = watched(ptr[r], watch_kind_i, watch_stage_i);
    end
  end

  assign set_hit = set_valid_i && hits(set_op_i, set_stage_i, watch_kind_i, watch_stage_i);

  // the survivors of a step, and the row each path had when its list phase began, composed here
  // from the survivors independently of the unit
  logic [L_MAX-1:0][CAND_W-1:0] origin;
  logic                         step_write;
  active_t                      keep;
  path_t [L_MAX-1:0]            comp_q;
  logic                         origins_ok;

  assign origin     = u_list.origin;
  assign step_write = u_list.step_write;
  assign keep       = u_list.keep;

  always_comb begin
    origins_ok = 1'b1;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if ((ACTIVE_W'(r) < keep) && (ACTIVE_W'(origin[r][CAND_W-1:1]) >= active_o)) begin
        origins_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        comp_q[r] <= path_t'(r);
      end
    end else if (step_write) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < keep) begin
          comp_q[r] <= comp_q[origin[r][CAND_W-1:1]];
        end
      end
    end
  end

  // live_q[p]: the slot that path p points at in the watched column still holds what was
  // written there for p's history; history_q[p]: p's history wrote the column in this attempt.
  // Both move with the histories at every step write. written_q[q]: slot q's column has been
  // written in this attempt.
  logic [L_MAX-1:0] live_q;
  logic [L_MAX-1:0] live_d;
  logic [L_MAX-1:0] history_q;
  logic [L_MAX-1:0] history_d;
  logic [L_MAX-1:0] written_q;

  always_comb begin
    live_d    = live_q;
    history_d = history_q;
    if (step_write) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < keep) begin
          live_d[r]    = live_q[origin[r][CAND_W-1:1]];
          history_d[r] = history_q[origin[r][CAND_W-1:1]];
        end
      end
    end else if (set_hit) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (path_t'(q) == set_path_i) begin
          live_d[q]    = 1'b1;
          history_d[q] = 1'b1;
        end else if (column[q] == set_path_i) begin
          live_d[q] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '1;
      history_q <= '0;
      written_q <= '0;
    end else if (start_i) begin
      live_q    <= '1;
      history_q <= '0;
      written_q <= '0;
    end else begin
      live_q    <= live_d;
      history_q <= history_d;
      if (set_hit && !step_write) begin
        written_q[set_path_i] <= 1'b1;
      end
    end
  end

  logic rows_live;
  logic set_live;
  logic rows_written;

  always_comb begin
    rows_live    = 1'b1;
    rows_written = 1'b1;
    set_live     = live_q[set_path_i] || set_hit;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if ((ACTIVE_W'(p) < active_o) && !live_q[p]) begin
        rows_live = 1'b0;
      end
      if ((ACTIVE_W'(p) < active_o) && history_q[p] && !written_q[column[p]]) begin
        rows_written = 1'b0;
      end
    end
  end

  // the watched column as the phase found it, and the history bits with it
  path_t [L_MAX-1:0] before_q;
  logic [L_MAX-1:0]  history_before_q;
  active_t           active_before_q;

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      before_q         <= column;
      history_before_q <= history_q;
      active_before_q  <= active_o;
    end
  end

  // busy for RES_LAT, the candidate steps and the copy from the cycle after the command
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] elapsed_q;
  logic [SPAN_W-1:0] span_q;
  logic              open_q;
  logic              cmd_take;

  // candidate steps of a list phase, counted without the unit's capping at LRB_MAX
  function automatic logic [6:0] steps_of(input op_e op, input stage_t stage);
    int unsigned list_size;
    int unsigned node_size;
    list_size = 1 << LIST_LOG2;
    node_size = 1 << stage;
    unique case (op)
      OP_RATE1: return 7'((list_size - 1 < node_size) ? list_size - 1 : node_size);
      OP_SPC:   return 7'(((list_size < node_size) ? list_size : node_size) - 1);
      default:  return 7'd1;
    endcase
  endfunction

  assign span = SPAN_W'(RES_LAT) + SPAN_W'(CAND) * SPAN_W'(steps_of(cmd_op_i, cmd_stage_i)) +
                SPAN_W'(COPY);

  // abort: seen since the last start, and the cycles since it
  logic       aborted_q;
  logic [3:0] drain_q;
  logic       drained;

  assign cmd_take  = cmd_valid_i && !abort_i && !aborted_q;
  assign drained   = aborted_q && (drain_q >= 4'(CAND));
  assign aborted_o = aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
      drain_q   <= '0;
      open_q    <= 1'b0;
      elapsed_q <= '0;
      span_q    <= '0;
    end else begin
      if (start_i) begin
        aborted_q <= 1'b0;
        drain_q   <= '0;
      end else if (abort_i && !aborted_q) begin
        aborted_q <= 1'b1;
        drain_q   <= 4'd1;
      end else if (aborted_q && !drained) begin
        drain_q <= drain_q + 1'b1;
      end

      if (start_i) begin
        open_q <= 1'b0;
      end else if (cmd_take) begin
        open_q    <= 1'b1;
        elapsed_q <= SPAN_W'(1);
        span_q    <= span;
      end else if (open_q) begin
        open_q    <= (elapsed_q < span_q);
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // the first idle cycle of a phase that no abort cut short; a start in that cycle may change
  // the watched column
  logic busy_q;
  logic phase_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_o;
    end
  end

  assign phase_end = busy_q && !busy_o && !aborted_q && !start_i;

  logic rows_copied;

  always_comb begin
    rows_copied = 1'b1;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if ((ACTIVE_W'(r) < active_o) && (column[r] != before_q[comp_q[r]])) begin
        rows_copied = 1'b0;
      end
    end
  end

  // what an abort leaves behind
  pm_t [L_MAX-1:0] metric_prev_q;
  active_t         active_prev_q;
  dec_rec_tab_t    rec_prev_q;
  logic            quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= drained && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    metric_prev_q <= u_list.metric_q;
    active_prev_q <= active_o;
    rec_prev_q    <= rec;
  end

  logic tables_still;

  assign tables_still = (u_list.metric_q == metric_prev_q) && (active_o == active_prev_q) &&
                        (rec == rec_prev_q);

  logic phase_span_ok;

  assign phase_span_ok = (busy_o == (open_q && !aborted_q)) || aborted_q;

  // inductive strengthening on the unit's phase state, the copy and the rounds
  logic round_hit;
  logic rounds_live;
  logic timer_ok;
  logic drain_ok;
  logic table_ok;

  assign round_hit = hits(round_op_q, round_stage_q, watch_kind_i, watch_stage_i);

  always_comb begin
    rounds_live = (round_next_q == '0) ||
                  ((ACTIVE_W'(round_next_q) < active_o) && (u_list.phase_q == 2'd0));
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if ((ACTIVE_W'(p) < active_o) && !(live_q[p] || round_hit)) begin
        rounds_live = 1'b0;
      end
      if ((path_t'(p) < round_next_q) && !live_q[p]) begin
        rounds_live = 1'b0;
      end
      if ((path_t'(p) < round_next_q) && round_hit && (column[p] != path_t'(p))) begin
        rounds_live = 1'b0;
      end
    end
  end

  always_comb begin
    logic [SPAN_W-1:0] steps_begin;
    steps_begin = SPAN_W'(RES_LAT + 1);
    unique case (u_list.phase_q)
      2'd0: timer_ok = !open_q;
      2'd1: timer_ok = open_q && (u_list.step_q == '0) &&
                       (SPAN_W'(u_list.wait_q) < SPAN_W'(RES_LAT)) &&
                       (elapsed_q == SPAN_W'(RES_LAT) - SPAN_W'(u_list.wait_q));
      2'd2: timer_ok = open_q && (u_list.steps_q != '0) &&
                       (SPAN_W'(u_list.step_q) < SPAN_W'(u_list.steps_q)) &&
                       (SPAN_W'(u_list.cycle_q) < SPAN_W'(CAND)) &&
                       (elapsed_q == steps_begin + SPAN_W'(CAND) * SPAN_W'(u_list.step_q) +
                                     SPAN_W'(u_list.cycle_q));
      default: timer_ok = open_q && (COPY != 0) &&
                          (SPAN_W'(u_list.step_q) == SPAN_W'(u_list.steps_q)) &&
                          (elapsed_q == steps_begin + SPAN_W'(CAND) * SPAN_W'(u_list.steps_q) +
                                        SPAN_W'(u_list.group_q));
    endcase
    timer_ok = timer_ok &&
               ((u_list.phase_q == 2'd0) ||
                ((7'(u_list.steps_q) == steps_of(u_list.op_q, u_list.stage_q)) &&
                 (u_list.op_q inside {OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC}) &&
                 (u_list.stage_q != '0) && (u_list.stage_q < stage_t'(STAGES)) &&
                 ((u_list.op_q != OP_SPC) || (u_list.stage_q >= stage_t'(2))))) &&
               (!open_q || (span_q == SPAN_W'(RES_LAT) +
                                      SPAN_W'(CAND) * SPAN_W'(u_list.steps_q) + SPAN_W'(COPY)));
    drain_ok = u_list.ignore_q && (drain_q != '0) && (drain_q <= 4'(CAND)) &&
               ((u_list.phase_q == 2'd0) ||
                ((u_list.phase_q == 2'd2) && (4'(u_list.cycle_q) >= drain_q) &&
                 (4'(u_list.cycle_q) < 4'(CAND))));
  end

  // from the command to the end of the copy: the composed origins agree, the history bits
  // moved from the table's, and the watched column is the one of the phase's start, copied
  // once the copy has passed its group
  always_comb begin
    logic copied;
    copied   = (u_list.phase_q == 2'd3) &&
               ((32'(watch_stage_i) % GROUPS) < 32'(u_list.group_q));
    table_ok = (active_before_q <= active_o);
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (ACTIVE_W'(r) < active_o) begin
        if ((u_list.origin_q[r] != comp_q[r]) || (ACTIVE_W'(comp_q[r]) >= active_before_q) ||
            (history_q[r] != history_before_q[comp_q[r]]) ||
            (column[r] != (copied ? before_q[comp_q[r]] : before_q[r]))) begin
          table_ok = 1'b0;
        end
      end else if (column[r] != before_q[r]) begin
        table_ok = 1'b0;
      end
      if ((history_before_q[r] && !written_q[before_q[r]]) ||
          ((ACTIVE_W'(r) >= active_before_q) && history_before_q[r])) begin
        table_ok = 1'b0;
      end
    end
  end

  // rows and slots past the active paths hold no history and no write of this attempt
  logic idle_ok;

  always_comb begin
    idle_ok = 1'b1;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if ((ACTIVE_W'(r) >= active_o) && (history_q[r] || written_q[r])) begin
        idle_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // the sequencer's side of the contract, and the survivors as the sorter's proof gives them
  start_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !start_i || (!busy_o && !set_valid_i && !cmd_valid_i && !res_valid_i));
  set_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !set_valid_i || (job_q && !busy_o && !cmd_valid_i && (set_path_i == round_next_q) &&
                     (set_stage_i != '0) && (set_stage_i <= stage_t'(STAGES)) &&
                     (ACTIVE_W'(set_path_i) < active_o) &&
                     ((round_next_q == '0) ||
                      ((set_op_i == round_op_q) && (set_stage_i == round_stage_q)))));
  cmd_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !cmd_valid_i || (job_q && !busy_o && (round_next_q == '0) &&
                     (cmd_op_i inside {OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC}) &&
                     (cmd_stage_i != '0) && (cmd_stage_i < stage_t'(STAGES)) &&
                     ((cmd_op_i != OP_SPC) || (cmd_stage_i >= stage_t'(2)))));
  res_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !res_valid_i || (job_q && (ACTIVE_W'(res_path_i) < active_o) &&
                     (u_list.phase_q inside {2'd0, 2'd1}) &&
                     (res_op_i inside {OP_RATE0, OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC})));
  origins_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !step_write || origins_ok);
  watch_m : assume property (@(posedge clk_i)
    watch_ok && (!started_q || start_i ||
                 ((watch_kind_i == watch_kind_q) && (watch_stage_i == watch_stage_q))));

  ptr_live_set_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(set_valid_i && !aborted_q) || set_live);
  ptr_live_rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((round_next_q == '0) && !aborted_q && !start_i) || rows_live);
  ptr_written_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(!busy_o && !aborted_q && !start_i) || rows_written);
  rows_copied_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !phase_end || rows_copied);
  abort_drain_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drained || (!busy_o && !step_write && !u_list.res_take));
  abort_still_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !quiet_q || tables_still);

  fork_copy_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    phase_end && (active_o >= active_t'(4)) && (comp_q[1] == comp_q[0]));
  copy_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (u_list.phase_q == 2'd3) && (u_list.group_q == 2'(GROUPS - 1)) && !abort_i);
  abort_copy_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i && !aborted_q && (u_list.phase_q == 2'd3));
  shared_slot_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    set_valid_i && ((live_q & ~live_d) != '0) && (active_o >= active_t'(2)));
`else
  start_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (!busy_o && !set_valid_i && !cmd_valid_i && !res_valid_i));
  set_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    set_valid_i |-> (job_q && !busy_o && !cmd_valid_i && (set_path_i == round_next_q) &&
                     (set_stage_i != '0) && (set_stage_i <= stage_t'(STAGES)) &&
                     (ACTIVE_W'(set_path_i) < active_o) &&
                     ((round_next_q == '0) ||
                      ((set_op_i == round_op_q) && (set_stage_i == round_stage_q)))));
  cmd_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> (job_q && !busy_o && (round_next_q == '0) &&
                     (cmd_op_i inside {OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC}) &&
                     (cmd_stage_i != '0) && (cmd_stage_i < stage_t'(STAGES)) &&
                     ((cmd_op_i != OP_SPC) || (cmd_stage_i >= stage_t'(2)))));
  res_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_i |-> (job_q && (ACTIVE_W'(res_path_i) < active_o) &&
                     (u_list.phase_q inside {2'd0, 2'd1}) &&
                     (res_op_i inside {OP_RATE0, OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC})));
  origins_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    step_write |-> origins_ok);
  watch_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    watch_ok && (start_i || $stable(watch_kind_i) && $stable(watch_stage_i)));

  ptr_live_set_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (set_valid_i && !aborted_q) |-> set_live);
  ptr_live_rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((round_next_q == '0) && !aborted_q && !start_i) |-> rows_live);
  ptr_written_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!busy_o && !aborted_q && !start_i) |-> rows_written);
  rows_copied_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_end |-> rows_copied);
  abort_drain_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drained |-> (!busy_o && !step_write && !u_list.res_take));
  abort_still_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_q |-> tables_still);
`endif

  phase_span_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_span_ok);
  job_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_q ? ((u_list.list_log2_q == LIST) &&
             (active_o inside {active_t'(1), active_t'(2), active_t'(4), active_t'(8),
                               active_t'(16), active_t'(32)}) &&
             (active_o <= active_t'(1 << LIST_LOG2))) :
            ((u_list.phase_q == 2'd0) && (active_o == active_t'(1)) && !open_q));
  rounds_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q || start_i || rounds_live);
  timer_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q || timer_ok);
  drain_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q ? drain_ok : !u_list.ignore_q);
  table_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q || !busy_o || table_ok);
  idle_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q || start_i || idle_ok);

endmodule

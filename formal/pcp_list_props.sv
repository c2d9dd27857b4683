// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_list_props
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  localparam int unsigned CANDS   = 2 * L_MAX,
  localparam int unsigned CAND_W  = $clog2(CANDS),
  localparam int unsigned KINDS   = 3,
  localparam int unsigned SPAN_W  = $clog2(RES_LAT + CAND_CYCLES * LRB_MAX + 2),
  localparam list_log2_t  LIST_LOG2 = list_log2_t'(2)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              start_i,
  input  logic              abort_i,
  input  logic              set_valid_i,
  input  path_t             set_path_i,
  input  op_e               set_op_i,
  input  stage_t            set_stage_i,
  input  logic              res_valid_i,
  input  path_t             res_path_i,
  input  op_e               res_op_i,
  input  pen_t              res_pen0_i,
  input  pen_t              res_pen1_i,
  input  logic              res_parity_i,
  input  lrb_t [LRB_MAX-1:0] res_lrb_i,
  input  logic              cmd_valid_i,
  input  op_e               cmd_op_i,
  input  stage_t            cmd_stage_i,
  output logic              busy_o,
  output active_t           active_o,
  output path_t             round_next_o,
  output op_e               round_op_o,
  output stage_t            round_stage_o,
  output logic              aborted_o
);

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
    .list_log2_i   (LIST_LOG2),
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

  // the kinds and stages that a step writes into the issuing path's own slot
  logic [KINDS-1:0][STAGES-1:0] set_writes;

  always_comb begin
    set_writes = '0;
    if (set_valid_i && (set_stage_i != '0)) begin
      unique case (set_op_i)
        OP_F: set_writes[0][set_stage_i-1] = 1'b1;
        OP_G: begin
          set_writes[0][set_stage_i-1] = 1'b1;
          set_writes[1][set_stage_i-1] = 1'b1;
        end
        OP_RATE1, OP_SPC: begin
          set_writes[1][set_stage_i-1] = 1'b1;
          set_writes[2][set_stage_i-1] = 1'b1;
        end
        OP_LEAF_IF: set_writes[1][0] = 1'b1;
        default: ;
      endcase
    end
  end

  function automatic path_t ptr_slot(input ptr_row_t row, input int unsigned kind,
                                     input int unsigned stage);
    unique case (kind)
      0: return row.alpha[stage];
      1: return row.bl[stage];
      default: return row.br[stage];
    endcase
  endfunction

  // live_q[p][k][s]: the slot that path p points at still holds what was written for p's
  // history at that kind and stage
  logic [L_MAX-1:0][KINDS-1:0][STAGES-1:0] live_q;
  logic [L_MAX-1:0][KINDS-1:0][STAGES-1:0] live_d;
  logic [L_MAX-1:0][CAND_W-1:0]            origin;
  logic                                    step_write;
  active_t                                 keep;

  assign origin     = u_list.origin;
  assign step_write = u_list.step_write;
  assign keep       = u_list.keep;

  always_comb begin
    live_d = live_q;
    if (step_write) begin
      for (int unsigned r = 0; r < L_MAX; r++) begin
        if (ACTIVE_W'(r) < keep) begin
          live_d[r] = live_q[origin[r][CAND_W-1:1]];
        end
      end
    end else begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        for (int unsigned s = 0; s < STAGES; s++) begin
          if (set_writes[k][s]) begin
            for (int unsigned q = 0; q < L_MAX; q++) begin
              if (path_t'(q) == set_path_i) begin
                live_d[q][k][s] = 1'b1;
              end else if (ptr_slot(ptr[q], k, s) == set_path_i) begin
                live_d[q][k][s] = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '1;
    end else if (start_i) begin
      live_q <= '1;
    end else begin
      live_q <= live_d;
    end
  end

  logic rows_live;
  logic set_live;

  always_comb begin
    rows_live = 1'b1;
    set_live  = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if ((ACTIVE_W'(p) < active_o) && (live_q[p] != '1)) begin
        rows_live = 1'b0;
      end
      if ((path_t'(p) == set_path_i) && ((live_q[p] | set_writes) != '1)) begin
        set_live = 1'b0;
      end
    end
  end

  // survivors of a step against the keys (metric, index) of the valid candidates
  pm_t [CANDS-1:0]  cand_metric;
  logic [CANDS-1:0] cand_valid;
  pm_t [L_MAX-1:0]  surv_metric;
  logic             survivors_ok;
  logic [CANDS-1:0] cand_expected;
  active_t          keep_expected;

  assign cand_metric = u_list.cand_metric;
  assign cand_valid  = u_list.cand_valid;
  assign surv_metric = u_list.surv_metric;

  function automatic logic key_less(input pm_t metric_a, input int unsigned index_a,
                                    input pm_t metric_b, input int unsigned index_b);
    return (metric_a < metric_b) || ((metric_a == metric_b) && (index_a < index_b));
  endfunction

  always_comb begin
    logic [CANDS-1:0]  chosen;
    logic [CAND_W-1:0] last;
    cand_expected = '0;
    for (int unsigned c = 0; c < CANDS; c++) begin
      cand_expected[c] = ACTIVE_W'(c / 2) < active_o;
    end
    keep_expected = ((active_o << 1) < (ACTIVE_W'(1) << LIST_LOG2)) ? active_o << 1 :
                    ACTIVE_W'(1) << LIST_LOG2;

    survivors_ok = (cand_valid == cand_expected) && (keep == keep_expected);
    chosen       = '0;
    last         = origin[0];
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if (ACTIVE_W'(r) < keep) begin
        chosen[origin[r]] = 1'b1;
        last              = origin[r];
        if (!cand_valid[origin[r]] || (surv_metric[r] != cand_metric[origin[r]])) begin
          survivors_ok = 1'b0;
        end
        if ((r > 0) && !key_less(cand_metric[origin[r-1]], origin[r-1],
                                 cand_metric[origin[r]], origin[r])) begin
          survivors_ok = 1'b0;
        end
      end
    end
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (cand_valid[c] && !chosen[c] && !key_less(cand_metric[last], last, cand_metric[c], c))
      begin
        survivors_ok = 1'b0;
      end
    end
  end

  // survivors take the pointer row of the path they came from
  ptr_tab_t                     ptr_before_q;
  logic [L_MAX-1:0][CAND_W-1:0] origin_q;
  active_t                      keep_q;
  logic                         written_q;
  logic                         rows_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else begin
      written_q <= step_write && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ptr_before_q <= ptr;
    origin_q     <= origin;
    keep_q       <= keep;
  end

  always_comb begin
    rows_moved = 1'b1;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      if ((ACTIVE_W'(r) < keep_q) && (ptr[r] != ptr_before_q[origin_q[r][CAND_W-1:1]])) begin
        rows_moved = 1'b0;
      end
    end
  end

  // a step points the stages it writes at the issuing path's own slot
  logic [KINDS-1:0][STAGES-1:0] set_writes_q;
  path_t                        set_path_q;
  logic                         set_seen_q;
  logic                         set_pointed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_seen_q <= 1'b0;
    end else begin
      set_seen_q <= set_valid_i && !start_i && !step_write;
    end
  end

  always_ff @(posedge clk_i) begin
    set_writes_q <= set_writes;
    set_path_q   <= set_path_i;
  end

  always_comb begin
    set_pointed = 1'b1;
    for (int unsigned k = 0; k < KINDS; k++) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        if (set_writes_q[k][s] && (ptr_slot(ptr[set_path_q], k, s) != set_path_q)) begin
          set_pointed = 1'b0;
        end
      end
    end
  end

  // a list phase is busy for RES_LAT plus CAND_CYCLES a candidate step from the cycle after
  // its command
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] elapsed_q;
  logic [SPAN_W-1:0] span_q;
  logic              open_q;
  logic              cmd_take;

  // candidate steps of a list phase, at list size 4
  function automatic logic [3:0] steps_of(input op_e op, input stage_t stage);
    logic [3:0] list_size;
    logic [3:0] node_size;
    list_size = 4'd1 << LIST_LOG2;
    node_size = (stage > stage_t'(3)) ? 4'd8 : 4'd1 << stage;
    unique case (op)
      OP_RATE1: return (list_size - 4'd1 < node_size) ? list_size - 4'd1 : node_size;
      OP_SPC:   return ((list_size < node_size) ? list_size : node_size) - 4'd1;
      default:  return 4'd1;
    endcase
  endfunction

  always_comb begin
    logic [3:0] steps;
    steps = steps_of(cmd_op_i, cmd_stage_i);
    span = SPAN_W'(RES_LAT) + SPAN_W'(CAND_CYCLES) * SPAN_W'(steps);
  end

  // abort: seen since the last start, and the cycles since it
  logic       aborted_q;
  logic [2:0] drain_q;
  logic       drained;

  assign cmd_take = cmd_valid_i && !abort_i && !aborted_q;

  assign drained   = aborted_q && (drain_q >= 3'(CAND_CYCLES));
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
        drain_q   <= 3'd1;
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

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // the sequencer's side of the contract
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
    !res_valid_i || (job_q && (ACTIVE_W'(res_path_i) < active_o) && (u_list.phase_q != 2'd2) &&
                     (res_op_i inside {OP_RATE0, OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC})));

  survivors_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !step_write || survivors_ok);
  rows_moved_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !written_q || rows_moved);
  ptr_live_set_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !set_valid_i || set_live);
  ptr_point_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !set_seen_q || set_pointed);
  ptr_live_rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (round_next_q != '0) || rows_live);
  phase_span_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_span_ok);
  abort_drain_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drained || (!busy_o && !step_write && !u_list.res_take));
  abort_still_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !quiet_q || tables_still);

  four_paths_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    step_write && (keep == active_t'(4)) && (active_o == active_t'(4)));
  spc_steps_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    step_write && (u_list.op_q == OP_SPC) && (u_list.step_q == 2'(2)) && (active_o == active_t'(4)));
  abort_step_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i && (u_list.phase_q == 2'd2) && (u_list.cycle_q == 2'd1));
  shared_slot_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    set_valid_i && ((live_q & ~live_d) != '0) && (active_o == active_t'(2)));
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
    res_valid_i |-> (job_q && (ACTIVE_W'(res_path_i) < active_o) && (u_list.phase_q != 2'd2) &&
                     (res_op_i inside {OP_RATE0, OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC})));

  survivors_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_write |-> survivors_ok);
  rows_moved_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    written_q |-> rows_moved);
  ptr_live_set_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_valid_i |-> set_live);
  ptr_point_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_seen_q |-> set_pointed);
  ptr_live_rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (round_next_q == '0) |-> rows_live);
  phase_span_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_span_ok);
  abort_drain_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drained |-> (!busy_o && !step_write && !u_list.res_take));
  abort_still_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_q |-> tables_still);
`endif

  // inductive strengthening on the unit's phase state and the rounds
  logic [KINDS-1:0][STAGES-1:0] round_writes;
  logic                         rounds_live;
  logic                         timer_ok;
  logic                         drain_ok;

  always_comb begin
    round_writes = '0;
    if (round_stage_q != '0) begin
      unique case (round_op_q)
        OP_F: round_writes[0][round_stage_q-1] = 1'b1;
        OP_G: begin
          round_writes[0][round_stage_q-1] = 1'b1;
          round_writes[1][round_stage_q-1] = 1'b1;
        end
        OP_RATE1, OP_SPC: begin
          round_writes[1][round_stage_q-1] = 1'b1;
          round_writes[2][round_stage_q-1] = 1'b1;
        end
        OP_LEAF_IF: round_writes[1][0] = 1'b1;
        default: ;
      endcase
    end

    rounds_live = (round_next_q == '0) ||
                  ((ACTIVE_W'(round_next_q) < active_o) && (u_list.phase_q == 2'd0));
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if ((ACTIVE_W'(p) < active_o) && ((live_q[p] | round_writes) != '1)) begin
        rounds_live = 1'b0;
      end
      if ((path_t'(p) < round_next_q) && (live_q[p] != '1)) begin
        rounds_live = 1'b0;
      end
      for (int unsigned k = 0; k < KINDS; k++) begin
        for (int unsigned s = 0; s < STAGES; s++) begin
          if ((path_t'(p) < round_next_q) && round_writes[k][s] &&
              (ptr_slot(ptr[p], k, s) != path_t'(p))) begin
            rounds_live = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    unique case (u_list.phase_q)
      2'd0: timer_ok = !open_q;
      2'd1: timer_ok = open_q && (u_list.step_q == '0) &&
                       (SPAN_W'(u_list.wait_q) < SPAN_W'(RES_LAT)) && (elapsed_q == SPAN_W'(RES_LAT) - SPAN_W'(u_list.wait_q));
      2'd2: timer_ok = open_q && (u_list.steps_q != '0) &&
                       (SPAN_W'(u_list.step_q) < SPAN_W'(u_list.steps_q)) &&
                       (elapsed_q == SPAN_W'(RES_LAT + 1) +
                                     SPAN_W'(CAND_CYCLES) * SPAN_W'(u_list.step_q) +
                                     SPAN_W'(u_list.cycle_q));
      default: timer_ok = 1'b0;
    endcase
    timer_ok = timer_ok &&
               ((u_list.phase_q == 2'd0) ||
                ((4'(u_list.steps_q) == steps_of(u_list.op_q, u_list.stage_q)) &&
                 (u_list.op_q inside {OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC}) &&
                 (u_list.stage_q != '0) && (u_list.stage_q < stage_t'(STAGES)) &&
                 ((u_list.op_q != OP_SPC) || (u_list.stage_q >= stage_t'(2))))) &&
               (!open_q || span_q == SPAN_W'(RES_LAT) +
                                      SPAN_W'(CAND_CYCLES) * SPAN_W'(u_list.steps_q));
    drain_ok = u_list.ignore_q && (drain_q != '0) && (drain_q <= 3'(CAND_CYCLES)) &&
               ((u_list.phase_q == 2'd0) ||
                ((u_list.phase_q == 2'd2) && (3'(u_list.cycle_q) >= drain_q)));
  end

  // comparisons between valid candidates, the only ones that the ranking uses
  logic beaten_ok;

  always_comb begin
    beaten_ok = 1'b1;
    for (int unsigned c = 0; c < CANDS; c++) begin
      for (int unsigned d = 0; d < CANDS; d++) begin
        if (cand_valid[c] &&
            (u_list.u_prune.beaten_q[c][d] != u_list.u_prune.beaten_d[c][d])) begin
          beaten_ok = 1'b0;
        end
      end
    end
  end

  job_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_q ? ((u_list.list_log2_q == LIST_LOG2) &&
             (active_o inside {active_t'(1), active_t'(2), active_t'(4)})) :
            ((u_list.phase_q == 2'd0) && (active_o == active_t'(1)) && !open_q));
  rounds_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rounds_live);
  timer_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q || timer_ok);
  drain_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q ? drain_ok : !u_list.ignore_q);
  prune_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((u_list.phase_q == 2'd2) && (u_list.cycle_q >= 2'd2)) ||
    (beaten_ok &&
     ((u_list.cycle_q != 2'd3) || ((origin == u_list.u_prune.origin_d) &&
                                   (surv_metric == u_list.u_prune.metric_d)))));
  cand_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((u_list.phase_q == 2'd2) && (u_list.cycle_q != '0)) || (cand_valid == cand_expected));

  // leaf-slot operands of the candidates, selected a cycle ahead of the load
  logic slot_select_ok;

  always_comb begin
    slot_select_ok = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if ((u_list.slot_mag_t_q[p] != u_list.lrb_q[u_list.lrb_slot_q[p]][u_list.position].mag) ||
          (u_list.slot_mag_0_q[p] != u_list.lrb_q[u_list.lrb_slot_q[p]][0].mag) ||
          (u_list.slot_parity_q[p] != u_list.parity_q[u_list.lrb_slot_q[p]])) begin
        slot_select_ok = 1'b0;
      end
    end
  end

  slot_select_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_list.phase_q == 2'd0) || slot_select_ok);

endmodule

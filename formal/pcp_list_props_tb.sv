module pcp_list_props_tb;
  import pcp_pkg::*;
  import pcp_core_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic               clk;
  logic               rst_ni;
  logic               start;
  logic               abort;
  logic               set_valid;
  path_t              set_path;
  op_e                set_op;
  stage_t             set_stage;
  logic               res_valid;
  path_t              res_path;
  op_e                res_op;
  pen_t               res_pen0;
  pen_t               res_pen1;
  logic               res_parity;
  lrb_t [LRB_MAX-1:0] res_lrb;
  logic               cmd_valid;
  op_e                cmd_op;
  stage_t             cmd_stage;
  logic [1:0]         watch_kind;
  stage_t             watch_stage;
  logic               busy;
  active_t            active;
  path_t              round_next;
  op_e                round_op;
  stage_t             round_stage;
  logic               aborted;

  pcp_list_props u_props (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .start_i       (start),
    .abort_i       (abort),
    .set_valid_i   (set_valid),
    .set_path_i    (set_path),
    .set_op_i      (set_op),
    .set_stage_i   (set_stage),
    .res_valid_i   (res_valid),
    .res_path_i    (res_path),
    .res_op_i      (res_op),
    .res_pen0_i    (res_pen0),
    .res_pen1_i    (res_pen1),
    .res_parity_i  (res_parity),
    .res_lrb_i     (res_lrb),
    .cmd_valid_i   (cmd_valid),
    .cmd_op_i      (cmd_op),
    .cmd_stage_i   (cmd_stage),
    .watch_kind_i  (watch_kind),
    .watch_stage_i (watch_stage),
    .busy_o        (busy),
    .active_o      (active),
    .round_next_o  (round_next),
    .round_op_o    (round_op),
    .round_stage_o (round_stage),
    .aborted_o     (aborted)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  localparam op_e SET_OPS [7] = '{OP_F, OP_G, OP_RATE1, OP_SPC, OP_REP, OP_LEAF_IF, OP_RATE0};
  localparam op_e CMD_OPS [4] = '{OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC};

  int unsigned steps;
  int unsigned full_steps;
  int unsigned spc_steps;
  int unsigned step_aborts;
  int unsigned copy_aborts;
  int unsigned copies;
  int unsigned shared_writes;
  int unsigned phases;

  // a sequencer that issues rounds of steps, list phases and node results, with aborts and
  // new jobs at random
  initial begin
    logic job;
    logic armed;
    int   pending;

    rst_ni     = 1'b0;
    start      = 1'b0;
    abort      = 1'b0;
    set_valid  = 1'b0;
    set_path   = '0;
    set_op     = OP_F;
    set_stage  = '0;
    res_valid  = 1'b0;
    res_path   = '0;
    res_op     = OP_REP;
    res_pen0   = '0;
    res_pen1   = '0;
    res_parity = 1'b0;
    res_lrb    = '0;
    cmd_valid  = 1'b0;
    cmd_op     = OP_REP;
    cmd_stage  = '0;
    watch_kind  = '0;
    watch_stage = '0;
    job        = 1'b0;
    armed      = 1'b0;
    pending    = 0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic in_step;
      logic in_copy;

      start     = 1'b0;
      set_valid = 1'b0;
      cmd_valid = 1'b0;
      res_valid = 1'b0;
      in_step   = (u_props.u_list.phase_q == 2'd2);
      in_copy   = (u_props.u_list.phase_q == 2'd3);

      rst_ni = ($urandom_range(0, 19999) != 0);
      if (!rst_ni) begin
        job     = 1'b0;
        armed   = 1'b0;
        pending = 0;
      end

      if (!rst_ni) begin
      end else if (!busy && (pending == 0) &&
                   (!job || ($urandom_range(0, aborted ? 19 : 999) == 0))) begin
        start = 1'b1;
        job   = 1'b1;
        armed = 1'b0;
        // a new pointer column is followed from each start
        watch_kind  = 2'($urandom_range(0, 2));
        watch_stage = stage_t'($urandom_range(0, STAGES - 1));
      end else if (job && !busy && (round_next != '0)) begin
        set_valid = ($urandom_range(0, 99) < 80);
        set_path  = round_next;
        set_op    = round_op;
        set_stage = round_stage;
      end else if (job && !busy && ($urandom_range(0, 99) < 25)) begin
        set_valid = 1'b1;
        set_path  = '0;
        set_op    = SET_OPS[$urandom_range(0, 6)];
        set_stage = stage_t'($urandom_range(1, STAGES));
      end else if (job && !busy && armed && (pending < RES_LAT) &&
                   ($urandom_range(0, 99) < 50)) begin
        cmd_valid = 1'b1;
        armed     = 1'b0;
      end else if (job && !busy && !armed && (pending == 0) && ($urandom_range(0, 99) < 25)) begin
        armed     = 1'b1;
        cmd_op    = CMD_OPS[$urandom_range(0, 3)];
        cmd_stage = stage_t'($urandom_range((cmd_op == OP_SPC) ? 2 : 1, STAGES - 1));
        pending   = int'(active);
      end

      // the node results of a list phase arrive from before its command to the end of its wait,
      // as they follow each path's node step, and rate-0 results come at other times
      if (rst_ni && job && !start && !in_step && !in_copy && (pending != 0) && !cmd_valid) begin
        pending   -= 1;
        res_valid  = 1'b1;
        res_path   = path_t'(pending);
        res_op     = cmd_op;
      end else if (rst_ni && job && !start && !busy &&
                   ($urandom_range(0, 99) < 10)) begin
        res_valid  = 1'b1;
        res_path   = path_t'($urandom_range(0, int'(active) - 1));
        res_op     = OP_RATE0;
      end
      if (res_valid) begin
        res_pen0   = pen_t'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 40));
        res_pen1   = pen_t'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 40));
        res_parity = $urandom_range(0, 1);
        for (int t = 0; t < LRB_MAX; t++) begin
          res_lrb[t].pos = LPOS_W'($urandom);
          res_lrb[t].mag = LMAG_W'($urandom_range(0, 3) == 0 ? 0 : $urandom);
        end
      end

      abort = ($urandom_range(0, 999) < (in_copy ? 60 : 2));
      #1;

      if (rst_ni) begin
        steps         += int'(u_props.step_write);
        full_steps    += int'(u_props.step_write && (u_props.keep == active_t'(L_MAX)) &&
                              (active == active_t'(L_MAX)));
        spc_steps     += int'(u_props.step_write && (u_props.u_list.op_q == OP_SPC) &&
                              (u_props.u_list.step_q > 5'd2));
        step_aborts   += int'(abort && in_step && !aborted);
        copy_aborts   += int'(abort && in_copy && !aborted);
        copies        += int'(u_props.phase_end && (u_props.u_list.phase_q == 2'd0) &&
                              (u_props.u_list.list_log2_q > list_log2_t'(LIST_SHORT_LOG2)));
        phases        += int'(cmd_valid && !abort && !aborted);
        shared_writes += int'(set_valid && ((u_props.live_q & ~u_props.live_d) != '0));
      end
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (full_steps < 100 || spc_steps < 20 || step_aborts < 20 || copy_aborts < 10 || copies < 50 ||
        shared_writes < 100) begin
      $error("list stimulus too weak: %0d steps at 32 paths, %0d later SPC steps, %0d aborts in a step, %0d in a copy, %0d copies, %0d writes that retire a shared slot",
             full_steps, spc_steps, step_aborts, copy_aborts, copies, shared_writes);
    end
    $display("list: %0d list phases, %0d candidate steps (%0d at 32 paths), %0d copies, %0d aborts in a step, %0d in a copy, %0d writes that retire a shared slot",
             phases, steps, full_steps, copies, step_aborts, copy_aborts, shared_writes);
    $finish;
  end

endmodule

// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_node_rec_props
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  beat_ctl_t beat_i,
  input  llr_vec_t  opnd_a_i,
  input  llr_vec_t  opnd_b_i,
  output rep_tab_t  sign_o,
  output spc_tab_t  flip_o
);

  // cycles from a beat's c3 to the first cycle that shows its record
  localparam int unsigned REC_LAT = 5;
  localparam int unsigned LL = LANES_LOG2;
  localparam int unsigned GROUPS_MAX = LANES;
  localparam int unsigned REF_W = ALPHA_W + LL + 2;

  typedef struct packed {
    logic                    valid;
    op_e                     op;
    logic                    pack;
    logic                    single;
    logic                    last;
    path_t                   path;
    path_t                   span;
    logic [GROUPS_MAX-1:0]   sign;
    logic [GROUPS_MAX-1:0]   odd;
    logic [GROUPS_MAX-1:0][IDX_W-1:0] idx;
  } hist_t;

  pcp_node_rep u_rep (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .sign_o    (sign_o)
  );

  pcp_node_spc u_spc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .flip_o    (flip_o)
  );

  // reference reductions of one beat, each group over its own pair of half segments; a beat of
  // one frame that fits a word pair is group 0 with segments of 2^(stage - 1) lanes
  hist_t entry;

  always_comb begin
    int unsigned seg;
    entry        = '0;
    entry.valid  = beat_i.valid;
    entry.op     = beat_i.op;
    entry.pack   = beat_i.pack;
    entry.single = !beat_i.pack && beat_i.first && beat_i.last && beat_i.stage <= stage_t'(LL + 1);
    entry.last   = beat_i.last;
    entry.path   = beat_i.path;
    entry.span   = beat_i.span;
    seg          = (beat_i.stage == '0) ? 1 : (1 << (beat_i.stage - 1'b1));
    for (int unsigned k = 0; k < GROUPS_MAX; k++) begin
      logic signed [REF_W-1:0] sum;
      logic [ALPHA_W-1:0]      best_mag;
      logic [IDX_W-1:0]        best_idx;
      logic                    parity;
      sum      = '0;
      parity   = 1'b0;
      best_mag = '1;
      best_idx = '0;
      if (k * seg < LANES) begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned i = 0; i < LANES; i++) begin
            if (i < seg) begin
              llr_t               value;
              logic [ALPHA_W-1:0] mag;
              logic [IDX_W-1:0]   idx;
              value  = (h == 0) ? opnd_a_i[k*seg+i] : opnd_b_i[k*seg+i];
              mag    = value[ALPHA_W-1] ? ALPHA_W'(-value) : ALPHA_W'(value);
              idx    = IDX_W'(h * seg + i);
              sum    = sum + REF_W'(value);
              parity = parity ^ value[ALPHA_W-1];
              if (mag < best_mag || (h == 0 && i == 0)) begin
                best_mag = mag;
                best_idx = idx;
              end
            end
          end
        end
      end
      entry.sign[k] = sum[REF_W-1];
      entry.odd[k]  = parity;
      entry.idx[k]  = best_idx;
    end
  end

  hist_t    hist_q [REC_LAT];
  rep_tab_t sign_q;
  spc_tab_t flip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < REC_LAT; t++) begin
        hist_q[t] <= '0;
      end
    end else begin
      hist_q[0] <= entry;
      for (int unsigned t = 1; t < REC_LAT; t++) begin
        hist_q[t] <= hist_q[t-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sign_q <= sign_o;
    flip_q <= flip_o;
  end

  // slots named by the beat whose record shows now, and the expected value of each
  hist_t          done;
  logic [L_MAX-1:0] rep_named;
  logic [L_MAX-1:0] spc_named;
  logic [L_MAX-1:0] rep_checked;
  logic [L_MAX-1:0] spc_checked;
  rep_tab_t       rep_expect;
  spc_tab_t       spc_expect;

  assign done = hist_q[REC_LAT-1];

  always_comb begin
    rep_named   = '0;
    spc_named   = '0;
    rep_checked = '0;
    spc_checked = '0;
    rep_expect  = '0;
    spc_expect  = '0;
    for (int unsigned s = 0; s < L_MAX; s++) begin
      logic                  in_beat;
      logic [PATH_W:0]       group;
      group   = (PATH_W + 1)'(s) - (PATH_W + 1)'(done.path);
      in_beat = done.pack ? ((PATH_W + 1)'(s) >= (PATH_W + 1)'(done.path)
                             && group <= (PATH_W + 1)'(done.span))
                          : (done.last && path_t'(s) == done.path);
      rep_named[s] = done.valid && done.op == OP_REP && in_beat;
      spc_named[s] = done.valid && done.op == OP_SPC && in_beat;
      if (done.pack || done.single) begin
        rep_checked[s]    = rep_named[s];
        spc_checked[s]    = spc_named[s];
        rep_expect[s]     = done.sign[group];
        spc_expect[s].odd = done.odd[group];
        spc_expect[s].idx = done.idx[group];
      end
    end
  end

  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // a packed beat as the sequencer issues it, a beat of one frame otherwise, operands that the
  // array can produce
  logic beat_legal;

  always_comb begin
    int unsigned groups;
    groups     = (beat_i.stage == '0 || beat_i.stage > stage_t'(LL)) ? 1 :
                 (1 << (LL + 1 - 32'(beat_i.stage)));
    beat_legal = 1'b1;
    if (beat_i.valid) begin
      beat_legal = beat_i.stage >= stage_t'(1) && beat_i.stage <= stage_t'(N_MAX_LOG2)
                   && !(beat_i.op == OP_SPC && beat_i.stage < stage_t'(2));
      if (beat_i.pack) begin
        beat_legal = beat_legal && beat_i.stage <= stage_t'(LL) && beat_i.first && beat_i.last
                     && beat_i.word == '0 && 32'(beat_i.span) < groups
                     && (32'(beat_i.path) % groups) == 0
                     && 32'(beat_i.path) + 32'(beat_i.span) < L_MAX;
      end else if (beat_i.stage <= stage_t'(LL + 1)) begin
        beat_legal = beat_legal && beat_i.span == '0 && beat_i.word == '0 && beat_i.first
                     && beat_i.last;
      end else begin
        beat_legal = beat_legal && beat_i.span == '0
                     && 32'(beat_i.word) < (1 << (32'(beat_i.stage) - LL - 1));
      end
    end
    for (int unsigned j = 0; j < LANES; j++) begin
      if (opnd_a_i[j] == llr_t'(-128) || opnd_b_i[j] == llr_t'(-128)) begin
        beat_legal = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) init_q || !rst_ni);
`endif

  beat_m : assume property (@(posedge clk_i) disable iff (!rst_ni) beat_legal);

  logic [L_MAX-1:0] spc_changed_outside;
  logic [L_MAX-1:0] spc_wrong;

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      spc_changed_outside[s] = (flip_o[s] != flip_q[s]) && !spc_named[s];
      spc_wrong[s]           = spc_checked[s] && (flip_o[s] != spc_expect[s]);
    end
  end

  // a record changes only in the slots of the beat that completed it
  rep_own_slots_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || ((sign_o ^ sign_q) & ~rep_named) == '0);
  spc_own_slots_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || spc_changed_outside == '0);

  // and each slot of a packed beat takes its own frame's reduction; the proof of slots leaves
  // the values to the bounded task, whose solver time grows fast with depth
`ifndef NODE_REC_SLOTS
  rep_by_group_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((sign_o ^ rep_expect) & rep_checked) == '0);
  spc_by_group_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    spc_wrong == '0);
`endif

  packed_rep_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done.valid && done.pack && done.op == OP_REP && done.span == path_t'(LANES - 1));
  packed_spc_mixed_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done.valid && done.pack && done.op == OP_SPC && done.span != '0
    && done.odd[0] != done.odd[1]);
  packed_spc_high_slot_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done.valid && done.pack && done.op == OP_SPC && 32'(done.path) + 32'(done.span) == L_MAX - 1);

endmodule

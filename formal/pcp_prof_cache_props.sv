// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_prof_cache_props
  import pcp_pkg::*;
#(
  localparam int unsigned WEIGHT_W = N_MAX_LOG2 + 1,
  localparam int unsigned PIN_W    = JOB_ID_W + 2
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [15:0]                           key_id_i,
  input  logic [3:0]                            key_n_log2_i,
  input  logic                                  pin_i,
  input  logic                                  take_i,
  input  logic                                  compile_start_i,
  input  logic                                  commit_i,
  input  logic [PROF_SLOTS-1:0][1:0]            commit_order_i,
  input  logic [2:0]                            commit_count_i,
  input  logic [WEIGHT_W-1:0]                   commit_weight_i,
  input  logic                                  release_i,
  input  logic                                  retire_i,
  input  logic [PROF_SLOTS-1:0]                 retire_slots_i,
  input  logic                                  flush_i,
  output logic                                  hit_o,
  output logic [PROF_SLOTS-1:0]                 hit_slots_o,
  output logic                                  victim_valid_o,
  output logic                                  compiling_o,
  output logic [PROF_SLOTS-1:0]                 taken_o,
  output logic [PROF_SLOTS-1:0][PIN_W-1:0]      job_pins_o
);

  logic [PROF_SLOTS-1:0][1:0] hit_order;
  logic [2:0]                 hit_count;
  logic [WEIGHT_W-1:0]        hit_weight;
  logic [1:0]                 victim;
  logic [PROF_SLOTS-1:0]      taken_q;

  // pins and slot sets are wired as the profile stage wires them
  pcp_prof_cache u_cache (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .key_id_i        (key_id_i),
    .key_n_log2_i    (key_n_log2_i),
    .hit_o           (hit_o),
    .hit_slots_o     (hit_slots_o),
    .hit_order_o     (hit_order),
    .hit_count_o     (hit_count),
    .hit_weight_o    (hit_weight),
    .pin_i           (pin_i),
    .pin_slots_i     (hit_slots_o),
    .victim_valid_o  (victim_valid_o),
    .victim_o        (victim),
    .take_i          (take_i),
    .compile_start_i (compile_start_i),
    .commit_i        (commit_i),
    .commit_slots_i  (taken_q),
    .commit_order_i  (commit_order_i),
    .commit_count_i  (commit_count_i),
    .commit_weight_i (commit_weight_i),
    .release_i       (release_i),
    .release_slots_i (taken_q),
    .retire_i        (retire_i),
    .retire_slots_i  (retire_slots_i),
    .flush_i         (flush_i)
  );

  // the profile reference is not checked here
  logic unused_hit;

  assign unused_hit = ^{hit_order, hit_count, hit_weight};

  logic [PROF_SLOTS-1:0] take_slot;

  assign take_slot = take_i ? (PROF_SLOTS'(1) << victim) : '0;

  // the compile in progress: the slots it took and whether a later flush met it
  logic compiling_q;
  logic flushed_q;
  logic clean_commit;

  assign clean_commit = commit_i && !flushed_q && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compiling_q <= 1'b0;
      flushed_q   <= 1'b0;
      taken_q     <= '0;
    end else if (compile_start_i) begin
      compiling_q <= 1'b1;
      flushed_q   <= 1'b0;
      taken_q     <= '0;
    end else begin
      if (commit_i || release_i) begin
        compiling_q <= 1'b0;
      end
      flushed_q <= flushed_q || flush_i;
      taken_q   <= taken_q | take_slot;
    end
  end

  // pins held by jobs: hits, and compiles that kept their slots
  logic [PROF_SLOTS-1:0][PIN_W-1:0] job_pins_q;
  logic [PROF_SLOTS-1:0]            job_held;
  logic [PROF_SLOTS-1:0]            pin_room;
  logic [PROF_SLOTS-1:0]            pinned;

  for (genvar s = 0; s < PROF_SLOTS; s++) begin : g_pins
    logic gain;
    logic lose;

    assign gain = (pin_i && hit_slots_o[s]) || (commit_i && !release_i && taken_q[s]);
    assign lose = retire_i && retire_slots_i[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_pins_q[s] <= '0;
      end else begin
        job_pins_q[s] <= job_pins_q[s] + PIN_W'(gain) - PIN_W'(lose);
      end
    end

    assign job_held[s] = (job_pins_q[s] != '0);
    assign pin_room[s] = (job_pins_q[s] <= PIN_W'(JOB_SLOTS));
    assign pinned[s]   = job_held[s] || (compiling_q && taken_q[s]);
  end

  // slots whose contents must not be hit: never committed, taken since, or flushed since
  logic [PROF_SLOTS-1:0] stale_q;

  // slots last committed by a compile that a flush met
  logic [PROF_SLOTS-1:0] poisoned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q    <= '1;
      poisoned_q <= '0;
    end else if (flush_i) begin
      stale_q    <= '1;
      poisoned_q <= commit_i ? (poisoned_q | taken_q) : poisoned_q;
    end else if (commit_i) begin
      stale_q    <= clean_commit ? (stale_q & ~taken_q) : stale_q;
      poisoned_q <= clean_commit ? (poisoned_q & ~taken_q) : (poisoned_q | taken_q);
    end else begin
      stale_q <= stale_q | take_slot;
    end
  end

  assign compiling_o = compiling_q;
  assign taken_o     = taken_q;
  assign job_pins_o  = job_pins_q;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);

  // the profile stage's side: one compile at a time, pins only on hits and only given back once
  pin_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !pin_i || (hit_o && !take_i && !compile_start_i && !commit_i));
  take_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !take_i || (victim_valid_o && compiling_q && !compile_start_i && !commit_i && !release_i));
  start_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !compile_start_i || (!commit_i && !release_i && !(compiling_q && (taken_q != '0))));
  commit_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !commit_i || (compiling_q && (taken_q != '0) && !hit_o));
  release_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !release_i || (compiling_q && (taken_q != '0)));
  pin_room_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    pin_room == '1);
  retire_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !retire_i || ((retire_slots_i & ~job_held) == '0));

  victim_unpinned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !victim_valid_o || !pinned[victim]);
  victim_offered_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pinned == '1) || victim_valid_o);
  victim_none_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pinned != '1) || !victim_valid_o);
  hit_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hit_o || ((hit_slots_o & stale_q) == '0));
  flush_window_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_cache.valid_q & poisoned_q) == '0);

  poisoned_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    poisoned_q != '0);
  hit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    hit_o && (hit_slots_o == 4'b0101));
  last_victim_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    victim_valid_o && (pinned == 4'b1011) && u_cache.valid_q[2]);
`else
  pin_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    pin_i |-> (hit_o && !take_i && !compile_start_i && !commit_i));
  take_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> (victim_valid_o && compiling_q && !compile_start_i && !commit_i && !release_i));
  start_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    compile_start_i |-> (!commit_i && !release_i && !(compiling_q && (taken_q != '0))));
  commit_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i |-> (compiling_q && (taken_q != '0) && !hit_o));
  release_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    release_i |-> (compiling_q && (taken_q != '0)));
  pin_room_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    pin_room == '1);
  retire_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    retire_i |-> ((retire_slots_i & ~job_held) == '0));

  victim_unpinned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    victim_valid_o |-> !pinned[victim]);
  victim_offered_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pinned != '1) |-> victim_valid_o);
  victim_none_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pinned == '1) |-> !victim_valid_o);
  hit_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hit_o |-> ((hit_slots_o & stale_q) == '0));

  // a commit that a flush met leaves its slots invalid until they are taken again
  flush_window_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (commit_i && (flushed_q || flush_i)) |=>
      ((u_cache.valid_q & $past(taken_q)) == '0) until (take_i || commit_i));
  poisoned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_cache.valid_q & poisoned_q) == '0);
`endif

endmodule

module pcp_prof_cache_props_tb;
  import pcp_pkg::*;

  localparam int unsigned WEIGHT_W = N_MAX_LOG2 + 1;
  localparam int unsigned PIN_W    = JOB_ID_W + 2;
  localparam int unsigned CYCLES   = 100000;

  typedef enum logic [1:0] {
    S_IDLE,
    S_LOOKUP,
    S_TAKE
  } stage_e;

  logic                             clk;
  logic                             rst_ni;
  logic [15:0]                      key_id;
  logic [3:0]                       key_n_log2;
  logic                             pin;
  logic                             take;
  logic                             compile_start;
  logic                             commit;
  logic [PROF_SLOTS-1:0][1:0]       commit_order;
  logic [2:0]                       commit_count;
  logic [WEIGHT_W-1:0]              commit_weight;
  logic                             release_pins;
  logic                             retire;
  logic [PROF_SLOTS-1:0]            retire_slots;
  logic                             flush;
  logic                             hit;
  logic [PROF_SLOTS-1:0]            hit_slots;
  logic                             victim_valid;
  logic                             compiling;
  logic [PROF_SLOTS-1:0]            taken;
  logic [PROF_SLOTS-1:0][PIN_W-1:0] job_pins;

  pcp_prof_cache_props u_props (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .key_id_i        (key_id),
    .key_n_log2_i    (key_n_log2),
    .pin_i           (pin),
    .take_i          (take),
    .compile_start_i (compile_start),
    .commit_i        (commit),
    .commit_order_i  (commit_order),
    .commit_count_i  (commit_count),
    .commit_weight_i (commit_weight),
    .release_i       (release_pins),
    .retire_i        (retire),
    .retire_slots_i  (retire_slots),
    .flush_i         (flush),
    .hit_o           (hit),
    .hit_slots_o     (hit_slots),
    .victim_valid_o  (victim_valid),
    .compiling_o     (compiling),
    .taken_o         (taken),
    .job_pins_o      (job_pins)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // slot sets held by jobs in flight, oldest first
  logic [PROF_SLOTS-1:0] jobs [$];

  stage_e      stage;
  logic [15:0] job_id;
  logic [3:0]  job_n_log2;
  int unsigned want_slots;
  int unsigned hits;
  int unsigned commits;
  int unsigned flushed_commits;
  int unsigned full_pins;
  logic        flush_seen;
  logic        new_job;
  logic [PROF_SLOTS-1:0] new_pins;

  task automatic clear_inputs();
    pin           = 1'b0;
    take          = 1'b0;
    compile_start = 1'b0;
    commit        = 1'b0;
    release_pins  = 1'b0;
    retire        = 1'b0;
    retire_slots  = '0;
    flush         = 1'b0;
  endtask

  // a profile stage with one compile at a time, over a few keys so that lookups hit
  initial begin
    rst_ni        = 1'b0;
    key_id        = '0;
    key_n_log2    = '0;
    commit_order  = '0;
    commit_count  = '0;
    commit_weight = '0;
    stage         = S_IDLE;
    flush_seen    = 1'b0;
    clear_inputs();
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      clear_inputs();
      new_job = 1'b0;
      flush   = ($urandom_range(0, 99) < 2);
      rst_ni  = ($urandom_range(0, 4999) != 0);
      if (stage == S_IDLE) begin
        key_id     = 16'($urandom_range(0, 3));
        key_n_log2 = 4'($urandom_range(5, 6));
      end else begin
        key_id     = job_id;
        key_n_log2 = job_n_log2;
      end
      #1;

      case (stage)
        S_IDLE: begin
          if (jobs.size() < 7 && $urandom_range(0, 99) < 40) begin
            compile_start = 1'b1;
            job_id        = 16'($urandom_range(0, 3));
            job_n_log2    = 4'($urandom_range(5, 6));
            want_slots    = $urandom_range(1, 3);
            stage         = S_LOOKUP;
          end
        end
        S_LOOKUP: begin
          if (hit) begin
            pin      = 1'b1;
            new_job  = 1'b1;
            new_pins = hit_slots;
            hits++;
            stage = S_IDLE;
          end else begin
            stage = S_TAKE;
          end
        end
        default: begin
          if ($countones(taken) < want_slots) begin
            take = victim_valid && ($urandom_range(0, 99) < 60);
          end else if ($urandom_range(0, 99) < 50) begin
            commit        = ($urandom_range(0, 9) != 0);
            release_pins  = !commit || ($urandom_range(0, 9) == 0);
            commit_order  = {2'd0, 2'd0, 2'd0, 2'($urandom)};
            commit_count  = 3'(want_slots);
            commit_weight = WEIGHT_W'($urandom);
            new_job  = commit && !release_pins;
            new_pins = taken;
            commits         += int'(commit);
            flushed_commits += int'(commit && flush_seen);
            stage = S_IDLE;
          end
        end
      endcase

      // retire the oldest job now and then, flush rarely
      if (jobs.size() != 0 && $urandom_range(0, 99) < 25) begin
        retire       = 1'b1;
        retire_slots = jobs.pop_front();
      end
      if (new_job) begin
        jobs.push_back(new_pins);
      end
      if (compile_start) begin
        flush_seen = flush;
      end else begin
        flush_seen = flush_seen || flush;
      end
      if (!rst_ni) begin
        jobs.delete();
        stage = S_IDLE;
      end

      full_pins += int'(rst_ni && !victim_valid);
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (hits < 100 || flushed_commits < 10 || full_pins < 10) begin
      $error("profile cache stimulus too weak: %0d hits, %0d flushed commits, %0d cycles pinned",
             hits, flushed_commits, full_pins);
    end
    $display("prof_cache: %0d hits, %0d commits, %0d flushed commits, %0d cycles with every slot pinned",
             hits, commits, flushed_commits, full_pins);
    $finish;
  end

endmodule

`include "pcp_assert.svh"

module pcp_prof_cache
  import pcp_pkg::*;
#(
  localparam int unsigned PIN_W    = JOB_ID_W + 1,
  localparam int unsigned WEIGHT_W = N_MAX_LOG2 + 1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // lookup, combinational
  input  logic [15:0]                key_id_i,
  input  logic [3:0]                 key_n_log2_i,
  output logic                       hit_o,
  output logic [PROF_SLOTS-1:0]      hit_slots_o,
  output logic [PROF_SLOTS-1:0][1:0] hit_order_o,
  output logic [2:0]                 hit_count_o,
  output logic [WEIGHT_W-1:0]        hit_weight_o,

  // pin a hit profile
  input  logic                       pin_i,
  input  logic [PROF_SLOTS-1:0]      pin_slots_i,

  // slot for a compile
  output logic                       victim_valid_o,
  output logic [1:0]                 victim_o,
  input  logic                       take_i,

  // compile tracking
  input  logic                       compile_start_i,
  input  logic                       commit_i,
  input  logic [PROF_SLOTS-1:0]      commit_slots_i,
  input  logic [PROF_SLOTS-1:0][1:0] commit_order_i,
  input  logic [2:0]                 commit_count_i,
  input  logic [WEIGHT_W-1:0]        commit_weight_i,

  // pins given back by a failed compile or a retiring job
  input  logic                       release_i,
  input  logic [PROF_SLOTS-1:0]      release_slots_i,
  input  logic                       retire_i,
  input  logic [PROF_SLOTS-1:0]      retire_slots_i,

  input  logic                       flush_i
);

  typedef struct packed {
    logic [15:0]                id;
    logic [3:0]                 n_log2;
    logic [PROF_SLOTS-1:0]      group;
    logic [PROF_SLOTS-1:0][1:0] order;
    logic [2:0]                 count;
    logic [WEIGHT_W-1:0]        weight;
  } tag_t;

  logic [PROF_SLOTS-1:0]            valid_q;
  logic [PROF_SLOTS-1:0]            first_q;
  tag_t [PROF_SLOTS-1:0]            tag_q;
  logic [PROF_SLOTS-1:0][PIN_W-1:0] pins_q;
  logic                             flushed_q;

  // set when slot i was used more recently than slot j
  logic [PROF_SLOTS-1:0][PROF_SLOTS-1:0] recent_q;

  // lookup
  logic [PROF_SLOTS-1:0] hit_vec;

  always_comb begin
    for (int s = 0; s < PROF_SLOTS; s++) begin
      hit_vec[s] = valid_q[s] && first_q[s] && !flush_i &&
                   (tag_q[s].id == key_id_i) && (tag_q[s].n_log2 == key_n_log2_i);
    end
  end

  always_comb begin
    hit_slots_o  = '0;
    hit_order_o  = '0;
    hit_count_o  = '0;
    hit_weight_o = '0;
    for (int s = 0; s < PROF_SLOTS; s++) begin
      if (hit_vec[s]) begin
        hit_slots_o  = hit_slots_o | tag_q[s].group;
        hit_order_o  = hit_order_o | tag_q[s].order;
        hit_count_o  = hit_count_o | tag_q[s].count;
        hit_weight_o = hit_weight_o | tag_q[s].weight;
      end
    end
  end

  assign hit_o = |hit_vec;

  // victim: free slots first, then least recently used among unpinned ones
  logic [PROF_SLOTS-1:0] unpinned;
  logic [PROF_SLOTS-1:0] candidates;
  logic [PROF_SLOTS-1:0] oldest;

  always_comb begin
    for (int s = 0; s < PROF_SLOTS; s++) begin
      unpinned[s] = (pins_q[s] == '0);
    end
    candidates = (|(unpinned & ~valid_q)) ? (unpinned & ~valid_q) : unpinned;
    for (int v = 0; v < PROF_SLOTS; v++) begin
      oldest[v] = candidates[v];
      for (int j = 0; j < PROF_SLOTS; j++) begin
        if (j != v && candidates[j] && !recent_q[j][v]) begin
          oldest[v] = 1'b0;
        end
      end
    end
    victim_o = '0;
    for (int s = PROF_SLOTS - 1; s >= 0; s--) begin
      if (oldest[s]) begin
        victim_o = 2'(s);
      end
    end
  end

  assign victim_valid_o = |candidates;

  // slots whose recency is refreshed this cycle
  logic [PROF_SLOTS-1:0] touch;
  logic [PROF_SLOTS-1:0] take_onehot;
  logic [PROF_SLOTS-1:0] invalidate;

  always_comb begin
    take_onehot = '0;
    if (take_i) begin
      take_onehot[victim_o] = 1'b1;
    end
    touch = take_onehot | (pin_i ? pin_slots_i : '0);
    invalidate = '0;
    if (take_i && valid_q[victim_o]) begin
      invalidate = tag_q[victim_o].group;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < PROF_SLOTS; i++) begin
        for (int j = 0; j < PROF_SLOTS; j++) begin
          recent_q[i][j] <= (i > j);
        end
      end
    end else if (|touch) begin
      for (int i = 0; i < PROF_SLOTS; i++) begin
        for (int j = 0; j < PROF_SLOTS; j++) begin
          if (touch[i] && !touch[j]) begin
            recent_q[i][j] <= 1'b1;
          end else if (!touch[i] && touch[j]) begin
            recent_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // pin counts
  logic [PROF_SLOTS-1:0] pin_inc;
  logic [PROF_SLOTS-1:0] pin_dec_release;
  logic [PROF_SLOTS-1:0] pin_dec_retire;

  assign pin_inc         = take_onehot | (pin_i ? pin_slots_i : '0);
  assign pin_dec_release = release_i ? release_slots_i : '0;
  assign pin_dec_retire  = retire_i ? retire_slots_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_q <= '0;
    end else begin
      for (int s = 0; s < PROF_SLOTS; s++) begin
        pins_q[s] <= pins_q[s] + PIN_W'(pin_inc[s])
                     - PIN_W'(pin_dec_release[s]) - PIN_W'(pin_dec_retire[s]);
      end
    end
  end

  // tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      first_q   <= '0;
      flushed_q <= 1'b0;
    end else begin
      // a lookup in the flush cycle already missed because of the flush, so its compile is clean
      if (compile_start_i) begin
        flushed_q <= 1'b0;
      end else if (flush_i) begin
        flushed_q <= 1'b1;
      end

      if (flush_i) begin
        valid_q <= '0;
      end else if (commit_i && !flushed_q) begin
        valid_q <= (valid_q & ~invalidate) | commit_slots_i;
      end else begin
        valid_q <= valid_q & ~invalidate;
      end

      if (commit_i) begin
        for (int s = 0; s < PROF_SLOTS; s++) begin
          if (commit_slots_i[s]) begin
            first_q[s] <= (commit_order_i[0] == 2'(s));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      for (int s = 0; s < PROF_SLOTS; s++) begin
        if (commit_slots_i[s]) begin
          tag_q[s].id     <= key_id_i;
          tag_q[s].n_log2 <= key_n_log2_i;
          tag_q[s].group  <= commit_slots_i;
          tag_q[s].order  <= commit_order_i;
          tag_q[s].count  <= commit_count_i;
          tag_q[s].weight <= commit_weight_i;
        end
      end
    end
  end

  // invariants
  logic key_unique;

  always_comb begin
    key_unique = 1'b1;
    for (int i = 0; i < PROF_SLOTS; i++) begin
      for (int j = i + 1; j < PROF_SLOTS; j++) begin
        if (valid_q[i] && first_q[i] && valid_q[j] && first_q[j] &&
            tag_q[i].id == tag_q[j].id && tag_q[i].n_log2 == tag_q[j].n_log2) begin
          key_unique = 1'b0;
        end
      end
    end
  end

  `PCP_ASSERT_ONEHOT0(hit_onehot_a, hit_vec, clk_i, rst_ni)
  `PCP_ASSERT(key_unique_a, key_unique, clk_i, rst_ni)
  `PCP_ASSERT(pin_take_apart_a, !(pin_i && take_i), clk_i, rst_ni)
  `PCP_ASSERT(take_unpinned_a, !take_i || (victim_valid_o && pins_q[victim_o] == '0), clk_i, rst_ni)
  `PCP_ASSERT(commit_hits_nothing_a, !commit_i || !hit_o, clk_i, rst_ni)
  `PCP_ASSERT(commit_pinned_a, !commit_i || ((commit_slots_i & ~unpinned) == commit_slots_i),
              clk_i, rst_ni)
  `PCP_ASSERT(release_pinned_a, !release_i || ((release_slots_i & ~unpinned) == release_slots_i),
              clk_i, rst_ni)
  `PCP_ASSERT(pin_valid_a, !pin_i || ((pin_slots_i & valid_q) == pin_slots_i), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(retire_known_a, retire_i, clk_i, rst_ni)

  for (genvar s = 0; s < PROF_SLOTS; s++) begin : g_slot_checks
    `PCP_ASSERT(pin_underflow_a,
                (PIN_W'(pin_dec_release[s]) + PIN_W'(pin_dec_retire[s])) <= pins_q[s], clk_i,
                rst_ni)
    `PCP_ASSERT(pin_overflow_a, !pin_inc[s] || pins_q[s] <= PIN_W'(JOB_SLOTS), clk_i, rst_ni)
  end

endmodule

`include "pcp_assert.svh"

module pcp_llr_rank
  import pcp_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // empty the set of a buffer that is taken for a new load
  input  logic                             clear_i,
  input  logic                             clear_buf_i,

  // one chunk of the buffer being loaded, in position order
  input  logic                             load_i,
  input  logic                             load_buf_i,
  input  logic                             chunk_valid_i,
  input  logic [N_MAX_LOG2-5:0]            chunk_idx_i,
  input  logic [BEAT_BYTES-1:0][CH_W-1:0]  chunk_llr_i,

  // transmitted positions of the load, first to end - 1
  input  logic [N_MAX_LOG2:0]              sent_first_i,
  input  logic [N_MAX_LOG2:0]              sent_end_i,

  output logic                             idle_o,
  output chase_rank_t [1:0]                rank_o
);

  localparam int unsigned CHUNK = BEAT_BYTES;
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK);
  localparam int unsigned MAG_W = CH_W - 1;
  localparam int unsigned SET = CHASE_T_MAX;

  if (CHUNK_LOG2 != 4) begin : g_chunk_check
    $error("pcp_llr_rank expects chunks of sixteen positions");
  end

  typedef struct packed {
    logic             valid;
    logic [MAG_W-1:0] mag;
    ch_pos_t          pos;
  } entry_t;

  typedef entry_t [SET-1:0] set_t;

  // Merges two sorted sets into the lowest SET entries of both, sorted. Every position of lower
  // is below every position of upper, so a tie in magnitude goes to lower and only magnitudes
  // are compared. An entry's slot is its own rank plus the number of entries of the other set
  // ahead of it, which the sorted order turns into two neighbouring compares.
  function automatic set_t merge(input set_t lower, input int unsigned lower_len, input set_t upper,
                                 input int unsigned upper_len);
    logic [SET-1:0][SET-1:0] ahead;
    set_t                    merged;
    int unsigned             skip;
    logic                    take;

    for (int unsigned j = 0; j < SET; j++) begin
      for (int unsigned i = 0; i < SET; i++) begin
        ahead[j][i] = upper[j].valid && (!lower[i].valid || (upper[j].mag < lower[i].mag));
      end
    end

    merged = '0;
    for (int unsigned k = 0; k < SET; k++) begin
      for (int unsigned i = 0; i < lower_len; i++) begin
        if (i <= k && k - i <= upper_len) begin
          skip = k - i;
          take = 1'b1;
          if (skip > 0) begin
            take &= ahead[skip-1][i];
          end
          if (skip < upper_len) begin
            take &= !ahead[skip][i];
          end
          merged[k] |= take ? lower[i] : '0;
        end
      end
      for (int unsigned j = 0; j < upper_len; j++) begin
        if (j <= k && k - j <= lower_len) begin
          skip = k - j;
          take = 1'b1;
          if (skip > 0) begin
            take &= !ahead[j][skip-1];
          end
          if (skip < lower_len) begin
            take &= ahead[j][skip];
          end
          merged[k] |= take ? upper[j] : '0;
        end
      end
    end
    return merged;
  endfunction

  function automatic logic in_order(input entry_t first, input entry_t second);
    return !second.valid ||
           (first.valid && ((first.mag < second.mag) ||
                            ((first.mag == second.mag) && (first.pos < second.pos))));
  endfunction

  // lanes of the chunk, transmitted ones only
  set_t [CHUNK-1:0] lane_set;
  logic             llr_overflow;

  always_comb begin
    llr_overflow = 1'b0;
    for (int unsigned lane = 0; lane < CHUNK; lane++) begin
      logic [N_MAX_LOG2:0] pos;
      logic [CH_W-1:0]     llr;
      pos                     = {1'b0, chunk_idx_i, CHUNK_LOG2'(lane)};
      llr                     = chunk_llr_i[lane];
      lane_set[lane]          = '0;
      lane_set[lane][0].valid = (pos >= sent_first_i) && (pos < sent_end_i);
      lane_set[lane][0].mag   = MAG_W'(llr[CH_W-1] ? -llr : llr);
      lane_set[lane][0].pos   = ch_pos_t'(lane);
      llr_overflow |= (llr == {1'b1, (CH_W - 1)'(0)});
    end
  end

  // pairs, in the loading cycle
  set_t [CHUNK/2-1:0]    pair_set;
  logic                  pair_valid_q;
  set_t [CHUNK/2-1:0]    pair_set_q;
  logic [N_MAX_LOG2-5:0] pair_chunk_q;

  always_comb begin
    for (int unsigned g = 0; g < CHUNK / 2; g++) begin
      pair_set[g] = merge(lane_set[2*g], 1, lane_set[2*g+1], 1);
    end
  end

  // quarters, then halves
  set_t [CHUNK/4-1:0]    quad_set;
  set_t [1:0]            half_set;
  logic                  half_valid_q;
  set_t [1:0]            half_set_q;
  logic [N_MAX_LOG2-5:0] half_chunk_q;

  always_comb begin
    for (int unsigned g = 0; g < CHUNK / 4; g++) begin
      quad_set[g] = merge(pair_set_q[2*g], 2, pair_set_q[2*g+1], 2);
    end
    for (int unsigned g = 0; g < 2; g++) begin
      half_set[g] = merge(quad_set[2*g], 4, quad_set[2*g+1], 4);
    end
  end

  // whole chunk, with its positions
  set_t chunk_set;
  logic chunk_set_valid_q;
  set_t chunk_set_q;

  always_comb begin
    chunk_set = merge(half_set_q[0], SET, half_set_q[1], SET);
    for (int unsigned k = 0; k < SET; k++) begin
      chunk_set[k].pos[N_MAX_LOG2-1:CHUNK_LOG2] = half_chunk_q;
    end
  end

  // the set of each buffer; the merge into it is the only loop
  set_t [1:0] held_q;
  set_t       held_next;

  assign held_next = merge(held_q[load_buf_i], SET, chunk_set_q, SET);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q      <= 1'b0;
      half_valid_q      <= 1'b0;
      chunk_set_valid_q <= 1'b0;
      held_q            <= '0;
    end else begin
      pair_valid_q      <= load_i && chunk_valid_i;
      half_valid_q      <= load_i && pair_valid_q;
      chunk_set_valid_q <= load_i && half_valid_q;
      if (clear_i) begin
        held_q[clear_buf_i] <= '0;
      end else if (load_i && chunk_set_valid_q) begin
        held_q[load_buf_i] <= held_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_valid_i) begin
      pair_set_q   <= pair_set;
      pair_chunk_q <= chunk_idx_i;
    end
    if (pair_valid_q) begin
      half_set_q   <= half_set;
      half_chunk_q <= pair_chunk_q;
    end
    if (half_valid_q) begin
      chunk_set_q <= chunk_set;
    end
  end

  assign idle_o = !pair_valid_q && !half_valid_q && !chunk_set_valid_q;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned k = 0; k < SET; k++) begin
        rank_o[b][k] = held_q[b][k].pos;
      end
    end
  end

  // checks
  logic [1:0]            held_sorted;
  logic                  held_sent;
  logic                  held_below_input;
  logic                  held_below_chunk;
  logic                  stages_below_input;
  logic                  chunk_sorted;
  logic [N_MAX_LOG2-5:0] set_chunk;

  assign set_chunk = chunk_set_q[0].pos[N_MAX_LOG2-1:CHUNK_LOG2];

  always_comb begin
    held_sorted      = '1;
    chunk_sorted     = 1'b1;
    held_sent        = 1'b1;
    held_below_input = 1'b1;
    held_below_chunk = 1'b1;
    for (int unsigned k = 0; k + 1 < SET; k++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        held_sorted[b] &= in_order(held_q[b][k], held_q[b][k+1]);
      end
      chunk_sorted &= in_order(chunk_set_q[k], chunk_set_q[k+1]);
    end
    for (int unsigned k = 0; k < SET; k++) begin
      held_sent &= !held_q[load_buf_i][k].valid ||
                   (({1'b0, held_q[load_buf_i][k].pos} >= sent_first_i) &&
                    ({1'b0, held_q[load_buf_i][k].pos} < sent_end_i));
      held_below_input &= !held_q[load_buf_i][k].valid ||
                          (held_q[load_buf_i][k].pos < {chunk_idx_i, CHUNK_LOG2'(0)});
      held_below_chunk &= !held_q[load_buf_i][k].valid ||
                          (held_q[load_buf_i][k].pos < {set_chunk, CHUNK_LOG2'(0)});
    end
  end

  assign stages_below_input = (!pair_valid_q || (pair_chunk_q < chunk_idx_i)) &&
                              (!half_valid_q || (half_chunk_q < chunk_idx_i));

  `PCP_ASSERT(held_sorted_a, held_sorted == 2'b11, clk_i, rst_ni)
  `PCP_ASSERT(chunk_sorted_a, !chunk_set_valid_q || chunk_sorted, clk_i, rst_ni)
  `PCP_ASSERT(held_sent_a, !load_i || held_sent, clk_i, rst_ni)
  `PCP_ASSERT(chunk_order_a, !(load_i && chunk_valid_i) || (held_below_input && stages_below_input),
              clk_i, rst_ni)
  `PCP_ASSERT(held_order_a, !(load_i && chunk_set_valid_q) || held_below_chunk, clk_i, rst_ni)
  `PCP_ASSERT(clear_not_loading_a, !(clear_i && load_i), clk_i, rst_ni)
  `PCP_ASSERT(llr_range_a, !chunk_valid_i || !llr_overflow, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(chunk_valid_known_a, chunk_valid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(clear_known_a, clear_i, clk_i, rst_ni)

endmodule

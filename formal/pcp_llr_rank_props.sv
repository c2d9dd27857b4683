// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_llr_rank_props
  import pcp_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       start_i,
  input  logic                       target_i,
  input  logic                       puncture_i,
  input  logic [N_MAX_LOG2:0]        e_len_i,
  input  logic [N_MAX-1:0][CH_W-1:0] frame_i,
  input  logic                       gap_i,
  input  logic                       kill_i,
  input  ch_pos_t                    watch_i,
  output logic                       done_o,
  output logic                       killed_o,
  output logic [1:0]                 loaded_o
);

  localparam int unsigned CHUNK = BEAT_BYTES;
  localparam int unsigned CHUNKS = N_MAX / CHUNK;
  localparam int unsigned CHUNK_CNT_W = $clog2(CHUNKS + 1);
  localparam int unsigned GAP_MAX = 2;

  typedef enum logic [1:0] {
    H_IDLE,
    H_CLEAR,
    H_LOAD
  } phase_e;

  // one load at a time into either buffer: clear, every chunk in order with a few idle cycles
  // between them, then the wait for the stage to drain; a load can be dropped at any cycle
  phase_e                             phase_q;
  logic                               target_q;
  logic [1:0]                         loaded_q;
  logic [1:0][N_MAX-1:0][CH_W-1:0]    frame_q;
  logic [1:0][N_MAX_LOG2:0]           first_q;
  logic [1:0][N_MAX_LOG2:0]           end_q;
  logic [CHUNK_CNT_W-1:0]             chunk_q;
  logic [1:0]                         gaps_q;
  logic [2:0]                         drain_q;
  logic                               gap;
  logic                               chunk_valid;
  logic                               done;
  logic                               killed;
  logic                               idle;
  logic [CHUNK-1:0][CH_W-1:0]         chunk_llr;
  chase_rank_t [1:0]                  rank;

  assign gap         = gap_i && (gaps_q < 2'(GAP_MAX));
  assign chunk_valid = (phase_q == H_LOAD) && (32'(chunk_q) < CHUNKS) && !gap;
  assign done        = (phase_q == H_LOAD) && (32'(chunk_q) == CHUNKS) && idle && !kill_i;
  assign killed      = (phase_q == H_LOAD) && kill_i;
  assign chunk_llr   = frame_q[target_q][32'(chunk_q)*CHUNK+:CHUNK];

  pcp_llr_rank u_rank (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (phase_q == H_CLEAR),
    .clear_buf_i   (target_q),
    .load_i        (phase_q == H_LOAD),
    .load_buf_i    (target_q),
    .chunk_valid_i (chunk_valid),
    .chunk_idx_i   ((N_MAX_LOG2 - 4)'(chunk_q)),
    .chunk_llr_i   (chunk_llr),
    .sent_first_i  (first_q[target_q]),
    .sent_end_i    (end_q[target_q]),
    .idle_o        (idle),
    .rank_o        (rank)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= H_IDLE;
      target_q <= 1'b0;
      loaded_q <= '0;
      chunk_q  <= '0;
      gaps_q   <= '0;
      drain_q  <= '0;
    end else begin
      unique case (phase_q)
        H_IDLE: begin
          if (start_i) begin
            phase_q            <= H_CLEAR;
            target_q           <= target_i;
            loaded_q[target_i] <= 1'b0;
          end
        end
        H_CLEAR: begin
          phase_q <= H_LOAD;
          chunk_q <= '0;
          gaps_q  <= '0;
          drain_q <= '0;
        end
        H_LOAD: begin
          if (killed) begin
            phase_q <= H_IDLE;
          end else if (done) begin
            phase_q            <= H_IDLE;
            loaded_q[target_q] <= 1'b1;
          end
          if (chunk_valid) begin
            chunk_q <= chunk_q + 1'b1;
          end
          if (gap) begin
            gaps_q <= gaps_q + 1'b1;
          end
          if ((32'(chunk_q) == CHUNKS) && (drain_q != '1)) begin
            drain_q <= drain_q + 1'b1;
          end
        end
        default: phase_q <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((phase_q == H_IDLE) && start_i) begin
      frame_q[target_i] <= frame_i;
      first_q[target_i] <= puncture_i ? (N_MAX_LOG2 + 1)'(N_MAX) - e_len_i : '0;
      end_q[target_i]   <= puncture_i ? (N_MAX_LOG2 + 1)'(N_MAX) : e_len_i;
    end
  end

  assign done_o   = done;
  assign killed_o = killed;
  assign loaded_o = loaded_q;

  // A set holds the T lowest (magnitude, index) of the transmitted positions of a window of the
  // frame, those below hi taking part, when its first min(T, count) slots hold positions of the
  // window in increasing key, each with its own magnitude, and every other position of the window
  // has a higher key than the last of them. The last clause also asks for all T slots to be
  // taken, which a correct set implies, so that induction needs no counting argument. Windows
  // start at a constant, so that no position is looked up.
  function automatic logic holds(input logic [N_MAX-1:0][CH_W-1:0] frame,
                                 input logic [N_MAX_LOG2:0] first, input logic [N_MAX_LOG2:0] last,
                                 input int unsigned base, input int unsigned width,
                                 input logic [N_MAX_LOG2:0] hi, input logic [CHASE_T_MAX-1:0] valid,
                                 input chase_rank_t pos,
                                 input logic [CHASE_T_MAX-1:0][CH_W-2:0] mag,
                                 input logic every, input ch_pos_t watch);
    logic                       match;
    logic [N_MAX_LOG2:0]        low;
    logic [N_MAX_LOG2:0]        high;
    logic [N_MAX_LOG2:0]        slots;
    logic [CH_W-1:0]            llr;
    logic [N_MAX_LOG2+CH_W-2:0] top;
    logic                       listed;
    logic                       here;

    low   = (first > (N_MAX_LOG2 + 1)'(base)) ? first : (N_MAX_LOG2 + 1)'(base);
    high  = (N_MAX_LOG2 + 1)'(base + width);
    high  = (last < high) ? last : high;
    high  = (hi < high) ? hi : high;
    slots = (high > low) ? high - low : '0;
    slots = (slots > (N_MAX_LOG2 + 1)'(CHASE_T_MAX)) ? (N_MAX_LOG2 + 1)'(CHASE_T_MAX) : slots;

    match = 1'b1;
    top   = '0;
    for (int unsigned k = 0; k < CHASE_T_MAX; k++) begin
      match &= (valid[k] == ((N_MAX_LOG2 + 1)'(k) < slots));
      if ((N_MAX_LOG2 + 1)'(k) < slots) begin
        match &= ({1'b0, pos[k]} >= low) && ({1'b0, pos[k]} < high);
        top = {mag[k], pos[k]};
        if ((N_MAX_LOG2 + 1)'(k + 1) < slots) begin
          match &= ({mag[k], pos[k]} < {mag[k+1], pos[k+1]});
        end
      end
    end

    for (int unsigned i = base; i < base + width; i++) begin
      if (!every && (ch_pos_t'(i) != watch)) begin
        continue;
      end
      llr    = frame[i];
      listed = 1'b0;
      for (int unsigned k = 0; k < CHASE_T_MAX; k++) begin
        here = ((N_MAX_LOG2 + 1)'(k) < slots) && (32'(pos[k]) == i);
        listed |= here;
        match &= !here || (mag[k] == (CH_W - 1)'(llr[CH_W-1] ? -llr : llr));
      end
      match &= ((N_MAX_LOG2 + 1)'(i) < low) || ((N_MAX_LOG2 + 1)'(i) >= high) || listed ||
               ((slots == (N_MAX_LOG2 + 1)'(CHASE_T_MAX)) &&
                ({(CH_W - 1)'(llr[CH_W-1] ? -llr : llr), ch_pos_t'(i)} > top));
    end
    return match;
  endfunction

  // The proof checks the windows at one free position that stays the same for the whole run, so
  // that each induction step reasons about one frame entry. Simulation checks every position.
  logic every;

`ifdef FORMAL
  ch_pos_t watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  assign every = 1'b0;

  watch_m : assume property (@(posedge clk_i) watch_i == watch_q);
`else
  assign every = 1'b1;
`endif

  // every stage of the load: the sets, the chunks they hold, and the set of every chunk merged
  logic [N_MAX-1:0][CH_W-1:0]              frame;
  logic [N_MAX_LOG2:0]                     first;
  logic [N_MAX_LOG2:0]                     last;
  logic [1:0]                              inflight;
  logic [CHUNK_CNT_W-1:0]                  merged;
  logic [CHUNK_CNT_W-1:0]                  set_chunk;
  logic [CHUNK_CNT_W-1:0]                  half_chunk;
  logic [CHUNK_CNT_W-1:0]                  pair_chunk;
  logic                                    order_right;
  logic                                    held_right;
  logic                                    set_right;
  logic [1:0]                              half_right;
  logic [CHUNK/2-1:0]                      pair_right;
  logic [1:0][CHASE_T_MAX-1:0]             held_valid;
  chase_rank_t [1:0]                       held_pos;
  logic [1:0][CHASE_T_MAX-1:0][CH_W-2:0]   held_mag;

  assign frame      = frame_q[target_q];
  assign first      = first_q[target_q];
  assign last       = end_q[target_q];
  assign inflight   = 2'(u_rank.pair_valid_q) + 2'(u_rank.half_valid_q) +
                      2'(u_rank.chunk_set_valid_q);
  assign merged     = chunk_q - CHUNK_CNT_W'(inflight);
  assign set_chunk  = merged;
  assign half_chunk = set_chunk + CHUNK_CNT_W'(u_rank.chunk_set_valid_q);
  assign pair_chunk = half_chunk + CHUNK_CNT_W'(u_rank.half_valid_q);

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned k = 0; k < CHASE_T_MAX; k++) begin
        held_valid[b][k] = u_rank.held_q[b][k].valid;
        held_pos[b][k]   = u_rank.held_q[b][k].pos;
        held_mag[b][k]   = u_rank.held_q[b][k].mag;
      end
    end
  end

  always_comb begin
    logic [CHASE_T_MAX-1:0]            valid;
    chase_rank_t                       pos;
    logic [CHASE_T_MAX-1:0][CH_W-2:0]  mag;

    order_right = (32'(inflight) <= 32'(chunk_q)) &&
                  (!u_rank.chunk_set_valid_q || (32'(u_rank.set_chunk) == 32'(set_chunk))) &&
                  (!u_rank.half_valid_q || (32'(u_rank.half_chunk_q) == 32'(half_chunk))) &&
                  (!u_rank.pair_valid_q || (32'(u_rank.pair_chunk_q) == 32'(pair_chunk)));

    held_right = holds(frame, first, last, 0, N_MAX, (N_MAX_LOG2 + 1)'(32'(merged) * CHUNK),
                       held_valid[target_q], held_pos[target_q], held_mag[target_q], every,
                       watch_i);

    // each stage against the window of each chunk it may hold
    set_right  = 1'b0;
    half_right = '0;
    pair_right = '0;
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      for (int unsigned k = 0; k < CHASE_T_MAX; k++) begin
        valid[k] = u_rank.chunk_set_q[k].valid;
        pos[k]   = u_rank.chunk_set_q[k].pos;
        mag[k]   = u_rank.chunk_set_q[k].mag;
      end
      set_right |= (32'(set_chunk) == c) &&
                   holds(frame, first, last, c * CHUNK, CHUNK, (N_MAX_LOG2 + 1)'(N_MAX), valid, pos,
                         mag, every, watch_i);

      for (int unsigned g = 0; g < 2; g++) begin
        for (int unsigned k = 0; k < CHASE_T_MAX; k++) begin
          valid[k] = u_rank.half_set_q[g][k].valid;
          pos[k]   = {u_rank.half_chunk_q, u_rank.half_set_q[g][k].pos[3:0]};
          mag[k]   = u_rank.half_set_q[g][k].mag;
        end
        half_right[g] |= (32'(half_chunk) == c) &&
                         holds(frame, first, last, c * CHUNK + g * CHUNK / 2, CHUNK / 2,
                               (N_MAX_LOG2 + 1)'(N_MAX), valid, pos, mag, every, watch_i);
      end

      for (int unsigned g = 0; g < CHUNK / 2; g++) begin
        for (int unsigned k = 0; k < CHASE_T_MAX; k++) begin
          valid[k] = u_rank.pair_set_q[g][k].valid;
          pos[k]   = {u_rank.pair_chunk_q, u_rank.pair_set_q[g][k].pos[3:0]};
          mag[k]   = u_rank.pair_set_q[g][k].mag;
        end
        pair_right[g] |= (32'(pair_chunk) == c) &&
                         holds(frame, first, last, c * CHUNK + g * 2, 2, (N_MAX_LOG2 + 1)'(N_MAX),
                               valid, pos, mag, every, watch_i);
      end
    end
  end

  // The held set is checked against the reference in the cycle after each merge into it, and
  // is otherwise checked to stay as it was, so that no check is repeated on unchanged inputs. A
  // load ends with every chunk merged, and its set then stays until the buffer is cleared.
  logic                                  merged_q;
  logic [1:0]                            stay_q;
  logic [1:0][CHASE_T_MAX-1:0]           valid_q;
  chase_rank_t [1:0]                     rank_q;
  logic [1:0][CHASE_T_MAX-1:0][CH_W-2:0] mag_q;
  logic [1:0]                            stay;
  logic [1:0]                            kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q <= 1'b0;
      stay_q   <= '0;
    end else begin
      merged_q <= (phase_q == H_LOAD) && u_rank.chunk_set_valid_q;
      for (int unsigned b = 0; b < 2; b++) begin
        stay_q[b] <= !((phase_q == H_CLEAR) && (target_q == 1'(b))) &&
                     !((phase_q == H_LOAD) && (target_q == 1'(b)) && u_rank.chunk_set_valid_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rank_q  <= rank;
    valid_q <= held_valid;
    mag_q   <= held_mag;
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      kept[b] = (rank[b] == rank_q[b]) && (held_valid[b] == valid_q[b]) &&
                (held_mag[b] == mag_q[b]);
      stay[b] = !stay_q[b] || kept[b];
    end
  end

  // frames hold what the front end writes, never -32
  function automatic logic in_range(input logic [N_MAX-1:0][CH_W-1:0] frame);
    logic fits;
    fits = 1'b1;
    for (int unsigned p = 0; p < N_MAX; p++) begin
      fits &= (frame[p] != {1'b1, (CH_W - 1)'(0)});
    end
    return fits;
  endfunction

  // a latched frame is in range, with E from 1 to N at the start or at the end of the buffer
  logic [1:0] frame_ok;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      frame_ok[b] = in_range(frame_q[b]) &&
                    (((first_q[b] == '0) && (end_q[b] != '0) && (32'(end_q[b]) <= N_MAX)) ||
                     ((32'(end_q[b]) == N_MAX) && (32'(first_q[b]) < N_MAX)));
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
`endif

  frame_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !((phase_q == H_IDLE) && start_i) ||
    (in_range(frame_i) && (e_len_i != '0) && (32'(e_len_i) <= N_MAX)));

  rank_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((phase_q == H_LOAD) && merged_q) || held_right);
  ended_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done || (32'(merged) == CHUNKS));
  stay_a : assert property (@(posedge clk_i) disable iff (!rst_ni) stay == 2'b11);
  drain_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_LOAD) || (drain_q <= 3'd3));

  // inductive strengthening: every stage holds what the reference wants of its chunk, the held
  // set that of the chunks merged so far, and a clear leaves the stage empty
  frame_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q == H_IDLE) || frame_ok[target_q]);
  order_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_LOAD) || order_right);
  pair_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_LOAD) || !u_rank.pair_valid_q || (pair_right == '1));
  half_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_LOAD) || !u_rank.half_valid_q || (half_right == '1));
  set_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_LOAD) || !u_rank.chunk_set_valid_q || set_right);
  held_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_LOAD) || held_right);
  clear_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != H_CLEAR) || (inflight == '0));
  harness_h : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q != 2'd3) && ((phase_q == H_IDLE) || !loaded_q[target_q]) &&
    (32'(chunk_q) <= CHUNKS) && (gaps_q <= 2'(GAP_MAX)) &&
    ((phase_q != H_LOAD) || (chunk_q == '0) || (32'(chunk_q) == CHUNKS) || u_rank.pair_valid_q ||
     (u_rank.half_valid_q && (gaps_q >= 2'd1)) || (u_rank.chunk_set_valid_q && (gaps_q >= 2'd2))) &&
    ((32'(chunk_q) == CHUNKS) || (drain_q == '0)) &&
    ((drain_q < 3'd1) || !u_rank.pair_valid_q) && ((drain_q < 3'd2) || !u_rank.half_valid_q) &&
    ((drain_q < 3'd3) || !u_rank.chunk_set_valid_q));

  both_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done && loaded_q[!target_q] &&
    (end_q[target_q] - first_q[target_q] == (N_MAX_LOG2 + 1)'(N_MAX)));
  short_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done && (end_q[target_q] - first_q[target_q] < (N_MAX_LOG2 + 1)'(CHASE_T_MAX)) &&
    (first_q[target_q] != '0));
  kill_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    killed && u_rank.half_valid_q && u_rank.pair_valid_q);

endmodule

`include "pcp_assert.svh"

module pcp_prof_walk
  import pcp_pkg::*;
  import pcp_prof_pkg::*;
#(
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned LEVELS     = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned LOG_W      = $clog2(N_MAX_LOG2 + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  logic                        start_i,
  input  logic                        stop_i,
  input  logic [3:0]                  n_log2_i,

  // mask words of the profile being compiled, RAM_RD_LAT cycles
  output logic                        mrd_en_o,
  output logic [WORD_IDX_W-1:0]       mrd_word_o,
  input  logic [LANES-1:0]            mrd_data_i,

  // codes of the nodes above the word level
  output logic [N_MAX_LOG2-1:0]       pos_o,
  input  logic [LEVELS:1][REC_W-1:0]  tree_code_i,

  // logical slots taken so far, and a request for the next one
  input  logic [2:0]                  slots_taken_i,
  output logic                        need_slot_o,

  // record words in profile order
  output logic                        rec_wr_en_o,
  output logic [REC_ADDR_W-1:0]       rec_wr_word_o,
  output logic [REC_WORD_W-1:0]       rec_wr_data_o,

  output logic                        done_o,
  output logic [2:0]                  slots_used_o
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_REC_WORDS);
  localparam int unsigned FILL_W = $clog2(REC_PER_WORD);

  typedef enum logic [1:0] {
    W_IDLE,
    W_WALK,
    W_FLUSH,
    W_DONE
  } walk_state_e;

  walk_state_e            state_q;
  logic [3:0]             n_log2_q;
  logic [WORD_IDX_W:0]    words_total;

  assign words_total = (n_log2_q > 4'(LANES_LOG2)) ?
                       (WORD_IDX_W + 1)'(1) << (n_log2_q - 4'(LANES_LOG2)) :
                       (WORD_IDX_W + 1)'(1);

  // mask word prefetch, in word order
  logic [WORD_IDX_W:0]    rd_next_q;
  logic [RAM_RD_LAT-1:0]  rd_pipe_q;
  logic                   fifo_in_ready;
  logic                   fifo_out_valid;
  logic                   fifo_pop;
  logic [LANES-1:0]       fifo_out_data;
  logic [FIFO_CNT_W-1:0]  fifo_count;
  logic [FIFO_CNT_W-1:0]  rd_inflight;
  logic                   rd_issue;
  logic                   fifo_clear;

  always_comb begin
    rd_inflight = '0;
    for (int i = 0; i < RAM_RD_LAT; i++) begin
      rd_inflight = rd_inflight + FIFO_CNT_W'(rd_pipe_q[i]);
    end
  end

  assign fifo_clear = start_i || stop_i;
  assign rd_issue   = (state_q == W_WALK) && (rd_next_q < words_total) &&
                      ((fifo_count + rd_inflight) < FIFO_CNT_W'(FIFO_DEPTH));
  assign mrd_en_o   = rd_issue;
  assign mrd_word_o = WORD_IDX_W'(rd_next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_next_q <= '0;
      rd_pipe_q <= '0;
    end else if (fifo_clear) begin
      rd_next_q <= '0;
      rd_pipe_q <= '0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[RAM_RD_LAT-2:0], rd_issue};
      if (rd_issue) begin
        rd_next_q <= rd_next_q + 1'b1;
      end
    end
  end

  pcp_fifo #(
    .data_t (logic [LANES-1:0]),
    .DEPTH  (FIFO_DEPTH)
  ) u_word_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (fifo_clear),
    .in_valid_i  (rd_pipe_q[RAM_RD_LAT-1]),
    .in_ready_o  (fifo_in_ready),
    .in_data_i   (mrd_data_i),
    .out_valid_o (fifo_out_valid),
    .out_ready_i (fifo_pop),
    .out_data_o  (fifo_out_data),
    .count_o     (fifo_count)
  );

  // classes of the word at the fifo head, loaded on pop. Node h of the in-word tree has
  // children 2h and 2h + 1, and bit j of the word is node LANES + j.
  node_flags_t [2*LANES-1:2]   heap_flags;
  logic [LANES-1:1][REC_W-1:0] heap_code;
  logic [LANES-1:1][REC_W-1:0] heap_code_q;

  // a frozen bit is a rate-0 node and an SPC of no information bits, an information bit a
  // rate-1 node and a REP of no frozen bits
  for (genvar j = 0; j < LANES; j++) begin : g_bit
    assign heap_flags[LANES+j].all_frozen = fifo_out_data[j];
    assign heap_flags[LANES+j].all_info   = !fifo_out_data[j];
    assign heap_flags[LANES+j].rep        = !fifo_out_data[j];
    assign heap_flags[LANES+j].spc        = fifo_out_data[j];
  end

  for (genvar h = 1; h < LANES; h++) begin : g_node
    localparam int unsigned LEVEL = LANES_LOG2 - $clog2(h + 1) + 1;

    if (h > 1) begin : g_flags
      assign heap_flags[h] = merge_flags(heap_flags[2*h], heap_flags[2*h+1]);
    end
    assign heap_code[h] = node_code(LEVEL, heap_flags[2*h], heap_flags[2*h+1]);
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      heap_code_q <= heap_code;
    end
  end

  logic [N_MAX_LOG2-1:0]              pos_q;
  logic                               cur_valid_q;
  logic [WORD_IDX_W-1:0]              cur_idx_q;
  logic [WORD_IDX_W-1:0]              head_idx_q;
  logic [N_MAX_LOG2:1][REC_W-1:0]     level_code;

  for (genvar t = 1; t <= LANES_LOG2; t++) begin : g_lvl
    localparam int unsigned NODE_W = LANES_LOG2 - t;

    if (NODE_W > 0) begin : g_index
      logic [NODE_W-1:0] rd_node;

      assign rd_node       = pos_q[LANES_LOG2-1:t];
      assign level_code[t] = heap_code_q[(LANES >> t) + 32'(rd_node)];
    end else begin : g_root
      assign level_code[t] = heap_code_q[1];
    end
  end

  for (genvar t = LANES_LOG2 + 1; t <= N_MAX_LOG2; t++) begin : g_upper
    assign level_code[t] = tree_code_i[t-LANES_LOG2];
  end

  assign pos_o = pos_q;

  // the largest leaf node at each leaf start
  logic [LOG_W-1:0]       top_level;
  logic [LOG_W-1:0]       leaf_level;
  logic [REC_W-1:0]       leaf_code;
  logic [N_MAX_LOG2:0]    pos_next;
  logic                   last_leaf;
  logic                   word_ready;
  logic                   slot_ready;
  logic                   step;
  logic [REC_ADDR_W-1:0]  rec_word_q;
  logic [FILL_W-1:0]      fill_q;
  logic [REC_WORD_W-1:0]  acc_q;
  logic                   rec_wr_en_q;
  logic [REC_ADDR_W-1:0]  rec_wr_word_q;
  logic [REC_WORD_W-1:0]  rec_wr_data_q;

  always_comb begin
    top_level = LOG_W'(n_log2_q);
    for (int b = N_MAX_LOG2 - 1; b >= 0; b--) begin
      if (pos_q[b]) begin
        top_level = LOG_W'(b);
      end
    end
    leaf_level = LOG_W'(1);
    leaf_code  = level_code[1];
    for (int t = 2; t <= N_MAX_LOG2; t++) begin
      if (LOG_W'(t) <= top_level && level_code[t] != REC_INTERNAL) begin
        leaf_level = LOG_W'(t);
        leaf_code  = level_code[t];
      end
    end
  end

  logic [WORD_IDX_W-1:0] want_idx;

  assign pos_next   = (N_MAX_LOG2 + 1)'(pos_q) + ((N_MAX_LOG2 + 1)'(1) << leaf_level);
  assign last_leaf  = (pos_next == ((N_MAX_LOG2 + 1)'(1) << n_log2_q));
  assign want_idx   = WORD_IDX_W'(pos_q >> LANES_LOG2);
  assign word_ready = cur_valid_q && (cur_idx_q == want_idx);
  assign slot_ready = (slots_taken_i > 3'(rec_word_q >> SLOT_WORD_W));
  assign step       = (state_q == W_WALK) && word_ready && slot_ready;

  // word loading
  // A word is loaded in the cycle after the step that leaves the previous one. Popping in the
  // step's own cycle would put the leaf search and the position adder in front of the fifo.
  logic need_load;

  assign need_load = (state_q == W_WALK) && !word_ready;
  assign fifo_pop  = need_load && fifo_out_valid;

  // record packing, a run of internal records then the leaf
  logic [LOG_W-1:0]         zeros;
  logic [2*REC_PER_WORD-1:0][REC_W-1:0] window;
  logic [FILL_W+1:0]        fill_new;

  assign zeros    = top_level - leaf_level;
  assign fill_new = (FILL_W + 2)'(fill_q) + (FILL_W + 2)'(zeros) + 1'b1;

  always_comb begin
    window = '0;
    window[REC_PER_WORD-1:0] = acc_q;
    window[(FILL_W + 2)'(fill_q) + (FILL_W + 2)'(zeros)] = leaf_code;
  end

  logic flush_write;
  assign flush_write = (state_q == W_FLUSH) && slot_ready && (fill_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= W_IDLE;
      n_log2_q    <= '0;
      pos_q       <= '0;
      cur_valid_q <= 1'b0;
      cur_idx_q   <= '0;
      head_idx_q  <= '0;
      rec_word_q  <= '0;
      fill_q      <= '0;
      acc_q       <= '0;
      rec_wr_en_q <= 1'b0;
    end else if (stop_i) begin
      state_q     <= W_IDLE;
      cur_valid_q <= 1'b0;
      rec_wr_en_q <= 1'b0;
    end else begin
      rec_wr_en_q <= 1'b0;
      case (state_q)
        W_IDLE: begin
          if (start_i) begin
            state_q     <= W_WALK;
            n_log2_q    <= n_log2_i;
            pos_q       <= '0;
            cur_valid_q <= 1'b0;
            head_idx_q  <= '0;
            rec_word_q  <= '0;
            fill_q      <= '0;
            acc_q       <= '0;
          end
        end
        W_WALK: begin
          if (fifo_pop) begin
            cur_valid_q <= 1'b1;
            cur_idx_q   <= head_idx_q;
            head_idx_q  <= head_idx_q + 1'b1;
          end
          if (step) begin
            pos_q <= N_MAX_LOG2'(pos_next);
            if (fill_new >= (FILL_W + 2)'(REC_PER_WORD)) begin
              rec_wr_en_q <= 1'b1;
              rec_word_q  <= rec_word_q + 1'b1;
              acc_q       <= window[2*REC_PER_WORD-1:REC_PER_WORD];
              fill_q      <= FILL_W'(fill_new - (FILL_W + 2)'(REC_PER_WORD));
            end else begin
              acc_q  <= window[REC_PER_WORD-1:0];
              fill_q <= FILL_W'(fill_new);
            end
            if (last_leaf) begin
              state_q <= W_FLUSH;
            end
          end
        end
        W_FLUSH: begin
          if (fill_q == '0) begin
            state_q <= W_DONE;
          end else if (slot_ready) begin
            rec_wr_en_q <= 1'b1;
            rec_word_q  <= rec_word_q + 1'b1;
            fill_q      <= '0;
            acc_q       <= '0;
            state_q     <= W_DONE;
          end
        end
        W_DONE: begin
          state_q <= W_IDLE;
        end
        default: state_q <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      rec_wr_word_q <= rec_word_q;
      rec_wr_data_q <= window[REC_PER_WORD-1:0];
    end else if (flush_write) begin
      rec_wr_word_q <= rec_word_q;
      rec_wr_data_q <= acc_q;
    end
  end

  assign rec_wr_en_o   = rec_wr_en_q;
  assign rec_wr_word_o = rec_wr_word_q;
  assign rec_wr_data_o = rec_wr_data_q;

  // done comes with the last record write, so the tag turns valid at the same edge
  assign done_o       = (state_q == W_DONE) && !stop_i;
  assign slots_used_o = 3'((rec_word_q - 1'b1) >> SLOT_WORD_W) + 3'd1;
  assign need_slot_o  = ((state_q == W_WALK && word_ready) || (state_q == W_FLUSH && fill_q != '0))
                        && !slot_ready;

  `PCP_ASSERT(fifo_no_overflow_a, !rd_pipe_q[RAM_RD_LAT-1] || fifo_in_ready || fifo_clear, clk_i,
              rst_ni)
  `PCP_ASSERT(start_idle_a, !start_i || state_q == W_IDLE, clk_i, rst_ni)
  `PCP_ASSERT(leaf_aligned_a, !step || (pos_q & ((N_MAX_LOG2'(1) << leaf_level) - 1'b1)) == '0,
              clk_i, rst_ni)
  `PCP_ASSERT(pos_in_range_a, !step || pos_next <= ((N_MAX_LOG2 + 1)'(1) << n_log2_q), clk_i,
              rst_ni)
  `PCP_ASSERT(pop_in_order_a, !fifo_pop || !cur_valid_q || head_idx_q == cur_idx_q + 1'b1, clk_i,
              rst_ni)
  `PCP_ASSERT(head_not_past_a, !fifo_pop || head_idx_q <= want_idx, clk_i, rst_ni)

endmodule

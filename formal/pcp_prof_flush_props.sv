// The profile walk with every input free, except that a walk starts only for a length that
// validation accepts. The unit's own assertions are compiled out (SYNTHESIS), because free inputs
// need not keep the protocols that those assertions check.

module pcp_prof_flush_props
  import pcp_pkg::*;
  import pcp_prof_pkg::*;
#(
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned LEVELS     = N_MAX_LOG2 - LANES_LOG2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       start_i,
  input  logic                       stop_i,
  input  logic [3:0]                 n_log2_i,
  input  logic [LANES-1:0]           mrd_data_i,
  input  logic [LEVELS:1][REC_W-1:0] tree_code_i,
  input  logic [2:0]                 slots_taken_i,

  output logic                       done_o,
  output logic                       rec_wr_en_o
);

  logic                      mrd_en;
  logic [WORD_IDX_W-1:0]     mrd_word;
  logic [N_MAX_LOG2-1:0]     pos;
  logic                      need_slot;
  logic [REC_ADDR_W-1:0]     rec_wr_word;
  logic [REC_WORD_W-1:0]     rec_wr_data;
  logic [2:0]                slots_used;

  pcp_prof_walk u_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .stop_i        (stop_i),
    .n_log2_i      (n_log2_i),
    .mrd_en_o      (mrd_en),
    .mrd_word_o    (mrd_word),
    .mrd_data_i    (mrd_data_i),
    .pos_o         (pos),
    .tree_code_i   (tree_code_i),
    .slots_taken_i (slots_taken_i),
    .need_slot_o   (need_slot),
    .rec_wr_en_o   (rec_wr_en_o),
    .rec_wr_word_o (rec_wr_word),
    .rec_wr_data_o (rec_wr_data),
    .done_o        (done_o),
    .slots_used_o  (slots_used)
  );

  logic unused;

  assign unused = ^{mrd_en, mrd_word, need_slot, rec_wr_word, rec_wr_data, slots_used};

  // A walk of N positions writes one record for every node of its tree, and a tree of L leaves
  // has 2L - 1 nodes, so a walk never ends on a word boundary. The records written before
  // position p number popcount(p) + log2 N - tz(p) in parity, the completed subtrees behind p
  // and the open nodes above it.
  function automatic logic walk_parity(logic [N_MAX_LOG2-1:0] at, logic [3:0] n_log2);
    logic [3:0] zeros;
    zeros = '0;
    for (int b = N_MAX_LOG2 - 1; b >= 0; b--) begin
      if (at[b]) begin
        zeros = 4'(b);
      end
    end
    return (at != '0) && (^at ^ n_log2[0] ^ zeros[0]);
  endfunction

  // encodings of W_WALK and W_FLUSH, because the frontend takes no enum label through a hierarchy
  localparam logic [1:0] STATE_WALK = 2'd1;
  localparam logic [1:0] STATE_FLUSH = 2'd2;

  logic walking;
  logic flushing;

  assign walking  = (u_walk.state_q == STATE_WALK);
  assign flushing = (u_walk.state_q == STATE_FLUSH);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
  length_m : assume property (@(posedge clk_i)
    (n_log2_i >= 4'(N_MIN_LOG2)) && (n_log2_i <= 4'(N_MAX_LOG2)));
`endif

  length_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(walking || flushing) ||
    ((u_walk.n_log2_q >= 4'(N_MIN_LOG2)) && (u_walk.n_log2_q <= 4'(N_MAX_LOG2))));
  position_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walking || (!pos[0] && ((N_MAX_LOG2 + 1)'(pos) < ((N_MAX_LOG2 + 1)'(1) << u_walk.n_log2_q))));
  walk_parity_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walking || (u_walk.fill_q[0] == walk_parity(pos, u_walk.n_log2_q)));
  flush_parity_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flushing || u_walk.fill_q[0]);

  // the case that no test reaches
  flush_partial_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flushing || (u_walk.fill_q != '0));

  flush_c : cover property (@(posedge clk_i) disable iff (!rst_ni) flushing && u_walk.fill_q[1]);
  done_c : cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && rec_wr_en_o);

endmodule

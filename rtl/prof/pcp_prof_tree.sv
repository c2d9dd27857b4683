`include "pcp_assert.svh"

module pcp_prof_tree
  import pcp_pkg::*;
#(
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned LEVELS     = N_MAX_LOG2 - LANES_LOG2
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // word classes in word order, {spc, rep, all info, all frozen}
  input  logic                         word_valid_i,
  input  logic [WORD_IDX_W-1:0]        word_idx_i,
  input  logic [3:0]                   word_flags_i,

  // record codes of the nodes above the word level that start at pos_i
  input  logic [N_MAX_LOG2-1:0]        pos_i,
  output logic [LEVELS:1][REC_W-1:0]   code_o
);

  localparam int unsigned F_ALL0 = 0;
  localparam int unsigned F_ALL1 = 1;
  localparam int unsigned F_REP = 2;
  localparam int unsigned F_SPC = 3;

  function automatic logic [3:0] merge(logic [3:0] left, logic [3:0] right);
    logic [3:0] flags;
    flags[F_ALL0] = left[F_ALL0] && right[F_ALL0];
    flags[F_ALL1] = left[F_ALL1] && right[F_ALL1];
    flags[F_REP]  = left[F_ALL0] && right[F_REP];
    flags[F_SPC]  = left[F_SPC] && right[F_ALL1];
    return flags;
  endfunction

  function automatic logic [REC_W-1:0] node_code(logic [3:0] flags);
    if (flags[F_ALL0]) begin
      return REC_RATE0;
    end else if (flags[F_ALL1]) begin
      return REC_RATE1;
    end else if (flags[F_REP]) begin
      return REC_REP;
    end else if (flags[F_SPC]) begin
      return REC_SPC;
    end
    return REC_INTERNAL;
  endfunction

  // left children waiting for their right sibling, one per level
  logic [LEVELS-1:0][3:0] pending_q;
  logic [LEVELS:0][3:0]   node_flags;
  logic [LEVELS:0]        node_done;

  assign node_flags[0] = word_flags_i;
  assign node_done[0]  = word_valid_i;

  for (genvar l = 1; l <= LEVELS; l++) begin : g_chain
    assign node_flags[l] = merge(pending_q[l-1], node_flags[l-1]);
    assign node_done[l]  = node_done[l-1] && word_idx_i[l-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int l = 0; l < LEVELS; l++) begin
        if (node_done[l] && !word_idx_i[l]) begin
          pending_q[l] <= node_flags[l];
        end
      end
    end
  end

  // one code array per level, indexed by the node's position
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned NODES = 1 << (LEVELS - l);
    localparam int unsigned NODE_W = (NODES > 1) ? $clog2(NODES) : 1;

    logic [NODES-1:0][REC_W-1:0] code_q;
    logic [NODE_W-1:0]           wr_node;
    logic [NODE_W-1:0]           rd_node;

    if (NODES > 1) begin : g_index
      assign wr_node = NODE_W'(word_idx_i >> l);
      assign rd_node = NODE_W'(pos_i >> (LANES_LOG2 + l));
    end else begin : g_root
      assign wr_node = '0;
      assign rd_node = '0;
    end

    always_ff @(posedge clk_i) begin
      if (node_done[l]) begin
        code_q[wr_node] <= node_code(node_flags[l]);
      end
    end

    assign code_o[l] = code_q[rd_node];
  end

  `PCP_ASSERT_KNOWN(word_valid_known_a, word_valid_i, clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_prof_tree
  import pcp_pkg::*;
  import pcp_prof_pkg::*;
#(
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned LEVELS     = N_MAX_LOG2 - LANES_LOG2
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // word classes in word order
  input  logic                         word_valid_i,
  input  logic [WORD_IDX_W-1:0]        word_idx_i,
  input  node_flags_t                  word_flags_i,

  // record codes of the nodes above the word level that start at pos_i
  input  logic [N_MAX_LOG2-1:0]        pos_i,
  output logic [LEVELS:1][REC_W-1:0]   code_o
);

  // left children waiting for their right sibling, one per level
  node_flags_t [LEVELS-1:0] pending_q;
  node_flags_t [LEVELS:0]   node_flags;
  logic [LEVELS:0]          node_done;

  assign node_flags[0] = word_flags_i;
  assign node_done[0]  = word_valid_i;

  for (genvar l = 1; l <= LEVELS; l++) begin : g_chain
    assign node_flags[l] = merge_flags(pending_q[l-1], node_flags[l-1]);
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

    logic [NODES-1:0][REC_W-1:0] code_q;
    logic [REC_W-1:0]            code;

    assign code = node_code(LANES_LOG2 + l, pending_q[l-1], node_flags[l-1]);

    if (NODES > 1) begin : g_nodes
      localparam int unsigned NODE_W = $clog2(NODES);

      logic [NODE_W-1:0] wr_node;
      logic [NODE_W-1:0] rd_node;

      assign wr_node = NODE_W'(word_idx_i >> l);
      assign rd_node = NODE_W'(pos_i >> (LANES_LOG2 + l));

      always_ff @(posedge clk_i) begin
        if (node_done[l]) begin
          code_q[wr_node] <= code;
        end
      end

      assign code_o[l] = code_q[rd_node];
    end else begin : g_root
      always_ff @(posedge clk_i) begin
        if (node_done[l]) begin
          code_q[0] <= code;
        end
      end

      assign code_o[l] = code_q[0];
    end
  end

  `PCP_ASSERT_KNOWN(word_valid_known_a, word_valid_i, clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_abmem_view
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // list state and last leaf of the finished job, taken when the decode ends
  input  logic                         latch_i,
  input  stage_t                       n_i,
  input  spine_t                       spine_i,
  input  rep_tab_t                     rep_sign_i,
  input  spc_tab_t                     flip_i,
  input  list_log2_t                   list_log2_i,
  input  list_log2_t                   slots_log2_i,
  input  path_t [L_MAX-1:0]            order_i,
  // verilator lint_off UNUSEDSIGNAL
  input  ptr_tab_t                     ptr_i,
  // verilator lint_on UNUSEDSIGNAL
  input  dec_rec_tab_t                 rec_i,
  input  flip_pos_tab_t                flip_pos_i,

  output stage_t                       n_o,
  output spine_t                       spine_o,
  output rep_tab_t                     rep_sign_o,
  output spc_tab_t                     flip_o,
  output list_log2_t                   list_log2_o,
  output list_log2_t                   slots_log2_o,

  // path of a rank, its left-beta slots, right-leaf slot and record
  input  path_t                        rank_i,
  output path_t                        path_o,
  output path_t [STAGES-1:0]           bl_o,
  output path_t                        br_o,
  output dec_rec_t                     rec_o,

  // ranked positions of a slot
  input  path_t                        pos_slot_i,
  output logic [LRB_MAX-1:0][LPOS_W-1:0] pos_o
);

  stage_t                        n_q;
  spine_t                        spine_q;
  rep_tab_t                      rep_sign_q;
  spc_tab_t                      flip_q;
  list_log2_t                    list_log2_q;
  list_log2_t                    slots_log2_q;
  path_t [L_MAX-1:0]             order_q;
  path_t [L_MAX-1:0][STAGES-1:0] bl_q;
  path_t [L_MAX-1:0]             br_q;
  dec_rec_tab_t                  rec_q;
  flip_pos_tab_t                 flip_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_q          <= '0;
      spine_q      <= '0;
      rep_sign_q   <= '0;
      flip_q       <= '0;
      list_log2_q  <= '0;
      slots_log2_q <= '0;
      order_q      <= '0;
      bl_q         <= '0;
      br_q         <= '0;
      rec_q        <= '0;
    end else if (latch_i) begin
      n_q          <= n_i;
      spine_q      <= spine_i;
      rep_sign_q   <= rep_sign_i;
      flip_q       <= flip_i;
      list_log2_q  <= list_log2_i;
      slots_log2_q <= slots_log2_i;
      order_q      <= order_i;
      rec_q        <= rec_i;
      for (int unsigned p = 0; p < L_MAX; p++) begin
        bl_q[p] <= ptr_i[p].bl;
        br_q[p] <= '0;
        if (32'(spine_i.lo) < STAGES) begin
          br_q[p] <= ptr_i[p].br[spine_i.lo];
        end
      end
    end
  end

  // positions are data, read only through a record of the same latch
  always_ff @(posedge clk_i) begin
    if (latch_i) begin
      flip_pos_q <= flip_pos_i;
    end
  end

  assign n_o          = n_q;
  assign spine_o      = spine_q;
  assign rep_sign_o   = rep_sign_q;
  assign flip_o       = flip_q;
  assign list_log2_o  = list_log2_q;
  assign slots_log2_o = slots_log2_q;

  assign path_o = order_q[rank_i];
  assign bl_o   = bl_q[path_o];
  assign br_o   = br_q[path_o];
  assign rec_o  = rec_q[path_o];
  assign pos_o  = flip_pos_q[pos_slot_i];

  // the order taken is a permutation of the slots
  logic order_whole;

  always_comb begin
    logic [L_MAX-1:0] seen;
    seen = '0;
    for (int unsigned r = 0; r < L_MAX; r++) begin
      seen[order_i[r]] = 1'b1;
    end
    order_whole = (seen == '1);
  end

  `PCP_ASSERT(view_order_whole_a, !latch_i || order_whole, clk_i, rst_ni)
  `PCP_ASSERT(view_list_a, !latch_i || 32'(list_log2_i) <= L_MAX_LOG2, clk_i, rst_ni)
  `PCP_ASSERT(view_slots_a, !latch_i || list_log2_i == '0 || slots_log2_i == list_log2_i, clk_i,
              rst_ni)
  `PCP_COVER(view_latch_l16_c, latch_i && list_log2_i == list_log2_t'(4), clk_i, rst_ni)
  `PCP_COVER(view_latch_l32_c, latch_i && list_log2_i == list_log2_t'(5), clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_dec_walk
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,

  // job control
  input  logic   start_i,
  input  stage_t n_i,
  input  logic   list_i,

  // head record
  input  logic   rec_valid_i,
  input  rec_e   rec_head_i,

  // next step, taken when issued
  input  logic   ready_i,
  input  logic   issue_i,
  output logic   valid_o,
  output logic   finish_o,
  output op_e    op_o,
  output stage_t stage_o,
  output logic   record_o,
  output logic   expand_o,
  output spine_t spine_o
);

  localparam int unsigned SP_W = $clog2(STAGES + 1);
  localparam int unsigned STACK_DEPTH = 1 << SP_W;

  // a REP-SPC record at L > 1 runs as an internal node with a REP and an SPC leaf
  typedef enum logic [1:0] {
    EXP_NONE = 2'd0,
    EXP_REP  = 2'd1,
    EXP_SPC  = 2'd2
  } expand_e;

  stage_t          stack_q [STACK_DEPTH];
  logic [SP_W-1:0] sp_q;
  logic            next_pop_q;
  stage_t          next_stage_q;
  spine_t          spine_q;
  expand_e         expand_q;
  logic            internal;

  // the g step of the innermost open node after a leaf, and otherwise a record
  always_comb begin
    valid_o  = 1'b0;
    finish_o = 1'b0;
    op_o     = OP_F;
    stage_o  = next_stage_q;
    internal = 1'b0;
    expand_o = 1'b0;
    if (next_pop_q) begin
      if (sp_q == '0) begin
        finish_o = 1'b1;
      end else begin
        valid_o = 1'b1;
        op_o    = OP_G;
        stage_o = stack_q[sp_q-1'b1];
      end
    end else if (expand_q == EXP_REP) begin
      valid_o = 1'b1;
      op_o    = OP_REP;
    end else if (expand_q == EXP_SPC) begin
      valid_o = 1'b1;
      op_o    = OP_SPC;
    end else if (rec_valid_i) begin
      valid_o = 1'b1;
      unique case (rec_head_i)
        REC_INTERNAL: begin
          op_o     = OP_F;
          internal = 1'b1;
        end
        REC_RATE0:   op_o = OP_RATE0;
        REC_RATE1:   op_o = OP_RATE1;
        REC_REP:     op_o = OP_REP;
        REC_SPC:     op_o = OP_SPC;
        REC_REPSPC: begin
          op_o     = list_i ? OP_F : OP_REPSPC;
          internal = list_i;
          expand_o = list_i;
        end
        REC_LEAF_IF: op_o = OP_LEAF_IF;
        default:     valid_o = 1'b0;
      endcase
    end
  end

  // the head record is used up by its last step
  assign record_o = !next_pop_q && !expand_o && (expand_q != EXP_REP);
  assign spine_o  = spine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sp_q         <= '0;
      next_pop_q   <= 1'b0;
      next_stage_q <= '0;
      spine_q      <= '0;
      expand_q     <= EXP_NONE;
      for (int unsigned i = 0; i < STACK_DEPTH; i++) begin
        stack_q[i] <= '0;
      end
    end else if (start_i) begin
      sp_q         <= '0;
      next_pop_q   <= 1'b0;
      next_stage_q <= n_i;
      spine_q      <= '{lo: n_i, tail: TAIL_NONE};
      expand_q     <= EXP_NONE;
    end else if (issue_i) begin
      if (next_pop_q) begin
        sp_q         <= sp_q - 1'b1;
        next_pop_q   <= 1'b0;
        next_stage_q <= stage_o - 1'b1;
      end else if (internal) begin
        stack_q[sp_q] <= stage_o;
        sp_q          <= sp_q + 1'b1;
        next_stage_q  <= stage_o - 1'b1;
        if (expand_o) begin
          expand_q <= EXP_REP;
        end
      end else begin
        next_pop_q <= 1'b1;
        unique case (expand_q)
          EXP_REP: expand_q <= EXP_SPC;
          default: expand_q <= EXP_NONE;
        endcase
        unique case (op_o)
          OP_RATE0:   spine_q <= '{lo: stage_o, tail: TAIL_NONE};
          OP_REP:     spine_q <= '{lo: stage_o, tail: TAIL_REP};
          OP_SPC:     spine_q <= '{lo: stage_o - 1'b1, tail: TAIL_SPC};
          OP_LEAF_IF: spine_q <= '{lo: '0, tail: list_i ? TAIL_IF : TAIL_NONE};
          default:    spine_q <= '{lo: stage_o - 1'b1, tail: TAIL_MEM};
        endcase
      end
    end
  end

  `PCP_ASSERT(
    record_known_a,
    !(ready_i && !next_pop_q && expand_q == EXP_NONE && rec_valid_i) || (rec_head_i inside {REC_INTERNAL, REC_RATE0, REC_RATE1, REC_REP, REC_SPC, REC_REPSPC, REC_LEAF_IF}),
    clk_i, rst_ni)
  `PCP_ASSERT(
    record_fits_a,
    !issue_i || next_pop_q || (op_o == OP_F && stage_o >= stage_t'(2)) || (op_o inside {OP_RATE0, OP_RATE1} && stage_o >= stage_t'(1)) || (op_o == OP_REP && stage_o >= stage_t'(1)) || (op_o == OP_SPC && stage_o >= stage_t'(2)) || (op_o == OP_REPSPC && stage_o == stage_t'(3)) || (op_o == OP_LEAF_IF && stage_o == stage_t'(1)),
    clk_i, rst_ni)
  `PCP_ASSERT(issue_of_valid_a, !issue_i || valid_o, clk_i, rst_ni)
  `PCP_ASSERT(stack_in_range_a, 32'(sp_q) <= STAGES, clk_i, rst_ni)
  `PCP_ASSERT(no_issue_at_start_a, !(start_i && issue_i), clk_i, rst_ni)

endmodule

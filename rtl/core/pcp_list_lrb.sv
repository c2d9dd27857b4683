`include "pcp_assert.svh"

module pcp_list_lrb
  import pcp_pkg::*;
  import pcp_core_pkg::*;
#(
  localparam int unsigned T_W = $clog2(LRB_MAX)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // node results, taken when res_take_i is set
  input  logic                         res_take_i,
  // verilator lint_off UNUSEDSIGNAL
  input  node_res_t                    res_i,
  // verilator lint_on UNUSEDSIGNAL

  // leaf slot of every row and ranked position, both as they will be in the next cycle
  input  path_t [L_MAX-1:0]            slot_i,
  input  logic [T_W-1:0]               position_i,

  // operands of every row at the registered slot and position
  output logic [L_MAX-1:0][LMAG_W-1:0] mag_t_o,
  output logic [L_MAX-1:0][LMAG_W-1:0] mag_0_o,
  output logic [L_MAX-1:0]             parity_o,

  // penalties by path, ranked positions by slot
  output pen_t [L_MAX-1:0]             pen0_o,
  output pen_t [L_MAX-1:0]             pen1_o,
  output flip_pos_tab_t                flip_pos_o
);

  lrb_t [L_MAX-1:0][LRB_MAX-1:0] lrb_q;
  logic [L_MAX-1:0]              parity_q;
  pen_t [L_MAX-1:0]              pen0_q;
  pen_t [L_MAX-1:0]              pen1_q;
  logic                          lrb_take;
  logic                          pen_take;

  assign lrb_take = res_take_i && res_i.op inside {OP_RATE1, OP_SPC};
  assign pen_take = res_take_i && res_i.op inside {OP_REP, OP_LEAF_IF};

  // the slot of a result in this cycle is seen by the select
  lrb_t [L_MAX-1:0][LRB_MAX-1:0] lrb_d;
  logic [L_MAX-1:0]              parity_d;

  always_comb begin
    lrb_d    = lrb_q;
    parity_d = parity_q;
    if (lrb_take) begin
      lrb_d[res_i.path]    = res_i.lrb;
      parity_d[res_i.path] = res_i.parity;
    end
  end

  always_ff @(posedge clk_i) begin
    lrb_q    <= lrb_d;
    parity_q <= parity_d;
    if (pen_take) begin
      pen0_q[res_i.path] <= res_i.pen0;
      pen1_q[res_i.path] <= res_i.pen1;
    end
  end

  // position first, shared by the rows, then the slot of each row
  logic [L_MAX-1:0][LMAG_W-1:0] slot_mag_t;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      slot_mag_t[q] = lrb_d[q][position_i].mag;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      mag_t_o[p]  <= slot_mag_t[slot_i[p]];
      mag_0_o[p]  <= lrb_d[slot_i[p]][0].mag;
      parity_o[p] <= parity_d[slot_i[p]];
    end
  end

  assign pen0_o = pen0_q;
  assign pen1_o = pen1_q;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned t = 0; t < LRB_MAX; t++) begin
        flip_pos_o[q][t] = lrb_q[q][t].pos;
      end
    end
  end

  `PCP_ASSERT(lrb_op_a,
              !res_take_i || res_i.op inside {OP_RATE0, OP_REP, OP_LEAF_IF, OP_RATE1, OP_SPC},
              clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // registered operands against the table at the registered slot and position. Slots that
  // no result has written yet compare as equal unknowns.
  path_t [L_MAX-1:0] slot_q;
  logic [T_W-1:0]    position_q;
  logic              seen_q;
  logic              operands_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q     <= slot_i;
    position_q <= position_i;
  end

  always_comb begin
    operands_ok = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (mag_t_o[p] !== lrb_q[slot_q[p]][position_q].mag || mag_0_o[p] !== lrb_q[slot_q[p]][0].mag
          || parity_o[p] !== parity_q[slot_q[p]]) begin
        operands_ok = 1'b0;
      end
    end
  end

  `PCP_ASSERT(operands_a, !seen_q || operands_ok, clk_i, rst_ni)
`endif

endmodule

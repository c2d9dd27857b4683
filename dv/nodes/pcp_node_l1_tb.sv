`include "pcp_assert.svh"

module pcp_node_l1_tb
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  input  beat_ctl_t beat_c3_i,
  input  llr_vec_t  opnd_a_i,
  input  llr_vec_t  opnd_b_i,

  output rep_tab_t  rep_sign_o,
  output spc_tab_t  spc_flip_o,
  output bwr_t      rate1_bwr_o,
  output bwr_t      repspc_bwr_o,
  output bwr_t      leaf_if_bwr_o
);

  localparam int unsigned SLOT_SUM_W = PATH_W + 1;

  // node decoders
  pcp_node_rep u_node_rep (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .sign_o    (rep_sign_o)
  );

  pcp_node_spc u_node_spc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .flip_o    (spc_flip_o)
  );

  pcp_node_rate1 u_node_rate1 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .bwr_o     (rate1_bwr_o)
  );

  pcp_node_repspc u_node_repspc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .bwr_o     (repspc_bwr_o)
  );

  pcp_node_leaf_if u_node_leaf_if (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c3_i (beat_c3_i),
    .opnd_a_i  (opnd_a_i),
    .opnd_b_i  (opnd_b_i),
    .bwr_o     (leaf_if_bwr_o)
  );

  // slot range of a packed beat or write
  function automatic logic slots_fit(input path_t path, input path_t span);
    return (SLOT_SUM_W'(path) + SLOT_SUM_W'(span)) < SLOT_SUM_W'(L_MAX);
  endfunction

  logic beat_packed;
  logic rate1_packed;
  logic repspc_packed;
  logic leaf_if_packed;

  assign beat_packed    = beat_c3_i.valid && beat_c3_i.pack;
  assign rate1_packed   = rate1_bwr_o.pack && (rate1_bwr_o.valid_l || rate1_bwr_o.valid_r);
  assign repspc_packed  = repspc_bwr_o.pack && (repspc_bwr_o.valid_l || repspc_bwr_o.valid_r);
  assign leaf_if_packed = leaf_if_bwr_o.pack && (leaf_if_bwr_o.valid_l || leaf_if_bwr_o.valid_r);

  // stimulus within the packing rule
  `PCP_ASSERT(beat_pack_stage, beat_packed |-> beat_c3_i.stage <= stage_t'(LANES_LOG2), clk_i,
              rst_ni)
  `PCP_ASSERT(beat_pack_slots, beat_packed |-> slots_fit(beat_c3_i.path, beat_c3_i.span), clk_i,
              rst_ni)
  `PCP_ASSERT(beat_pack_single, beat_packed |-> beat_c3_i.first && beat_c3_i.last, clk_i, rst_ni)

  // packed writes stay inside the slots
  `PCP_ASSERT(rate1_pack_slots, rate1_packed |-> slots_fit(rate1_bwr_o.path, rate1_bwr_o.span),
              clk_i, rst_ni)
  `PCP_ASSERT(repspc_pack_slots, repspc_packed |-> slots_fit(repspc_bwr_o.path, repspc_bwr_o.span),
              clk_i, rst_ni)
  `PCP_ASSERT(leaf_if_pack_slots, leaf_if_packed |-> slots_fit(leaf_if_bwr_o.path,
                                                               leaf_if_bwr_o.span), clk_i, rst_ni)

  `PCP_ASSERT_KNOWN(rep_sign_known, rep_sign_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(spc_flip_known, spc_flip_o, clk_i, rst_ni)

  `PCP_COVER(rate1_pack_write, rate1_packed, clk_i, rst_ni)
  `PCP_COVER(repspc_pack_write, repspc_packed, clk_i, rst_ni)
  `PCP_COVER(leaf_if_pack_write, leaf_if_packed, clk_i, rst_ni)

endmodule

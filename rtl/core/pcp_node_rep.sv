`include "pcp_assert.svh"

module pcp_node_rep
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  // each unit reads only the beat fields that concern it
  // verilator lint_off UNUSEDSIGNAL
  input  beat_ctl_t beat_c3_i,
  // verilator lint_on UNUSEDSIGNAL
  input  llr_vec_t  opnd_a_i,
  input  llr_vec_t  opnd_b_i,

  // decision of the last REP node of each slot, valid from c8 of its last beat
  output rep_tab_t  sign_o
);

  // four register stages reduce 2*LANES values, by 2 and then by 4 over zero-padded groups
  localparam int unsigned N0 = 2 * LANES;
  localparam int unsigned N1 = LANES;
  localparam int unsigned N2 = (N1 + 3) / 4;
  localparam int unsigned N3 = (N2 + 3) / 4;
  localparam int unsigned W1 = ALPHA_W + 1;
  localparam int unsigned W2 = W1 + 2;
  localparam int unsigned W3 = W2 + 2;
  localparam int unsigned W4 = W3 + 2;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    path_t path;
  } tag_t;

  tag_t tag_q [4];

  logic signed [ALPHA_W-1:0] value [N0];
  logic signed [W1-1:0] sum1_q [N1];
  logic signed [W2-1:0] sum2_q [N2];
  logic signed [W3-1:0] sum3_q [N3];
  logic signed [W4-1:0] sum4_q;
  logic signed [SUM_W-1:0] acc_q;
  logic signed [SUM_W-1:0] acc;
  rep_tab_t                sign_q;
  logic                    last_valid_q;
  logic [LANES-1:0] lanes;

  // c3: masked inputs and the first level
  assign lanes = half_lanes(beat_c3_i.stage);

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      value[j]         = lanes[j] ? opnd_a_i[j] : '0;
      value[LANES + j] = lanes[j] ? opnd_b_i[j] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < 4; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[0] <= '{
        valid: beat_c3_i.valid && beat_c3_i.op == OP_REP,
        first: beat_c3_i.first,
        last: beat_c3_i.last,
        path: beat_c3_i.path
      };
      for (int unsigned k = 1; k < 4; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  logic signed [W1-1:0] pad1 [4*N2];
  logic signed [W2-1:0] pad2 [4*N3];
  logic signed [W3-1:0] pad3 [4];

  always_comb begin
    for (int unsigned i = 0; i < 4 * N2; i++) begin
      pad1[i] = (i < N1) ? sum1_q[i] : '0;
    end
    for (int unsigned i = 0; i < 4 * N3; i++) begin
      pad2[i] = (i < N2) ? sum2_q[i] : '0;
    end
    for (int unsigned i = 0; i < 4; i++) begin
      pad3[i] = (i < N3) ? sum3_q[i] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    // c3
    for (int unsigned i = 0; i < N1; i++) begin
      sum1_q[i] <= W1'(value[2*i]) + W1'(value[2*i+1]);
    end

    // c4
    for (int unsigned i = 0; i < N2; i++) begin
      sum2_q[i] <= (W2'(pad1[4*i]) + W2'(pad1[4*i+1])) + (W2'(pad1[4*i+2]) + W2'(pad1[4*i+3]));
    end

    // c5
    for (int unsigned i = 0; i < N3; i++) begin
      sum3_q[i] <= (W3'(pad2[4*i]) + W3'(pad2[4*i+1])) + (W3'(pad2[4*i+2]) + W3'(pad2[4*i+3]));
    end

    // c6
    sum4_q <= (W4'(pad3[0]) + W4'(pad3[1])) + (W4'(pad3[2]) + W4'(pad3[3]));
  end

  // c7: sum over the beats of the node
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= tag_q[3].valid && !tag_q[3].last;
    end
  end

  assign acc = (tag_q[3].first ? SUM_W'(0) : acc_q) + SUM_W'(sum4_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      sign_q <= '0;
    end else if (tag_q[3].valid) begin
      acc_q <= acc;
      if (tag_q[3].last) begin
        sign_q[tag_q[3].path] <= acc[SUM_W-1];
      end
    end
  end

  assign sign_o = sign_q;

  `PCP_ASSERT(rep_beats_ordered_a, !(tag_q[3].valid && !tag_q[3].first) || last_valid_q, clk_i,
              rst_ni)
  `PCP_COVER(rep_multi_beat_c, tag_q[3].valid && tag_q[3].last && !tag_q[3].first, clk_i, rst_ni)

endmodule

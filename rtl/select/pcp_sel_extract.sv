`include "pcp_assert.svh"

module pcp_sel_extract
  import pcp_pkg::*;
#(
  localparam int unsigned CNT_W = LANES_LOG2 + 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // one codeword word and its mask word, frozen bits set
  input  logic              valid_i,
  input  logic              last_i,
  input  logic              end_i,
  input  logic [LANES-1:0]  cw_i,
  input  logic [LANES-1:0]  mask_i,

  // information bits moved to the low end, count of them
  output logic              valid_o,
  output logic              last_o,
  output logic              end_o,
  output logic [LANES-1:0]  cw_o,
  output logic [LANES-1:0]  bits_o,
  output logic [CNT_W-1:0]  count_o
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned TOTAL_W = $clog2(GROUP + 1);
  localparam int unsigned SPLIT = LANES_LOG2 / 2;
  localparam int unsigned STAGES = 5;

  typedef struct packed {
    logic                  keep;
    logic                  bit_value;
    logic [LANES_LOG2-1:0] shift;
  } lane_t;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] last_q;
  logic [STAGES-1:0] end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
      end_q   <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
      last_q  <= {last_q[STAGES-2:0], last_i && valid_i};
      end_q   <= {end_q[STAGES-2:0], end_i && valid_i};
    end
  end

  // input register
  logic [STAGES-1:0][LANES-1:0] cw_q;
  logic [LANES-1:0]             frozen_q;

  always_ff @(posedge clk_i) begin
    cw_q[0] <= cw_i;
    for (int s = 1; s < STAGES; s++) begin
      cw_q[s] <= cw_q[s-1];
    end
    frozen_q <= mask_i;
  end

  // frozen bits before each lane inside its group of eight, and group totals
  logic [LANES-1:0]                   frozen1_q;
  logic [LANES-1:0][LOCAL_W-1:0]      local_q;
  logic [GROUPS-1:0][TOTAL_W-1:0]     total_q;

  always_ff @(posedge clk_i) begin
    frozen1_q <= frozen_q;
    for (int g = 0; g < GROUPS; g++) begin
      logic [TOTAL_W-1:0] run;
      run = '0;
      for (int j = 0; j < GROUP; j++) begin
        local_q[g*GROUP+j] <= LOCAL_W'(run);
        run = run + TOTAL_W'(frozen_q[g*GROUP+j]);
      end
      total_q[g] <= run;
    end
  end

  // frozen bits before each group, a prefix tree
  logic [GROUPS-1:0][CNT_W-1:0] group_sum;
  logic [GROUPS-1:0][CNT_W-1:0] group_base;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = CNT_W'(total_q[g]);
    end
    for (int d = 1; d < GROUPS; d = 2 * d) begin
      for (int g = GROUPS - 1; g >= d; g--) begin
        group_sum[g] = group_sum[g] + group_sum[g-d];
      end
    end
    group_base[0] = '0;
    for (int g = 1; g < GROUPS; g++) begin
      group_base[g] = group_sum[g-1];
    end
  end

  // frozen bits before each lane in the word
  lane_t [LANES-1:0] lane2_q;
  logic [CNT_W-1:0]  count2_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP; j++) begin
        lane2_q[g*GROUP+j].keep      <= !frozen1_q[g*GROUP+j];
        lane2_q[g*GROUP+j].bit_value <= cw_q[1][g*GROUP+j];
        lane2_q[g*GROUP+j].shift     <= LANES_LOG2'(group_base[g] + CNT_W'(local_q[g*GROUP+j]));
      end
    end
    count2_q <= CNT_W'(LANES) - group_sum[GROUPS-1];
  end

  // compress network, each kept lane moving down by one bit of its shift per layer
  function automatic lane_t [LANES-1:0] compress_layer(lane_t [LANES-1:0] lanes, int unsigned b);
    lane_t [LANES-1:0] result;
    for (int x = 0; x < LANES; x++) begin
      result[x] = '0;
      if (lanes[x].keep && !lanes[x].shift[b]) begin
        result[x] = lanes[x];
      end else if (x + (1 << b) < LANES) begin
        if (lanes[x+(1<<b)].keep && lanes[x+(1<<b)].shift[b]) begin
          result[x] = lanes[x+(1<<b)];
        end
      end
    end
    return result;
  endfunction

  lane_t [LANES-1:0] lane3_q;
  lane_t [LANES-1:0] lane4_q;
  logic [CNT_W-1:0]  count3_q;
  logic [CNT_W-1:0]  count4_q;

  always_ff @(posedge clk_i) begin
    lane_t [LANES-1:0] work;
    work = lane2_q;
    for (int b = 0; b < SPLIT; b++) begin
      work = compress_layer(work, b);
    end
    lane3_q  <= work;
    count3_q <= count2_q;
  end

  always_ff @(posedge clk_i) begin
    lane_t [LANES-1:0] work;
    work = lane3_q;
    for (int b = SPLIT; b < LANES_LOG2; b++) begin
      work = compress_layer(work, b);
    end
    lane4_q  <= work;
    count4_q <= count3_q;
  end

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      bits_o[x] = lane4_q[x].keep && lane4_q[x].bit_value;
    end
  end

  assign valid_o = valid_q[STAGES-1];
  assign last_o  = last_q[STAGES-1];
  assign end_o   = end_q[STAGES-1];
  assign cw_o    = cw_q[STAGES-1];
  assign count_o = count4_q;

  `PCP_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  logic [LANES-1:0] kept;
  logic [LANES-1:0] kept_expected;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      kept[x] = lane4_q[x].keep;
    end
  end

  assign kept_expected = LANES'(((LANES + 1)'(1) << count4_q) - 1'b1);

  `PCP_ASSERT(compress_dense_a, !valid_o || kept == kept_expected, clk_i, rst_ni)
  `PCP_ASSERT(count_range_a, !valid_o || count_o <= CNT_W'(LANES), clk_i, rst_ni)

endmodule

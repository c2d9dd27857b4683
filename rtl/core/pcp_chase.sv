`include "pcp_assert.svh"

module pcp_chase
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // channel read in c1, as the sequencer issues it
  input  logic                            rd_en_i,
  input  logic                            rd_buf_i,
  input  logic [CH_ADDR_W-1:0]            rd_addr_i,
  input  stage_t                          rd_n_log2_i,
  input  chase_tag_t                      rd_tag_i,
  input  chase_rank_t [1:0]               rank_i,

  // returned half words in c3
  input  logic [1:0][LANES-1:0][CH_W-1:0] rd_data_i,
  output logic [1:0][LANES-1:0][CH_W-1:0] rd_data_o
);

  localparam logic [CH_W-1:0] LLR_POS = CH_W'(CH_SAT);
  localparam logic [CH_W-1:0] LLR_NEG = CH_W'(-CH_SAT);

  typedef logic [LANES_LOG2-1:0] lane_t;

  // the hit and sign of each lane follow from the read's address and tag, so they are worked
  // out during the RAM read and the returned data only passes a 2:1 choice
  if (RAM_RD_LAT != 2) begin : g_latency_check
    $error("pcp_chase works out its lanes over a read latency of two cycles");
  end

  // ranked positions against the word being read, in c1
  ch_pos_t                      half_bit;
  ch_pos_t                      code_mask;
  logic    [CHASE_T_MAX-1:0]    rank_hit;
  logic    [CHASE_T_MAX-1:0]    rank_half;
  lane_t   [CHASE_T_MAX-1:0]    rank_lane;

  assign half_bit  = ch_pos_t'(1) << (rd_n_log2_i - 1'b1);
  assign code_mask = (half_bit << 1) - 1'b1;

  always_comb begin
    for (int unsigned b = 0; b < CHASE_T_MAX; b++) begin
      ch_pos_t               pos;
      logic [N_MAX_LOG2-2:0] offset;
      pos          = rank_i[rd_buf_i][b];
      offset       = (N_MAX_LOG2 - 1)'(pos & (half_bit - 1'b1));
      rank_half[b] = |(pos & half_bit);
      rank_lane[b] = offset[LANES_LOG2-1:0];
      rank_hit[b]  = rd_en_i && rd_tag_i.en && (b < 32'(rd_tag_i.t)) && ((pos & ~code_mask) == '0)
                     && (offset[N_MAX_LOG2-2:LANES_LOG2] == rd_addr_i);
    end
  end

  // ranks that hit and the lanes they select, in c2
  logic  [CHASE_T_MAX-1:0] hit_c2_q;
  logic  [CHASE_T_MAX-1:0] half_c2_q;
  lane_t [CHASE_T_MAX-1:0] lane_c2_q;
  logic  [CHASE_T_MAX-1:0] flip_c2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_c2_q  <= '0;
      half_c2_q <= '0;
      lane_c2_q <= '0;
      flip_c2_q <= '0;
    end else begin
      hit_c2_q  <= rank_hit;
      half_c2_q <= rank_half;
      lane_c2_q <= rank_lane;
      flip_c2_q <= rd_tag_i.j[CHASE_T_MAX-1:0];
    end
  end

  logic [1:0][LANES-1:0] force_c2;
  logic [1:0][LANES-1:0] flip_c2;

  always_comb begin
    force_c2 = '0;
    flip_c2  = '0;
    for (int unsigned b = 0; b < CHASE_T_MAX; b++) begin
      if (hit_c2_q[b]) begin
        force_c2[half_c2_q[b]][lane_c2_q[b]] = 1'b1;
        flip_c2[half_c2_q[b]][lane_c2_q[b]]  = flip_c2_q[b];
      end
    end
  end

  // forced lanes in c3 take the strongest value of their pattern's hard decision
  logic [1:0][LANES-1:0] force_c3_q;
  logic [1:0][LANES-1:0] flip_c3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_c3_q <= '0;
      flip_c3_q  <= '0;
    end else begin
      force_c3_q <= force_c2;
      flip_c3_q  <= flip_c2;
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (force_c3_q[h][l]) begin
          rd_data_o[h][l] = (rd_data_i[h][l][CH_W-1] ^ flip_c3_q[h][l]) ? LLR_NEG : LLR_POS;
        end else begin
          rd_data_o[h][l] = rd_data_i[h][l];
        end
      end
    end
  end

`ifdef PCP_ASSERTIONS_ON
  // the read and its ranked set carried to c3, to check every lane against the rule
  logic                  rd_en_c2_q;
  logic                  rd_en_c3_q;
  logic [CH_ADDR_W-1:0]  addr_c2_q;
  logic [CH_ADDR_W-1:0]  addr_c3_q;
  stage_t                n_c2_q;
  stage_t                n_c3_q;
  chase_tag_t            tag_c2_q;
  chase_tag_t            tag_c3_q;
  chase_rank_t           rank_c2_q;
  chase_rank_t           rank_c3_q;
  logic [1:0][LANES-1:0] ranked;
  logic                  lanes_by_rule;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_c2_q <= 1'b0;
      rd_en_c3_q <= 1'b0;
      addr_c2_q  <= '0;
      addr_c3_q  <= '0;
      n_c2_q     <= '0;
      n_c3_q     <= '0;
      tag_c2_q   <= '0;
      tag_c3_q   <= '0;
      rank_c2_q  <= '0;
      rank_c3_q  <= '0;
    end else begin
      rd_en_c2_q <= rd_en_i;
      rd_en_c3_q <= rd_en_c2_q;
      addr_c2_q  <= rd_addr_i;
      addr_c3_q  <= addr_c2_q;
      n_c2_q     <= rd_n_log2_i;
      n_c3_q     <= n_c2_q;
      tag_c2_q   <= rd_tag_i;
      tag_c3_q   <= tag_c2_q;
      rank_c2_q  <= rank_i[rd_buf_i];
      rank_c3_q  <= rank_c2_q;
    end
  end

  // codeword position of every lane, ranked when one of the first t entries names it
  always_comb begin
    lanes_by_rule = 1'b1;
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        ch_pos_t         half_size;
        ch_pos_t         offset;
        ch_pos_t         pos;
        logic [CH_W-1:0] expect_llr;
        half_size    = ch_pos_t'(1) << (n_c3_q - 1'b1);
        offset       = ch_pos_t'({addr_c3_q, LANES_LOG2'(l)});
        pos          = (h == 1) ? (half_size | offset) : offset;
        ranked[h][l] = 1'b0;
        expect_llr   = rd_data_i[h][l];
        for (int unsigned b = 0; b < CHASE_T_MAX; b++) begin
          if (rd_en_c3_q && tag_c3_q.en && b < 32'(tag_c3_q.t) && offset < half_size
              && rank_c3_q[b] == pos) begin
            ranked[h][l] = 1'b1;
            expect_llr = (rd_data_i[h][l][CH_W-1] ^ tag_c3_q.j[b]) ? LLR_NEG : LLR_POS;
          end
        end
        if (rd_data_o[h][l] != expect_llr || force_c3_q[h][l] != ranked[h][l]) begin
          lanes_by_rule = 1'b0;
        end
      end
    end
  end

  `PCP_ASSERT(lanes_by_rule_a, lanes_by_rule, clk_i, rst_ni)
  `PCP_ASSERT(override_tagged_only_a, force_c3_q == '0 || (rd_en_c3_q && tag_c3_q.en), clk_i,
              rst_ni)
  `PCP_ASSERT(override_within_t_a, $countones(force_c3_q) <= 32'(tag_c3_q.t), clk_i, rst_ni)
`endif

  `PCP_ASSERT_KNOWN(force_known_a, force_c3_q, clk_i, rst_ni)
  `PCP_COVER(override_c, force_c3_q != '0, clk_i, rst_ni)
  `PCP_COVER(override_upper_half_c, force_c3_q[1] != '0, clk_i, rst_ni)
  `PCP_COVER(override_six_c, $countones(force_c3_q) == CHASE_T_MAX, clk_i, rst_ni)

endmodule

// the assertions' disable iff is reported as a synchronous use of the reset
/* verilator lint_off SYNCASYNCNET */

module pcp_chase_props
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            rd_en_i,
  input  logic                            rd_buf_i,
  input  logic [CH_ADDR_W-1:0]            rd_addr_i,
  input  stage_t                          rd_n_log2_i,
  input  chase_tag_t                      rd_tag_i,
  input  chase_rank_t [1:0]               rank_i,
  input  logic [1:0][LANES-1:0][CH_W-1:0] rd_data_i,
  output logic [1:0][LANES-1:0]           changed_o,
  output logic                            tagged_o
);

  localparam logic [CH_W-1:0] LLR_POS = CH_W'(CH_SAT);
  localparam logic [CH_W-1:0] LLR_NEG = CH_W'(-CH_SAT);

  logic [1:0][LANES-1:0][CH_W-1:0] rd_data;

  pcp_chase u_chase (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_en_i     (rd_en_i),
    .rd_buf_i    (rd_buf_i),
    .rd_addr_i   (rd_addr_i),
    .rd_n_log2_i (rd_n_log2_i),
    .rd_tag_i    (rd_tag_i),
    .rank_i      (rank_i),
    .rd_data_i   (rd_data_i),
    .rd_data_o   (rd_data)
  );

  // the read as issued, two cycles on, when its data returns
  logic [1:0]                  en_q;
  logic [1:0]                  buf_q;
  logic [1:0][CH_ADDR_W-1:0]   addr_q;
  stage_t [1:0]                n_q;
  chase_tag_t [1:0]            tag_q;
  chase_rank_t [1:0][1:0]      rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q   <= '0;
      buf_q  <= '0;
      addr_q <= '0;
      n_q    <= '0;
      tag_q  <= '0;
      rank_q <= '0;
    end else begin
      en_q   <= {en_q[0], rd_en_i};
      buf_q  <= {buf_q[0], rd_buf_i};
      addr_q <= {addr_q[0], rd_addr_i};
      n_q    <= {n_q[0], rd_n_log2_i};
      tag_q  <= {tag_q[0], rd_tag_i};
      rank_q <= {rank_q[0], rank_i};
    end
  end

  // each lane by the rule: a ranked position of the read's own buffer within the first t
  // takes +31 or -31, its hard decision inverted where bit b of j is set, and the rest pass
  logic [1:0][LANES-1:0][CH_W-1:0] expect_data;
  logic [1:0][LANES-1:0]           own_ranked;
  logic [1:0][LANES-1:0]           other_ranked;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        ch_pos_t half_size;
        ch_pos_t offset;
        ch_pos_t pos;
        half_size = ch_pos_t'(1) << (n_q[1] - 1'b1);
        offset    = ch_pos_t'({addr_q[1], LANES_LOG2'(l)});
        pos       = (h == 1) ? (half_size | offset) : offset;
        expect_data[h][l]  = rd_data_i[h][l];
        own_ranked[h][l]   = 1'b0;
        other_ranked[h][l] = 1'b0;
        for (int unsigned b = 0; b < CHASE_T_MAX; b++) begin
          if (en_q[1] && tag_q[1].en && b < 32'(tag_q[1].t) && offset < half_size) begin
            if (rank_q[1][buf_q[1]][b] == pos) begin
              own_ranked[h][l]  = 1'b1;
              expect_data[h][l] = (rd_data_i[h][l][CH_W-1] ^ tag_q[1].j[b]) ? LLR_NEG : LLR_POS;
            end
            if (rank_q[1][!buf_q[1]][b] == pos) begin
              other_ranked[h][l] = 1'b1;
            end
          end
        end
        changed_o[h][l] = (rd_data[h][l] != rd_data_i[h][l]);
      end
    end
  end

  assign tagged_o = en_q[1] && tag_q[1].en;

  // the front end ranks distinct positions, and the proof reads at N = 32, where one word holds
  // each half
  logic ranks_distinct;

  always_comb begin
    ranks_distinct = 1'b1;
    for (int unsigned b = 0; b < CHASE_T_MAX; b++) begin
      for (int unsigned c = 0; c < b; c++) begin
        if (rank_i[rd_buf_i][b] == rank_i[rd_buf_i][c]) begin
          ranks_distinct = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m : assume property (@(posedge clk_i) started_q || !rst_ni);
`endif

  read_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !rd_en_i || (rd_n_log2_i == stage_t'(N_MIN_LOG2) && rd_addr_i == '0));
  ranks_m : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !rd_en_i || ranks_distinct);

  lanes_by_rule_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_data == expect_data);
  only_ranked_changed_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (changed_o & ~own_ranked) == '0);
  untagged_read_kept_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tagged_o || changed_o == '0);
  other_buffer_kept_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (changed_o & other_ranked & ~own_ranked) == '0);
  within_t_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(changed_o) <= 32'(tag_q[1].t));

  changed_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    changed_o[0] != '0 && changed_o[1] != '0);
  six_changed_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(changed_o) == CHASE_T_MAX);
  short_code_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    tagged_o && n_q[1] == stage_t'(N_MIN_LOG2) && changed_o[1] != '0);
  other_buffer_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    tagged_o && (other_ranked & ~own_ranked) != '0);

endmodule

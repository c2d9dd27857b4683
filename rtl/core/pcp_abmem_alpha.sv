`include "pcp_assert.svh"

module pcp_abmem_alpha
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  // each unit reads only the beat fields that concern it
  // verilator lint_off UNUSEDSIGNAL
  input  beat_ctl_t beat_c1_i,
  input  beat_ctl_t beat_c2_i,
  input  beat_ctl_t beat_c3_i,
  input  beat_ctl_t beat_c4_i,
  // verilator lint_on UNUSEDSIGNAL

  input  logic      list_on_i,

  // alpha operands in c3
  output llr_vec_t  sram_a_o,
  output llr_vec_t  sram_b_o,
  output llr_vec_t  reg_a_o,
  output llr_vec_t  reg_b_o,

  // alpha results, registers in c3 and sram in c4
  input  llr_vec_t  res_i,
  input  llr_vec_t  res_q_i
);

  localparam int unsigned LL = LANES_LOG2;

  function automatic int unsigned areg_off(input int unsigned stage);
    return (1 << stage) - 2;
  endfunction

  // slot of group k of a packed beat whose first slot is base, 2^group_log2 groups a beat
  function automatic path_t group_slot(input path_t base, input int unsigned group_log2,
                                       input path_t group);
    if (group_log2 >= PATH_W) begin
      return group;
    end
    return ((base >> group_log2) << group_log2) | group;
  endfunction

  // slot p of a packed write, at 2^group_log2 groups a beat
  function automatic logic group_of_beat(input int unsigned slot, input path_t path,
                                         input path_t span, input int unsigned group_log2);
    int unsigned group;
    logic        same_beat;
    group     = (group_log2 >= PATH_W) ? slot : slot % (1 << group_log2);
    same_beat = (group_log2 >= PATH_W) || ((slot >> group_log2) == (32'(path) >> group_log2));
    return same_beat && (group <= 32'(span));
  endfunction

  // alpha half banks, the sequencer folds the slot into both addresses
  logic [LANES*ALPHA_W-1:0] bank_rd[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_alpha_bank
    pcp_ram_1r1w #(
      .DEPTH   (A_DEPTH),
      .WIDTH   (LANES * ALPHA_W),
      .OUT_REG (1'b1)
    ) u_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (beat_c4_i.valid && beat_c4_i.wr_sram && (beat_c4_i.wr_bank == 1'(bank))),
      .wr_addr_i (beat_c4_i.wr_addr),
      .wr_data_i (res_q_i),
      .rd_en_i   (beat_c1_i.valid && beat_c1_i.src == SRC_SRAM),
      .rd_addr_i (A_ADDR_W'(beat_c1_i.rd_addr)),
      .rd_data_o (bank_rd[bank])
    );
  end

  assign sram_a_o = bank_rd[0];
  assign sram_b_o = bank_rd[1];

  // alpha registers of nodes of length 64 and below, one set per slot. The array is packed
  // because the slots together exceed the largest memory that synthesis infers.
  llr_t  [L_MAX-1:0][AREG_VALUES-1:0] areg_q;
  path_t                              wr_slot;
  path_t                              rd_slot_q;

  assign wr_slot = list_on_i ? beat_c3_i.path : '0;

  // slot of the c3 read, taken in c2 so that the 32-way slot select is the first gate level of c3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= '0;
    end else begin
      rd_slot_q <= list_on_i ? beat_c2_i.rd_slot : '0;
    end
  end

  // slots written by the beat, per child stage: the own slot, or one slot per group when packed
  logic [SMALL_MAX:1][L_MAX-1:0] wr_slots;

  always_comb begin
    wr_slots = '0;
    for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (beat_c3_i.pack) begin
          wr_slots[s][p] = (s + 1 <= LL) &&
            group_of_beat(p, beat_c3_i.path, beat_c3_i.span, LL - s);
        end else begin
          wr_slots[s][p] = (wr_slot == path_t'(p));
        end
      end
    end
  end

  // group k of a packed beat takes lanes k * 2^s and up of the result
  always_ff @(posedge clk_i) begin
    if (beat_c3_i.valid && beat_c3_i.wr_reg) begin
      for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
        if (beat_c3_i.stage == stage_t'(s + 1)) begin
          for (int unsigned p = 0; p < L_MAX; p++) begin
            if (wr_slots[s][p]) begin
              for (int unsigned e = 0; e < (1 << s); e++) begin
                if (beat_c3_i.pack) begin
                  areg_q[p][areg_off(s)+e] <= res_i[((p<<s)+e)%LANES];
                end else if ((1 << s) <= LANES || (e / LANES) == 32'(beat_c3_i.word)) begin
                  areg_q[p][areg_off(s)+e] <= res_i[e%LANES];
                end
              end
            end
          end
        end
      end
    end
  end

  // Lanes above the first group read only in a packed beat. Their slot keeps the low bits of
  // its group, so each such lane selects among the slots of one group position.
  always_comb begin
    reg_a_o = '0;
    reg_b_o = '0;
    for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
      if (beat_c3_i.stage == stage_t'(s)) begin
        for (int unsigned j = 0; j < LANES; j++) begin
          if (j < (1 << (s - 1))) begin
            for (int unsigned w = 0; w * LANES < (1 << (s - 1)); w++) begin
              if ((1 << (s - 1)) <= LANES || 32'(beat_c3_i.word) == w) begin
                reg_a_o[j] = areg_q[rd_slot_q][areg_off(s)+w*LANES+j];
                reg_b_o[j] = areg_q[rd_slot_q][areg_off(s)+(1<<(s-1))+w*LANES+j];
              end
            end
          end else if (s <= LL && beat_c3_i.pack && (j >> (s - 1)) < L_MAX) begin
            reg_a_o[j] = areg_q[group_slot(
                rd_slot_q, LL + 1 - s, path_t'(j >> (s - 1))
            )][areg_off(s)+j%(1<<(s-1))];
            reg_b_o[j] = areg_q[group_slot(
                rd_slot_q, LL + 1 - s, path_t'(j >> (s - 1))
            )][areg_off(s)+(1<<(s-1))+j%(1<<(s-1))];
          end
        end
      end
    end
  end

  // register writes come from stages 2 to 7, register reads from stages 1 to 6
  logic reg_write_stage;
  logic reg_read_stage;

  assign reg_write_stage = beat_c3_i.stage >= stage_t'(2)
                           && beat_c3_i.stage <= stage_t'(SMALL_MAX + 1);
  assign reg_read_stage  = beat_c3_i.stage >= stage_t'(1) && beat_c3_i.stage <= stage_t'(SMALL_MAX);

  `PCP_ASSERT(areg_slot_of_beat_a,
              !beat_c3_i.valid || rd_slot_q == (list_on_i ? beat_c3_i.rd_slot : '0), clk_i, rst_ni)
  `PCP_ASSERT(areg_write_stage_a, !(beat_c3_i.valid && beat_c3_i.wr_reg) || reg_write_stage, clk_i,
              rst_ni)
  `PCP_ASSERT(areg_read_stage_a, !(beat_c3_i.valid && beat_c3_i.src == SRC_REG) || reg_read_stage,
              clk_i, rst_ni)
  `PCP_ASSERT(alpha_write_range_a,
              !(beat_c4_i.valid && beat_c4_i.wr_sram) || 32'(beat_c4_i.wr_addr) < A_WORDS, clk_i,
              rst_ni)
  `PCP_COVER(areg_read_high_slot_c,
             beat_c3_i.valid && beat_c3_i.src == SRC_REG && 32'(rd_slot_q) >= 16, clk_i, rst_ni)
  `PCP_COVER(areg_write_high_slot_c, beat_c3_i.valid && beat_c3_i.wr_reg && 32'(wr_slot) >= 16,
             clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // A packed beat reads and writes slots path to path + span, group k in slot path + k, and
  // nothing else. The slots are counted here apart from the selects above.
  logic [L_MAX-1:0] beat_slots;
  logic             read_groups_own;
  logic             write_groups_own;

  always_comb begin
    beat_slots = '0;
    for (int unsigned k = 0; k < L_MAX; k++) begin
      if (k <= 32'(beat_c3_i.span) && 32'(beat_c3_i.path) + k < L_MAX) begin
        beat_slots[32'(beat_c3_i.path)+k] = 1'b1;
      end
    end

    read_groups_own = (rd_slot_q == beat_c3_i.path);
    for (int unsigned s = 1; s <= LL; s++) begin
      for (int unsigned k = 1; k < L_MAX && k < (LANES >> (s - 1)); k++) begin
        if (beat_c3_i.stage == stage_t'(s) && k <= 32'(beat_c3_i.span) && 32'(group_slot(
            rd_slot_q, LL + 1 - s, path_t'(k)
          )) != 32'(beat_c3_i.path) + k) begin
          read_groups_own = 1'b0;
        end
      end
    end

    write_groups_own = 1'b1;
    for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
      if (beat_c3_i.stage == stage_t'(s + 1) && wr_slots[s] != beat_slots) begin
        write_groups_own = 1'b0;
      end
    end
  end

  `PCP_ASSERT(pack_areg_read_slots_a,
              !(beat_c3_i.valid && beat_c3_i.pack && beat_c3_i.src == SRC_REG) || read_groups_own,
              clk_i, rst_ni)
  `PCP_ASSERT(pack_areg_write_slots_a,
              !(beat_c3_i.valid && beat_c3_i.pack && beat_c3_i.wr_reg) || write_groups_own, clk_i,
              rst_ni)
  `PCP_ASSERT(
    pack_no_sram_a,
    !(beat_c3_i.valid && beat_c3_i.pack && (beat_c3_i.wr_sram || beat_c3_i.src == SRC_SRAM)),
    clk_i, rst_ni)

  // an unpacked read leaves the lanes outside the node's half at zero
  logic [LANES-1:0] read_lanes;
  logic [LANES-1:0] outside_zero;

  always_comb begin
    read_lanes = half_lanes(beat_c3_i.stage);
    for (int unsigned j = 0; j < LANES; j++) begin
      outside_zero[j] = read_lanes[j] || (reg_a_o[j] == '0 && reg_b_o[j] == '0);
    end
  end

  `PCP_ASSERT(
    areg_outside_lanes_zero_a,
    !(beat_c3_i.valid && !beat_c3_i.pack && beat_c3_i.src == SRC_REG) || outside_zero == '1, clk_i,
    rst_ni)

  for (genvar s = 1; s <= LL; s++) begin : g_pack_cover
    `PCP_COVER(pack_areg_read_c,
               beat_c3_i.valid && beat_c3_i.pack && beat_c3_i.src == SRC_REG
               && beat_c3_i.stage == stage_t'(s) && beat_c3_i.span != '0,
               clk_i, rst_ni)
    if (s >= 2) begin : g_write
      `PCP_COVER(pack_areg_write_c,
                 beat_c3_i.valid && beat_c3_i.pack && beat_c3_i.wr_reg
                 && beat_c3_i.stage == stage_t'(s) && beat_c3_i.span != '0,
                 clk_i, rst_ni)
    end
  end
`endif

endmodule

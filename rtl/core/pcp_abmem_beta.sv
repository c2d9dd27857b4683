`include "pcp_assert.svh"

module pcp_abmem_beta
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // read of a spine in c1: list size, word, logical stages and the slot of each
  input  list_log2_t                    rd_list_i,
  input  word_t                         rd_word_i,
  input  logic [STAGES-1:0]             rd_en_l_i,
  input  logic [STAGES-1:0]             rd_en_r_i,
  input  path_t [STAGES-1:0]            rd_bl_i,
  input  path_t                         rd_br_i,

  // register stages are read in c3, with the slots and word of the same read; only stages
  // wider than a word read the word
  input  path_t [SMALL_MAX:0]           reg_bl_i,
  input  path_t                         reg_br_i,
  // verilator lint_off UNUSEDSIGNAL
  input  word_t                         reg_word_i,
  // verilator lint_on UNUSEDSIGNAL

  // a packed read takes the slot of each lane's group at every register stage
  input  logic                          reg_pack_i,
  input  path_t [LANES-1:0]             reg_lane_slot_i,

  // one word of every stage in c3, register stages by logical stage, sram stages by bank
  output logic [STAGES-1:0][LANES-1:0]  bl_word_o,
  output logic [STAGES-1:0][LANES-1:0]  br_word_o,

  // partial sums into the slot of the writing path, or per group of a packed write
  input  list_log2_t                    wr_list_i,
  input  path_t                         wr_slot_i,
  input  bwr_t                          bwr_i,
  output logic [SMALL_MAX:0][L_MAX-1:0] wr_slots_o
);

  localparam int unsigned SRAM_MIN = SMALL_MAX + 1;
  localparam int unsigned LL = LANES_LOG2;

  function automatic int unsigned breg_off(input int unsigned stage);
    return (1 << stage) - 1;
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

  // a word of one slot's logical stage in the bank that holds it, slot bits above the word
  function automatic word_t bank_word(input int unsigned stage, input int unsigned slot_bits,
                                      input path_t slot, input word_t word);
    word_t slot_part;
    word_t word_part;
    slot_part = word_t'(slot) & word_t'((1 << slot_bits) - 1);
    word_part = word & word_t'((1 << (stage - LL)) - 1);
    return (slot_part << (stage - LL)) | word_part;
  endfunction

  // logical stage s of a slot sits in bank s + list_log2, one slot region after the other
  for (genvar bank = SRAM_MIN; bank < STAGES; bank++) begin : g_bank
    localparam int unsigned WORDS = 1 << (bank - LL);
    localparam int unsigned ADDR_W = bank - LL;

    logic              rd_en_l;
    logic              rd_en_r;
    logic [ADDR_W-1:0] rd_addr_l;
    logic [ADDR_W-1:0] rd_addr_r;
    logic              wr_en_l;
    logic              wr_en_r;
    logic [ADDR_W-1:0] wr_addr;

    always_comb begin
      rd_en_l   = 1'b0;
      rd_en_r   = 1'b0;
      rd_addr_l = '0;
      rd_addr_r = '0;
      wr_en_l   = 1'b0;
      wr_en_r   = 1'b0;
      wr_addr   = '0;
      for (int unsigned k = 0; k <= L_MAX_LOG2; k++) begin
        if (bank >= SRAM_MIN + k) begin
          if (rd_list_i == list_log2_t'(k)) begin
            rd_en_l   = rd_en_l_i[bank-k];
            rd_en_r   = rd_en_r_i[bank-k];
            rd_addr_l = ADDR_W'(bank_word(bank - k, k, rd_bl_i[bank-k], rd_word_i));
            rd_addr_r = ADDR_W'(bank_word(bank - k, k, rd_br_i, rd_word_i));
          end
          if (wr_list_i == list_log2_t'(k)) begin
            wr_en_l = bwr_i.valid_l && (bwr_i.stage == stage_t'(bank - k));
            wr_en_r = bwr_i.valid_r && (bwr_i.stage == stage_t'(bank - k));
            wr_addr = ADDR_W'(bank_word(bank - k, k, wr_slot_i, word_t'(bwr_i.word)));
          end
        end
      end
    end

    pcp_ram_1r1w #(
      .DEPTH   (WORDS),
      .WIDTH   (LANES),
      .OUT_REG (1'b1)
    ) u_left (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (wr_en_l),
      .wr_addr_i (wr_addr),
      .wr_data_i (bwr_i.data_l),
      .rd_en_i   (rd_en_l),
      .rd_addr_i (rd_addr_l),
      .rd_data_o (bl_word_o[bank])
    );

    pcp_ram_1r1w #(
      .DEPTH   (WORDS),
      .WIDTH   (LANES),
      .OUT_REG (1'b1)
    ) u_right (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (wr_en_r),
      .wr_addr_i (wr_addr),
      .wr_data_i (bwr_i.data_r),
      .rd_en_i   (rd_en_r),
      .rd_addr_i (rd_addr_r),
      .rd_data_o (br_word_o[bank])
    );
  end

  // stages 0 to 6 in registers, one set of each kind per slot
  logic [BREG_BITS-1:0] bl_reg_q [L_MAX];
  logic [BREG_BITS-1:0] br_reg_q [L_MAX];

  // slots a write reaches, per stage: the own slot, or one slot per group when packed
  always_comb begin
    wr_slots_o = '0;
    for (int unsigned s = 0; s <= SMALL_MAX; s++) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (bwr_i.stage == stage_t'(s) && (bwr_i.valid_l || bwr_i.valid_r)) begin
          if (bwr_i.pack) begin
            wr_slots_o[s][p] = (s < LL) && group_of_beat(p, bwr_i.path, bwr_i.span, LL - s);
          end else begin
            wr_slots_o[s][p] = (wr_slot_i == path_t'(p));
          end
        end
      end
    end
  end

  // group k of a packed write takes lanes k * 2^s and up
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s <= SMALL_MAX && s < STAGES; s++) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (wr_slots_o[s][p]) begin
          for (int unsigned e = 0; e < (1 << s); e++) begin
            if (bwr_i.pack) begin
              if (bwr_i.valid_l) begin
                bl_reg_q[p][breg_off(s)+e] <= bwr_i.data_l[((p<<s)+e)%LANES];
              end
              if (bwr_i.valid_r) begin
                br_reg_q[p][breg_off(s)+e] <= bwr_i.data_r[((p<<s)+e)%LANES];
              end
            end else if ((1 << s) <= LANES || (e / LANES) == 32'(bwr_i.word)) begin
              if (bwr_i.valid_l) begin
                bl_reg_q[p][breg_off(s)+e] <= bwr_i.data_l[e%LANES];
              end
              if (bwr_i.valid_r) begin
                br_reg_q[p][breg_off(s)+e] <= bwr_i.data_r[e%LANES];
              end
            end
          end
        end
      end
    end
  end

  // expand a stage register of the selected slot to one word
  for (genvar s = 0; s <= SMALL_MAX && s < STAGES; s++) begin : g_small
    localparam int unsigned SIZE = 1 << s;

    logic [SIZE-1:0] stage_l;
    logic [SIZE-1:0] stage_r;

    assign stage_l = bl_reg_q[reg_bl_i[s]][breg_off(s)+:SIZE];
    assign stage_r = br_reg_q[reg_br_i][breg_off(s)+:SIZE];

    if (4 * SIZE <= LANES) begin : g_pack
      // a packed consumer of stage m reads stages up to m - 2, and m is at most LANES_LOG2
      for (genvar j = 0; j < LANES; j++) begin : g_lane
        logic pack_l;
        logic pack_r;

        assign pack_l          = bl_reg_q[reg_lane_slot_i[j]][breg_off(s)+j%SIZE];
        assign pack_r          = br_reg_q[reg_lane_slot_i[j]][breg_off(s)+j%SIZE];
        assign bl_word_o[s][j] = reg_pack_i ? pack_l : stage_l[j%SIZE];
        assign br_word_o[s][j] = reg_pack_i ? pack_r : stage_r[j%SIZE];
      end
    end else if (SIZE <= LANES) begin : g_repeat
      for (genvar j = 0; j < LANES; j++) begin : g_lane
        assign bl_word_o[s][j] = stage_l[j%SIZE];
        assign br_word_o[s][j] = stage_r[j%SIZE];
      end
    end else begin : g_select
      localparam int unsigned WORDS = SIZE / LANES;

      logic [$clog2(WORDS)-1:0] word;

      assign word = $clog2(WORDS)'(reg_word_i);

      for (genvar j = 0; j < LANES; j++) begin : g_lane
        logic [WORDS-1:0] bits_l;
        logic [WORDS-1:0] bits_r;

        for (genvar w = 0; w < WORDS; w++) begin : g_word
          assign bits_l[w] = stage_l[w*LANES+j];
          assign bits_r[w] = stage_r[w*LANES+j];
        end

        assign bl_word_o[s][j] = bits_l[word];
        assign br_word_o[s][j] = bits_r[word];
      end
    end
  end

  // a stage held in a bank of this build, and a read or write there of the own slot region
  logic rd_inside;
  logic wr_inside;

  always_comb begin
    rd_inside = 1'b1;
    for (int unsigned s = SRAM_MIN; s < STAGES; s++) begin
      rd_inside = rd_inside && !((rd_en_l_i[s] || rd_en_r_i[s]) && s + 32'(rd_list_i) >= STAGES);
    end
  end

  assign wr_inside = !(bwr_i.valid_l || bwr_i.valid_r) || bwr_i.stage <= stage_t'(SMALL_MAX)
                     || 32'(bwr_i.stage) + 32'(wr_list_i) < STAGES;

  `PCP_ASSERT(beta_read_bank_a, rd_inside, clk_i, rst_ni)
  `PCP_ASSERT(beta_write_bank_a, wr_inside, clk_i, rst_ni)
  `PCP_ASSERT(beta_read_list_a,
              (rd_en_l_i == '0 && rd_en_r_i == '0) || 32'(rd_list_i) <= L_MAX_LOG2, clk_i, rst_ni)
  `PCP_ASSERT(beta_write_list_a, !(bwr_i.valid_l || bwr_i.valid_r) || 32'(wr_list_i) <= L_MAX_LOG2,
              clk_i, rst_ni)
  `PCP_COVER(beta_top_read_l16_c, rd_list_i == list_log2_t'(4) && rd_en_l_i[STAGES-1-4], clk_i,
             rst_ni)
  `PCP_COVER(beta_top_read_l32_c, rd_list_i == list_log2_t'(5) && rd_en_l_i[STAGES-1-5], clk_i,
             rst_ni)
  `PCP_COVER(beta_top_write_l32_c,
             wr_list_i == list_log2_t'(5) && bwr_i.valid_r && 32'(bwr_i.stage) == STAGES - 1 - 5,
             clk_i, rst_ni)
  `PCP_ASSERT(beta_pack_write_regs_a,
              !(bwr_i.pack && (bwr_i.valid_l || bwr_i.valid_r)) || 32'(bwr_i.stage) < LL, clk_i,
              rst_ni)
  for (genvar s = 0; s < LL; s++) begin : g_pack_cover
    `PCP_COVER(beta_pack_write_c,
               bwr_i.pack && bwr_i.valid_l && bwr_i.stage == stage_t'(s) && bwr_i.span != '0, clk_i,
               rst_ni)
  end
  `PCP_COVER(
    beta_reg_write_high_slot_c,
    (bwr_i.valid_l || bwr_i.valid_r) && bwr_i.stage <= stage_t'(SMALL_MAX) && 32'(wr_slot_i) >= 16,
    clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_abmem
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // each unit reads only the beat fields that concern it
  // verilator lint_off UNUSEDSIGNAL
  input  beat_ctl_t            beat_c1_i,
  input  beat_ctl_t            beat_c2_i,
  input  beat_ctl_t            beat_c3_i,
  input  beat_ctl_t            beat_c4_i,
  // verilator lint_on UNUSEDSIGNAL

  // alpha operands in c3
  output llr_vec_t             sram_a_o,
  output llr_vec_t             sram_b_o,
  output llr_vec_t             reg_a_o,
  output llr_vec_t             reg_b_o,

  // alpha results, registers in c3 and sram in c4
  input  llr_vec_t             res_i,
  input  llr_vec_t             res_q_i,

  // partial sums of the node decoders, state of the last leaf, left-child beta in c3
  input  bwr_t                 bwr_i,
  input  logic                 rep_sign_i,
  input  flip_t                flip_i,
  output logic [LANES-1:0]     beta_o,

  // codeword port
  input  logic                 cw_latch_i,
  input  stage_t               cw_n_i,
  input  spine_t               cw_spine_i,
  input  logic                 cw_rd_en_i,
  input  logic [CW_ADDR_W-1:0] cw_rd_addr_i,
  output logic [LANES-1:0]     cw_rd_data_o,
  output logic                 cw_active_o
);

  localparam int unsigned SRAM_MIN = SMALL_MAX + 1;
  localparam int unsigned LL = LANES_LOG2;

  function automatic int unsigned areg_off(input int unsigned stage);
    return (1 << stage) - 2;
  endfunction

  function automatic int unsigned breg_off(input int unsigned stage);
    return (1 << stage) - 1;
  endfunction

  // alpha half banks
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

  // alpha registers of nodes of length 64 and below
  llr_t areg_q[AREG_VALUES];

  always_ff @(posedge clk_i) begin
    if (beat_c3_i.valid && beat_c3_i.wr_reg) begin
      for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
        if (beat_c3_i.stage == stage_t'(s + 1)) begin
          for (int unsigned e = 0; e < (1 << s); e++) begin
            if ((1 << s) <= LANES || (e / LANES) == 32'(beat_c3_i.word)) begin
              areg_q[areg_off(s)+e] <= res_i[e%LANES];
            end
          end
        end
      end
    end
  end

  always_comb begin
    reg_a_o = '0;
    reg_b_o = '0;
    for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
      if (beat_c3_i.stage == stage_t'(s)) begin
        for (int unsigned j = 0; j < LANES; j++) begin
          if (j < (1 << (s - 1))) begin
            for (int unsigned w = 0; w * LANES < (1 << (s - 1)); w++) begin
              if ((1 << (s - 1)) <= LANES || 32'(beat_c3_i.word) == w) begin
                reg_a_o[j] = areg_q[areg_off(s) + w * LANES + j];
                reg_b_o[j] = areg_q[areg_off(s) + (1 << (s - 1)) + w * LANES + j];
              end
            end
          end
        end
      end
    end
  end

  // partial sums, one left-child bank and one right-leaf bank per stage
  typedef struct packed {
    logic              valid;
    logic              cw;
    word_t             word;
    logic [STAGES-1:0] en_l;
    logic [STAGES-1:0] en_r;
    logic              rep;
    logic              spc;
    logic [LANES-1:0]  lanes;
  } spine_ctl_t;

  typedef struct packed {
    logic [STAGES-1:0] en_l;
    logic [STAGES-1:0] en_r;
  } stage_en_t;

  stage_en_t            en_cons;
  stage_en_t            en_cw;
  logic [LANES-1:0]     bl_word [STAGES];
  logic [LANES-1:0]     br_word [STAGES];
  logic [BREG_BITS-1:0] bl_reg_q;
  logic [BREG_BITS-1:0] br_reg_q;

  spine_ctl_t           ctl_q;
  logic                 cw_q1;
  word_t                cw_word_q1;

  stage_t               cw_n_q;
  spine_t               cw_spine_q;
  logic                 cw_rep_q;
  flip_t                cw_flip_q;

  bwr_t                 bwr;
  logic [LANES-1:0]     acc;
  logic [LANES-1:0]     cw_data_q;
  logic                 rep_sign;
  flip_t                flip;

  // stages lo to hi of the spine, each left beta only where the word lies in its left half
  function automatic stage_en_t stage_en(input logic valid, input word_t word, input stage_t hi,
                                         input spine_t spine);
    stage_en_t en;
    for (int unsigned s = 0; s < STAGES; s++) begin
      en.en_l[s] = valid && (stage_t'(s) >= spine.lo) && (stage_t'(s) <= hi);
      if (s >= LL) begin
        en.en_l[s] = en.en_l[s] && !word[s-LL];
      end
      en.en_r[s] = valid && (stage_t'(s) == spine.lo) && (spine.tail inside {TAIL_MEM, TAIL_SPC});
    end
    return en;
  endfunction

  function automatic spine_ctl_t spine_ctl(input logic valid, input logic cw, input word_t word,
                                           input stage_t hi, input spine_t spine,
                                           input stage_t top);
    spine_ctl_t ctl;
    stage_en_t  en;
    en         = stage_en(valid, word, hi, spine);
    ctl.valid  = valid;
    ctl.cw     = cw;
    ctl.word   = word;
    ctl.en_l   = en.en_l;
    ctl.en_r   = en.en_r;
    ctl.rep    = (spine.tail == TAIL_REP);
    ctl.spc    = (spine.tail == TAIL_SPC);
    for (int unsigned j = 0; j < LANES; j++) begin
      ctl.lanes[j] = (top >= stage_t'(LL)) || (j < (1 << top));
    end
    return ctl;
  endfunction

  // sram reads, in c1 of a consumer and at once for the codeword port
  always_comb begin
    en_cons = stage_en(beat_c1_i.valid && beat_c1_i.op == OP_G, word_t'(beat_c1_i.word),
                       beat_c1_i.stage - stage_t'(2), beat_c1_i.spine);
    en_cw   = stage_en(cw_rd_en_i, word_t'(cw_rd_addr_i), cw_n_q - 1'b1, cw_spine_q);
  end

  for (genvar s = SRAM_MIN; s < STAGES; s++) begin : g_beta_bank
    localparam int unsigned WORDS = 1 << (s - LL);

    logic                     rd_en_l;
    logic                     rd_en_r;
    logic [$clog2(WORDS)-1:0] rd_addr;

    assign rd_en_l = cw_rd_en_i ? en_cw.en_l[s] : en_cons.en_l[s];
    assign rd_en_r = cw_rd_en_i ? en_cw.en_r[s] : en_cons.en_r[s];
    assign rd_addr = cw_rd_en_i ? $clog2(WORDS)'(cw_rd_addr_i) : $clog2(WORDS)'(beat_c1_i.word);

    pcp_ram_1r1w #(
      .DEPTH   (WORDS),
      .WIDTH   (LANES),
      .OUT_REG (1'b1)
    ) u_left (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (bwr.valid_l && bwr.stage == stage_t'(s)),
      .wr_addr_i ($clog2(WORDS)'(bwr.word)),
      .wr_data_i (bwr.data_l),
      .rd_en_i   (rd_en_l),
      .rd_addr_i (rd_addr),
      .rd_data_o (bl_word[s])
    );

    pcp_ram_1r1w #(
      .DEPTH   (WORDS),
      .WIDTH   (LANES),
      .OUT_REG (1'b1)
    ) u_right (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (bwr.valid_r && bwr.stage == stage_t'(s)),
      .wr_addr_i ($clog2(WORDS)'(bwr.word)),
      .wr_data_i (bwr.data_r),
      .rd_en_i   (rd_en_r),
      .rd_addr_i (rd_addr),
      .rd_data_o (br_word[s])
    );
  end

  // spine control of the xor stage, c3 of a consumer and cycle 2 of a codeword read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_q1      <= 1'b0;
      cw_word_q1 <= '0;
      ctl_q      <= '0;
    end else begin
      cw_q1      <= cw_rd_en_i;
      cw_word_q1 <= word_t'(cw_rd_addr_i);
      if (cw_q1) begin
        ctl_q <= spine_ctl(1'b1, 1'b1, cw_word_q1, cw_n_q - 1'b1, cw_spine_q, cw_n_q);
      end else begin
        ctl_q <= spine_ctl(
          beat_c2_i.valid && beat_c2_i.op == OP_G,
          1'b0,
          word_t'(beat_c2_i.word),
          beat_c2_i.stage - stage_t'(2),
          beat_c2_i.spine,
          beat_c2_i.stage - 1'b1
        );
      end
    end
  end

  // small stages: expand a stage register to one word
  for (genvar s = 0; s <= SMALL_MAX && s < STAGES; s++) begin : g_beta_small
    localparam int unsigned SIZE = 1 << s;

    if (SIZE <= LANES) begin : g_repeat
      for (genvar j = 0; j < LANES; j++) begin : g_lane
        assign bl_word[s][j] = bl_reg_q[breg_off(s) + (j % SIZE)];
        assign br_word[s][j] = br_reg_q[breg_off(s) + (j % SIZE)];
      end
    end else begin : g_select
      localparam int unsigned WORDS = SIZE / LANES;

      logic [$clog2(WORDS)-1:0] word;

      assign word = $clog2(WORDS)'(ctl_q.word);

      for (genvar j = 0; j < LANES; j++) begin : g_lane
        logic [WORDS-1:0] bits_l;
        logic [WORDS-1:0] bits_r;

        for (genvar w = 0; w < WORDS; w++) begin : g_word
          assign bits_l[w] = bl_reg_q[breg_off(s) + w * LANES + j];
          assign bits_r[w] = br_reg_q[breg_off(s) + w * LANES + j];
        end

        assign bl_word[s][j] = bits_l[word];
        assign br_word[s][j] = bits_r[word];
      end
    end
  end

  // xor of the spine
  assign rep_sign = ctl_q.cw ? cw_rep_q : rep_sign_i;
  assign flip     = ctl_q.cw ? cw_flip_q : flip_i;

  always_comb begin
    acc = '0;
    for (int unsigned s = 0; s < STAGES; s++) begin
      for (int unsigned j = 0; j < LANES; j++) begin
        if (ctl_q.en_l[s] && (s >= LL || ((j >> s) & 1) == 0)) begin
          acc[j] = acc[j] ^ bl_word[s][j];
        end
        if (ctl_q.en_r[s]) begin
          acc[j] = acc[j] ^ br_word[s][j];
        end
      end
    end
    if (ctl_q.rep && rep_sign) begin
      acc = ~acc;
    end
    if (ctl_q.spc && flip.odd && ((ctl_q.word & flip.word_mask) == flip.word)) begin
      acc = acc ^ flip.lanes;
    end
  end

  assign beta_o = acc;

  // the g step stores the left-child beta it consumed
  always_comb begin
    bwr = bwr_i;
    if (beat_c3_i.valid && beat_c3_i.op == OP_G) begin
      bwr         = '0;
      bwr.valid_l = 1'b1;
      bwr.stage   = beat_c3_i.stage - 1'b1;
      bwr.word    = beat_c3_i.word;
      bwr.data_l  = acc;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s <= SMALL_MAX && s < STAGES; s++) begin
      for (int unsigned e = 0; e < (1 << s); e++) begin
        if (bwr.stage == stage_t'(s) && ((1 << s) <= LANES || (e / LANES) == 32'(bwr.word))) begin
          if (bwr.valid_l) begin
            bl_reg_q[breg_off(s)+e] <= bwr.data_l[e%LANES];
          end
          if (bwr.valid_r) begin
            br_reg_q[breg_off(s)+e] <= bwr.data_r[e%LANES];
          end
        end
      end
    end
  end

  // codeword port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_n_q     <= '0;
      cw_spine_q <= '0;
      cw_rep_q   <= 1'b0;
      cw_flip_q  <= '0;
    end else if (cw_latch_i) begin
      cw_n_q     <= cw_n_i;
      cw_spine_q <= cw_spine_i;
      cw_rep_q   <= rep_sign_i;
      cw_flip_q  <= flip_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_q.valid && ctl_q.cw) begin
      cw_data_q <= acc & ctl_q.lanes;
    end
  end

  assign cw_rd_data_o = cw_data_q;
  assign cw_active_o  = cw_rd_en_i || cw_q1 || (ctl_q.valid && ctl_q.cw);

  `PCP_ASSERT(cw_consumer_apart_a, !(cw_rd_en_i && beat_c1_i.valid && beat_c1_i.op == OP_G), clk_i,
              rst_ni)
  `PCP_ASSERT(cw_xor_apart_a, !(cw_q1 && beat_c2_i.valid && beat_c2_i.op == OP_G), clk_i, rst_ni)
  `PCP_ASSERT(beta_write_single_a,
              !(beat_c3_i.valid && beat_c3_i.op == OP_G && (bwr_i.valid_l || bwr_i.valid_r)),
              clk_i, rst_ni)
  `PCP_ASSERT(alpha_write_range_a,
              !(beat_c4_i.valid && beat_c4_i.wr_sram) || 32'(beat_c4_i.wr_addr) < A_WORDS, clk_i,
              rst_ni)
  `PCP_COVER(cw_read_c, cw_rd_en_i, clk_i, rst_ni)
  `PCP_COVER(spine_sibling_leaves_c, ctl_q.valid && !ctl_q.cw && (ctl_q.en_l & ctl_q.en_r) != '0,
             clk_i, rst_ni)

endmodule

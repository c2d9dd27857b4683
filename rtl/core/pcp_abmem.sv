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

  // list state of the running job, the alpha pointers are resolved by the sequencer
  input  list_log2_t           list_log2_i,
  // verilator lint_off UNUSEDSIGNAL
  input  ptr_tab_t             ptr_i,
  // verilator lint_on UNUSEDSIGNAL
  input  dec_rec_tab_t         rec_i,
  input  flip_pos_tab_t        flip_pos_i,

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
  input  path_t [L_MAX-1:0]    cw_order_i,
  input  logic                 cw_rd_en_i,
  input  logic [CW_ADDR_W-1:0] cw_rd_addr_i,
  input  path_t                cw_rank_i,
  output logic [LANES-1:0]     cw_rd_data_o,
  output logic                 cw_active_o
);

  localparam int unsigned SRAM_MIN = SMALL_MAX + 1;
  localparam int unsigned LL = LANES_LOG2;
  localparam int unsigned LIST_MAX = PATH_W;

  typedef path_t [SMALL_MAX:0] reg_slots_t;

  // slots read along a spine: the path, the left beta of each register stage, the tail
  typedef struct packed {
    path_t      path;
    reg_slots_t bl;
    path_t      br;
  } spine_slots_t;

  function automatic int unsigned areg_off(input int unsigned stage);
    return (1 << stage) - 2;
  endfunction

  function automatic int unsigned breg_off(input int unsigned stage);
    return (1 << stage) - 1;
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

  // list size of the running job, always one path when the build has no list decoding
  list_log2_t list_log2;
  logic       list_on;
  path_t      wr_slot;

  assign list_log2 = LIST_EN ? list_log2_i : '0;
  assign list_on   = (list_log2 != '0);
  assign wr_slot   = list_on ? beat_c3_i.path : '0;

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
  path_t areg_rd_slot_q;

  // slot of the c3 read, taken in c2 to keep the list size decode out of the operand path
  always_ff @(posedge clk_i) begin
    areg_rd_slot_q <= list_on ? beat_c2_i.rd_slot : '0;
  end

  always_ff @(posedge clk_i) begin
    if (beat_c3_i.valid && beat_c3_i.wr_reg) begin
      for (int unsigned s = 1; s <= SMALL_MAX; s++) begin
        if (beat_c3_i.stage == stage_t'(s + 1)) begin
          for (int unsigned e = 0; e < (1 << s); e++) begin
            if ((1 << s) <= LANES || (e / LANES) == 32'(beat_c3_i.word)) begin
              areg_q[wr_slot][areg_off(s)+e] <= res_i[e%LANES];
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
                reg_a_o[j] = areg_q[areg_rd_slot_q][areg_off(s) + w * LANES + j];
                reg_b_o[j] = areg_q[areg_rd_slot_q][areg_off(s) + (1 << (s - 1)) + w * LANES + j];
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
    reg_slots_t        slot_l;
    path_t             slot_r;
    logic [LANES-1:0]  decided;
  } spine_ctl_t;

  typedef struct packed {
    logic [STAGES-1:0] en_l;
    logic [STAGES-1:0] en_r;
  } stage_en_t;

  stage_en_t                        en_cons;
  stage_en_t                        en_cw;
  logic [LANES-1:0]                 bl_word    [STAGES];
  logic [LANES-1:0]                 br_word    [STAGES];
  logic [BREG_BITS-1:0]             bl_reg_q   [L_MAX];
  logic [BREG_BITS-1:0]             br_reg_q   [L_MAX];

  path_t [STAGES-1:0]               cons_bl;
  path_t [STAGES-1:0]               cons_br;
  path_t                            cw_path;
  list_log2_t                       rd_list;
  word_t                            rd_word;
  stage_en_t                        rd_en;
  path_t                            rd_path;
  path_t [STAGES-1:0]               rd_bl;
  path_t                            rd_br;
  spine_slots_t                     slot_q;

  spine_ctl_t                       ctl_d;
  spine_ctl_t                       ctl_q;
  logic                             cw_q1;
  word_t                            cw_word_q1;

  stage_t                           cw_n_q;
  spine_t                           cw_spine_q;
  logic                             cw_rep_q;
  flip_t                            cw_flip_q;
  list_log2_t                       cw_list_q;
  path_t [L_MAX-1:0]                cw_order_q;
  path_t [L_MAX-1:0][STAGES-1:0]    cw_bl_q;
  path_t [L_MAX-1:0]                cw_br_q;
  dec_rec_tab_t                     cw_rec_q;
  flip_pos_tab_t                    cw_flip_pos_q;

  bwr_t                             bwr;
  logic [LANES-1:0]                 acc;
  logic [LANES-1:0]                 cw_data_q;
  logic                             rep_sign;
  flip_t                            flip;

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

  // sram reads, in c1 of a consumer and at once for the codeword port
  always_comb begin
    en_cons = stage_en(beat_c1_i.valid && beat_c1_i.op == OP_G, word_t'(beat_c1_i.word),
                       beat_c1_i.stage - stage_t'(2), beat_c1_i.spine);
    en_cw   = stage_en(cw_rd_en_i, word_t'(cw_rd_addr_i), cw_n_q - 1'b1, cw_spine_q);
  end

  // slots of the reading path, the consumer's own or the path of the codeword rank
  always_comb begin
    cons_bl  = ptr_i[beat_c1_i.path].bl;
    cons_br  = ptr_i[beat_c1_i.path].br;
    cw_path  = cw_order_q[cw_rank_i];
    if (cw_rd_en_i) begin
      rd_list = cw_list_q;
      rd_word = word_t'(cw_rd_addr_i);
      rd_en   = en_cw;
      rd_path = cw_path;
      rd_bl   = cw_bl_q[cw_path];
      rd_br   = cw_br_q[cw_path];
    end else begin
      rd_list = list_log2;
      rd_word = word_t'(beat_c1_i.word);
      rd_en   = en_cons;
      rd_path = beat_c1_i.path;
      rd_bl   = cons_bl;
      rd_br   = '0;
      if (32'(beat_c1_i.spine.lo) < STAGES) begin
        rd_br = cons_br[beat_c1_i.spine.lo];
      end
    end
    if (rd_list == '0) begin
      rd_path = '0;
      rd_bl   = '0;
      rd_br   = '0;
    end
  end

  // logical stage s of a slot sits in bank s + list_log2, one slot region after the other
  for (genvar bank = SRAM_MIN; bank < STAGES; bank++) begin : g_beta_bank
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
      for (int unsigned k = 0; k <= LIST_MAX; k++) begin
        if (bank >= SRAM_MIN + k) begin
          if (rd_list == list_log2_t'(k)) begin
            rd_en_l   = rd_en.en_l[bank-k];
            rd_en_r   = rd_en.en_r[bank-k];
            rd_addr_l = ADDR_W'(bank_word(bank - k, k, rd_bl[bank-k], rd_word));
            rd_addr_r = ADDR_W'(bank_word(bank - k, k, rd_br, rd_word));
          end
          if (list_log2 == list_log2_t'(k)) begin
            wr_en_l = bwr.valid_l && (bwr.stage == stage_t'(bank - k));
            wr_en_r = bwr.valid_r && (bwr.stage == stage_t'(bank - k));
            wr_addr = ADDR_W'(bank_word(bank - k, k, wr_slot, word_t'(bwr.word)));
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
      .wr_data_i (bwr.data_l),
      .rd_en_i   (rd_en_l),
      .rd_addr_i (rd_addr_l),
      .rd_data_o (bl_word[bank])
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
      .wr_data_i (bwr.data_r),
      .rd_en_i   (rd_en_r),
      .rd_addr_i (rd_addr_r),
      .rd_data_o (br_word[bank])
    );
  end

  // spine control of the xor stage, c3 of a consumer and cycle 2 of a codeword read
  always_comb begin
    stage_en_t                      en;
    logic                           list;
    word_t                          word;
    stage_t                         hi;
    stage_t                         top;
    spine_t                         spine;
    list_log2_t                     shift;
    dec_rec_t                       rec;
    logic [LRB_MAX-1:0][LPOS_W-1:0] pos;
    logic [IDX_W-1:0]               span_mask;
    logic [IDX_W-1:0]               index;

    if (cw_q1) begin
      ctl_d.valid = 1'b1;
      ctl_d.cw    = 1'b1;
      word        = cw_word_q1;
      hi          = cw_n_q - 1'b1;
      top         = cw_n_q;
      spine       = cw_spine_q;
      shift       = cw_list_q;
      rec         = cw_rec_q[slot_q.path];
      pos         = cw_flip_pos_q[slot_q.br];
    end else begin
      ctl_d.valid = beat_c2_i.valid && beat_c2_i.op == OP_G;
      ctl_d.cw    = 1'b0;
      word        = word_t'(beat_c2_i.word);
      hi          = beat_c2_i.stage - stage_t'(2);
      top         = beat_c2_i.stage - 1'b1;
      spine       = beat_c2_i.spine;
      shift       = list_log2;
      rec         = rec_i[slot_q.path];
      pos         = flip_pos_i[slot_q.br];
    end

    list         = (shift != '0);
    en           = stage_en(ctl_d.valid, word, hi, spine);
    ctl_d.word   = word;
    ctl_d.rep    = !list && (spine.tail == TAIL_REP);
    ctl_d.spc    = !list && (spine.tail == TAIL_SPC);
    ctl_d.slot_l = slot_q.bl;
    ctl_d.slot_r = slot_q.br;
    for (int unsigned j = 0; j < LANES; j++) begin
      ctl_d.lanes[j] = (top >= stage_t'(LL)) || (j < (1 << top));
    end

    // decision of every path on its last leaf at L > 1, applied over the stored bits
    ctl_d.decided = '0;
    index         = '0;
    span_mask     = (IDX_W'(1) << (32'(spine.lo) + 1)) - 1'b1;
    if (list) begin
      unique case (spine.tail)
        TAIL_REP: begin
          ctl_d.decided = {LANES{rec.value}};
        end
        TAIL_IF: begin
          for (int unsigned j = 0; j < LANES; j += 2) begin
            ctl_d.decided[j] = rec.value && en.en_l[0];
          end
          en.en_l[0] = 1'b0;
        end
        TAIL_MEM, TAIL_SPC: begin
          for (int unsigned t = 0; t < LRB_MAX; t++) begin
            index = IDX_W'(pos[t]) & span_mask;
            if (rec.flips[t] && ((word & word_t'(span_mask >> LL)) == word_t'(index >> LL))) begin
              for (int unsigned j = 0; j < LANES; j++) begin
                if (((IDX_W'(j) ^ index) & span_mask & IDX_W'(LANES - 1)) == '0) begin
                  ctl_d.decided[j] = !ctl_d.decided[j];
                end
              end
            end
          end
        end
        default: begin
        end
      endcase
    end

    // stages above the registers are read from the bank list_log2 higher
    ctl_d.en_l = '0;
    ctl_d.en_r = '0;
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (s <= SMALL_MAX) begin
        ctl_d.en_l[s] = en.en_l[s];
        ctl_d.en_r[s] = en.en_r[s];
      end else begin
        for (int unsigned k = 0; k <= LIST_MAX; k++) begin
          if (s + k < STAGES && shift == list_log2_t'(k)) begin
            ctl_d.en_l[s+k] = en.en_l[s];
            ctl_d.en_r[s+k] = en.en_r[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_q1      <= 1'b0;
      cw_word_q1 <= '0;
      slot_q     <= '0;
      ctl_q      <= '0;
    end else begin
      cw_q1      <= cw_rd_en_i;
      cw_word_q1 <= word_t'(cw_rd_addr_i);
      slot_q     <= '{path: rd_path, bl: rd_bl[SMALL_MAX:0], br: rd_br};
      ctl_q      <= ctl_d;
    end
  end

  // small stages: expand a stage register of the selected slot to one word
  for (genvar s = 0; s <= SMALL_MAX && s < STAGES; s++) begin : g_beta_small
    localparam int unsigned SIZE = 1 << s;

    logic [SIZE-1:0] stage_l;
    logic [SIZE-1:0] stage_r;

    assign stage_l = bl_reg_q[ctl_q.slot_l[s]][breg_off(s)+:SIZE];
    assign stage_r = br_reg_q[ctl_q.slot_r][breg_off(s)+:SIZE];

    if (SIZE <= LANES) begin : g_repeat
      for (genvar j = 0; j < LANES; j++) begin : g_lane
        assign bl_word[s][j] = stage_l[j%SIZE];
        assign br_word[s][j] = stage_r[j%SIZE];
      end
    end else begin : g_select
      localparam int unsigned WORDS = SIZE / LANES;

      logic [$clog2(WORDS)-1:0] word;

      assign word = $clog2(WORDS)'(ctl_q.word);

      for (genvar j = 0; j < LANES; j++) begin : g_lane
        logic [WORDS-1:0] bits_l;
        logic [WORDS-1:0] bits_r;

        for (genvar w = 0; w < WORDS; w++) begin : g_word
          assign bits_l[w] = stage_l[w*LANES+j];
          assign bits_r[w] = stage_r[w*LANES+j];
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
    acc = acc ^ ctl_q.decided;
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
            bl_reg_q[wr_slot][breg_off(s)+e] <= bwr.data_l[e%LANES];
          end
          if (bwr.valid_r) begin
            br_reg_q[wr_slot][breg_off(s)+e] <= bwr.data_r[e%LANES];
          end
        end
      end
    end
  end

  // codeword port, with the list state of the finished job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_n_q        <= '0;
      cw_spine_q    <= '0;
      cw_rep_q      <= 1'b0;
      cw_flip_q     <= '0;
      cw_list_q     <= '0;
      cw_order_q    <= '0;
      cw_bl_q       <= '0;
      cw_br_q       <= '0;
      cw_rec_q      <= '0;
      cw_flip_pos_q <= '0;
    end else if (cw_latch_i) begin
      cw_n_q        <= cw_n_i;
      cw_spine_q    <= cw_spine_i;
      cw_rep_q      <= rep_sign_i;
      cw_flip_q     <= flip_i;
      cw_list_q     <= list_log2;
      cw_order_q    <= cw_order_i;
      cw_rec_q      <= rec_i;
      cw_flip_pos_q <= flip_pos_i;
      for (int unsigned p = 0; p < L_MAX; p++) begin
        cw_bl_q[p] <= ptr_i[p].bl;
        cw_br_q[p] <= '0;
        if (32'(cw_spine_i.lo) < STAGES) begin
          cw_br_q[p] <= ptr_i[p].br[cw_spine_i.lo];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_q.valid && ctl_q.cw) begin
      cw_data_q <= acc & ctl_q.lanes;
    end
  end

  assign cw_rd_data_o = cw_data_q;
  assign cw_active_o  = cw_rd_en_i || cw_q1 || (ctl_q.valid && ctl_q.cw);

`ifdef PCP_ASSERTIONS_ON
  // root stage of the running job, taken from its channel beats
  stage_t      job_n_q;
  logic [31:0] path_words;
  logic [31:0] list_size;
  logic        beat_inside;
  logic        alpha_read_inside;
  logic        alpha_write_inside;
  logic        beta_read_inside;
  logic        beta_write_inside;
  logic        node_write_own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_n_q <= '0;
    end else if (beat_c1_i.valid && beat_c1_i.src == SRC_CH) begin
      job_n_q <= beat_c1_i.stage;
    end
  end

  assign path_words = 32'(alpha_path_words(job_n_q));
  assign list_size  = 32'(1) << list_log2;

  assign beat_inside = !(list_on && beat_c3_i.valid)
                       || (32'(beat_c3_i.path) < list_size && 32'(beat_c3_i.rd_slot) < list_size);

  // alpha words of a slot lie in its own region of the half banks
  logic [31:0] read_base;
  logic [31:0] write_base;

  assign read_base  = 32'(beat_c1_i.rd_slot) * path_words;
  assign write_base = 32'(beat_c4_i.path) * path_words;

  assign alpha_read_inside = !(list_on && beat_c1_i.valid && beat_c1_i.src == SRC_SRAM)
                             || (32'(beat_c1_i.rd_addr) >= read_base
                                 && 32'(beat_c1_i.rd_addr) < read_base + path_words);
  assign alpha_write_inside = !(list_on && beat_c4_i.valid && beat_c4_i.wr_sram)
                              || (32'(beat_c4_i.wr_addr) >= write_base
                                  && 32'(beat_c4_i.wr_addr) < write_base + path_words);

  // every slot of a spine read lies inside the list, every stage inside the banks
  always_comb begin
    beta_read_inside = (32'(rd_path) < (32'(1) << rd_list));
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (rd_en.en_l[s] && (32'(rd_bl[s]) >= (32'(1) << rd_list) || s + 32'(rd_list) >= STAGES)) begin
        beta_read_inside = 1'b0;
      end
      if (rd_en.en_r[s] && (32'(rd_br) >= (32'(1) << rd_list) || s + 32'(rd_list) >= STAGES)) begin
        beta_read_inside = 1'b0;
      end
    end
  end

  assign beta_write_inside = !(list_on && (bwr.valid_l || bwr.valid_r))
                             || 32'(bwr.stage) + 32'(list_log2) < STAGES;

  // node decoders write in the c3 cycle of their own beat, so the beat names the path
  assign node_write_own = !(list_on && (bwr_i.valid_l || bwr_i.valid_r)) || (beat_c3_i.valid
                          && beat_c3_i.op inside {OP_RATE1, OP_SPC, OP_LEAF_IF});

  `PCP_ASSERT(list_beat_slots_a, beat_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_alpha_read_inside_a, alpha_read_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_alpha_write_own_slot_a, alpha_write_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_beta_read_inside_a, rd_en == '0 || beta_read_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_beta_write_inside_a, beta_write_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_node_write_own_path_a, node_write_own, clk_i, rst_ni)
  `PCP_ASSERT(areg_slot_of_beat_a,
              !beat_c3_i.valid || areg_rd_slot_q == (list_on ? beat_c3_i.rd_slot : '0), clk_i,
              rst_ni)
`endif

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
  `PCP_COVER(list_decision_c, ctl_q.valid && !ctl_q.cw && ctl_q.decided != '0, clk_i, rst_ni)
  `PCP_COVER(list_shared_slot_c, list_on && ctl_d.valid && !ctl_d.cw && slot_q.br != slot_q.path,
             clk_i, rst_ni)
  `PCP_COVER(list_cw_rank_c, cw_rd_en_i && cw_list_q != '0 && cw_rank_i != '0, clk_i, rst_ni)

endmodule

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
  input  list_log2_t           slots_log2_i,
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
  input  rep_tab_t             rep_sign_i,
  input  spc_tab_t             flip_i,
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

  localparam int unsigned LL = LANES_LOG2;

  typedef path_t [SMALL_MAX:0] reg_slots_t;
  typedef logic [LRB_MAX-1:0][LPOS_W-1:0] rank_pos_t;

  // slots read along a spine: the path, the left beta of each register stage, the tail, and the
  // path's record of its last leaf
  typedef struct packed {
    path_t      path;
    reg_slots_t bl;
    path_t      br;
    dec_rec_t   rec;
  } spine_slots_t;

  typedef struct packed {
    logic [STAGES-1:0] en_l;
    logic [STAGES-1:0] en_r;
  } stage_en_t;

  typedef struct packed {
    logic              valid;
    logic              cw;
    word_t             word;
    logic [STAGES-1:0] en_l;
    logic [STAGES-1:0] en_r;
    logic              rep;
    logic              spc;
    logic [IDX_W-1:0]  spc_mask;
    logic              pack;
    path_t [LANES-1:0] lane_slot;
    logic [LANES-1:0]  lanes;
    reg_slots_t        slot_l;
    path_t             slot_r;
    logic [LANES-1:0]  decided;
  } spine_ctl_t;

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

  // list size and slots of the running job, always one path when the build has no list decoding
  list_log2_t list_log2;
  list_log2_t slots_log2;
  logic       list_on;
  logic       slots_on;
  path_t      wr_slot;

  assign list_log2  = LIST_EN ? list_log2_i : '0;
  assign slots_log2 = LIST_EN ? slots_log2_i : '0;
  assign list_on    = (list_log2 != '0);
  assign slots_on   = (slots_log2 != '0);

  pcp_abmem_alpha u_alpha (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_c1_i (beat_c1_i),
    .beat_c2_i (beat_c2_i),
    .beat_c3_i (beat_c3_i),
    .beat_c4_i (beat_c4_i),
    .list_on_i (slots_on),
    .sram_a_o  (sram_a_o),
    .sram_b_o  (sram_b_o),
    .reg_a_o   (reg_a_o),
    .reg_b_o   (reg_b_o),
    .res_i     (res_i),
    .res_q_i   (res_q_i)
  );

  // codeword view of the finished job
  stage_t             cw_n_q;
  spine_t             cw_spine_q;
  rep_tab_t           cw_rep_q;
  spc_tab_t           cw_flip_q;
  list_log2_t         cw_list_q;
  list_log2_t         cw_slots_q;
  path_t              cw_path;
  path_t [STAGES-1:0] cw_bl;
  path_t              cw_br;
  dec_rec_t           cw_rec;
  rank_pos_t          cw_pos;
  spine_slots_t       slot_q;

  pcp_abmem_view u_view (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .latch_i      (cw_latch_i),
    .n_i          (cw_n_i),
    .spine_i      (cw_spine_i),
    .rep_sign_i   (rep_sign_i),
    .flip_i       (flip_i),
    .list_log2_i  (list_log2),
    .slots_log2_i (slots_log2),
    .order_i      (cw_order_i),
    .ptr_i        (ptr_i),
    .rec_i        (rec_i),
    .flip_pos_i   (flip_pos_i),
    .n_o          (cw_n_q),
    .spine_o      (cw_spine_q),
    .rep_sign_o   (cw_rep_q),
    .flip_o       (cw_flip_q),
    .list_log2_o  (cw_list_q),
    .slots_log2_o (cw_slots_q),
    .rank_i       (cw_rank_i),
    .path_o       (cw_path),
    .bl_o         (cw_bl),
    .br_o         (cw_br),
    .rec_o        (cw_rec),
    .pos_slot_i   (slot_q.rec.src),
    .pos_o        (cw_pos)
  );

  // c1: the reading path and its slots, the consumer's own or the path of the codeword rank
  stage_en_t          en_cons;
  stage_en_t          en_cw;
  list_log2_t         rd_slots;
  word_t              rd_word;
  stage_en_t          rd_en;
  path_t              rd_path;
  path_t [STAGES-1:0] rd_bl;
  path_t              rd_br;
  dec_rec_t           rd_rec;

  always_comb begin
    en_cons = stage_en(beat_c1_i.valid && beat_c1_i.op == OP_G, word_t'(beat_c1_i.word),
                       beat_c1_i.stage - stage_t'(2), beat_c1_i.spine);
    en_cw   = stage_en(cw_rd_en_i, word_t'(cw_rd_addr_i), cw_n_q - 1'b1, cw_spine_q);
  end

  always_comb begin
    if (cw_rd_en_i) begin
      rd_slots = cw_slots_q;
      rd_word  = word_t'(cw_rd_addr_i);
      rd_en    = en_cw;
      rd_path  = cw_path;
      rd_bl    = cw_bl;
      rd_br    = cw_br;
      rd_rec   = cw_rec;
    end else begin
      rd_slots = slots_log2;
      rd_word  = word_t'(beat_c1_i.word);
      rd_en    = en_cons;
      rd_path  = beat_c1_i.path;
      rd_bl    = ptr_i[beat_c1_i.path].bl;
      rd_br    = '0;
      if (32'(beat_c1_i.spine.lo) < STAGES) begin
        rd_br = ptr_i[beat_c1_i.path].br[beat_c1_i.spine.lo];
      end
      rd_rec = rec_i[beat_c1_i.path];
    end
    if (rd_slots == '0) begin
      rd_path = '0;
      rd_bl   = '0;
      rd_br   = '0;
    end
    if (!(cw_rd_en_i ? (cw_list_q != '0) : list_on)) begin
      rd_rec = '0;
    end
  end

  // c2: spine control of the xor stage, for a consumer or cycle 2 of a codeword read
  logic             cw_q1;
  word_t            cw_word_q1;
  spine_ctl_t       ctl_d;
  spine_ctl_t       ctl_q;
  rank_pos_t        rank_pos;

  assign rank_pos = cw_q1 ? cw_pos : flip_pos_i[slot_q.rec.src];

  always_comb begin
    stage_en_t        en;
    logic             list;
    word_t            word;
    stage_t           hi;
    stage_t           top;
    spine_t           spine;
    list_log2_t       shift;
    logic [IDX_W-1:0] span_mask;
    logic [IDX_W-1:0] index;

    if (cw_q1) begin
      ctl_d.valid = 1'b1;
      ctl_d.cw    = 1'b1;
      word        = cw_word_q1;
      hi          = cw_n_q - 1'b1;
      top         = cw_n_q;
      spine       = cw_spine_q;
      list        = (cw_list_q != '0);
      shift       = cw_slots_q;
    end else begin
      ctl_d.valid = beat_c2_i.valid && beat_c2_i.op == OP_G;
      ctl_d.cw    = 1'b0;
      word        = word_t'(beat_c2_i.word);
      hi          = beat_c2_i.stage - stage_t'(2);
      top         = beat_c2_i.stage - 1'b1;
      spine       = beat_c2_i.spine;
      list        = list_on;
      shift       = slots_log2;
    end

    en             = stage_en(ctl_d.valid, word, hi, spine);
    ctl_d.word     = word;
    ctl_d.rep      = !list && (spine.tail == TAIL_REP);
    ctl_d.spc      = !list && (spine.tail == TAIL_SPC);

    // slot of each lane, group k of a packed consumer of stage m on lanes k * 2^(m-1) and up
    ctl_d.pack = ctl_d.valid && !cw_q1 && beat_c2_i.pack;
    for (int unsigned j = 0; j < LANES; j++) begin
      ctl_d.lane_slot[j] = slot_q.path;
      if (ctl_d.pack) begin
        ctl_d.lane_slot[j] = slot_q.path | path_t'(j >> (beat_c2_i.stage - 1'b1));
      end
    end
    ctl_d.slot_l = slot_q.bl;
    ctl_d.slot_r = slot_q.br;
    for (int unsigned j = 0; j < LANES; j++) begin
      ctl_d.lanes[j] = (top >= stage_t'(LL)) || (j < (1 << top));
    end

    // lanes of the node of stage spine.lo + 1 that ends the spine
    span_mask      = (IDX_W'(1) << (32'(spine.lo) + 1)) - 1'b1;
    ctl_d.spc_mask = span_mask;

    // decision of every path on its last leaf at L > 1, applied over the stored bits. The
    // mask bits name ranked positions of the slot that ran the leaf, which the record carries.
    ctl_d.decided = '0;
    index         = '0;
    if (list) begin
      unique case (spine.tail)
        TAIL_REP: begin
          ctl_d.decided = {LANES{slot_q.rec.value}};
        end
        TAIL_IF: begin
          for (int unsigned j = 0; j < LANES; j += 2) begin
            ctl_d.decided[j] = slot_q.rec.value && en.en_l[0];
          end
          en.en_l[0] = 1'b0;
        end
        TAIL_MEM, TAIL_SPC: begin
          for (int unsigned t = 0; t < LRB_MAX; t++) begin
            index = IDX_W'(rank_pos[t]) & span_mask;
            if (slot_q.rec.flips[t]
                && ((word & word_t'(span_mask >> LL)) == word_t'(index >> LL))) begin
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

    // stages above the registers are read from the bank slots_log2 higher
    ctl_d.en_l = '0;
    ctl_d.en_r = '0;
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (s <= SMALL_MAX) begin
        ctl_d.en_l[s] = en.en_l[s];
        ctl_d.en_r[s] = en.en_r[s];
      end else begin
        for (int unsigned k = 0; k <= L_MAX_LOG2; k++) begin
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
      slot_q     <= '{path: rd_path, bl: rd_bl[SMALL_MAX:0], br: rd_br, rec: rd_rec};
      ctl_q      <= ctl_d;
    end
  end

  // c3: stored partial sums of every stage
  logic [STAGES-1:0][LANES-1:0] bl_word;
  logic [STAGES-1:0][LANES-1:0] br_word;
  bwr_t                         bwr;
  logic [SMALL_MAX:0][L_MAX-1:0] wr_slots;

  pcp_abmem_beta u_beta (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rd_list_i  (rd_slots),
    .rd_word_i  (rd_word),
    .rd_en_l_i  (rd_en.en_l),
    .rd_en_r_i  (rd_en.en_r),
    .rd_bl_i    (rd_bl),
    .rd_br_i    (rd_br),
    .reg_bl_i   (ctl_q.slot_l),
    .reg_br_i   (ctl_q.slot_r),
    .reg_word_i      (ctl_q.word),
    .reg_pack_i      (ctl_q.pack),
    .reg_lane_slot_i (ctl_q.lane_slot),
    .bl_word_o       (bl_word),
    .br_word_o       (br_word),
    .wr_list_i       (slots_log2),
    .wr_slot_i       (wr_slot),
    .bwr_i           (bwr),
    .wr_slots_o      (wr_slots)
  );

  // xor of the spine, then the record of the last leaf of each lane's slot. A packed node lies
  // within one word, so only the first group's record decides the word of the flip.
  logic [LANES-1:0] acc;
  rep_tab_t         rep_tab;
  spc_tab_t         spc_tab;
  logic [LANES-1:0] rep_lane;
  logic [LANES-1:0] flip_lane;
  logic             flip_word;

  assign rep_tab   = ctl_q.cw ? cw_rep_q : rep_sign_i;
  assign spc_tab   = ctl_q.cw ? cw_flip_q : flip_i;
  assign flip_word = ctl_q.pack || ((ctl_q.word & word_t'(ctl_q.spc_mask >> LL))
                                    == word_t'(spc_tab[ctl_q.lane_slot[0]].idx >> LL));

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      spc_rec_t flip;
      flip         = spc_tab[ctl_q.lane_slot[j]];
      rep_lane[j]  = ctl_q.rep && rep_tab[ctl_q.lane_slot[j]];
      flip_lane[j] = ctl_q.spc && flip.odd && flip_word
                     && (((IDX_W'(j) ^ flip.idx) & ctl_q.spc_mask & IDX_W'(LANES - 1)) == '0);
    end
  end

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
    acc = acc ^ rep_lane ^ flip_lane ^ ctl_q.decided;
  end

  assign beta_o = acc;

  // the g step stores the left-child beta it consumed
  always_comb begin
    bwr = bwr_i;
    if (beat_c3_i.valid && beat_c3_i.op == OP_G) begin
      bwr         = '0;
      bwr.pack    = beat_c3_i.pack;
      bwr.path    = beat_c3_i.path;
      bwr.span    = beat_c3_i.span;
      bwr.valid_l = 1'b1;
      bwr.stage   = beat_c3_i.stage - 1'b1;
      bwr.word    = beat_c3_i.word;
      bwr.data_l  = acc;
    end
  end

  assign wr_slot = slots_on ? bwr.path : '0;

  // codeword word out
  logic [LANES-1:0] cw_data_q;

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
  logic        rec_slot_of_leaf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_n_q <= '0;
    end else if (beat_c1_i.valid && beat_c1_i.src == SRC_CH) begin
      job_n_q <= beat_c1_i.stage;
    end
  end

  assign path_words = 32'(alpha_path_words(job_n_q));
  assign list_size  = 32'(1) << slots_log2;

  assign beat_inside = !(slots_on && beat_c3_i.valid)
                       || (32'(beat_c3_i.path) + 32'(beat_c3_i.span) < list_size
                           && 32'(beat_c3_i.rd_slot) < list_size);

  // alpha words of a slot lie in its own region of the half banks
  logic [31:0] read_base;
  logic [31:0] write_base;

  assign read_base  = 32'(beat_c1_i.rd_slot) * path_words;
  assign write_base = 32'(beat_c4_i.path) * path_words;

  assign alpha_read_inside = !(slots_on && beat_c1_i.valid && beat_c1_i.src == SRC_SRAM)
                             || (32'(beat_c1_i.rd_addr) >= read_base
                                 && 32'(beat_c1_i.rd_addr) < read_base + path_words);
  assign alpha_write_inside = !(slots_on && beat_c4_i.valid && beat_c4_i.wr_sram)
                              || (32'(beat_c4_i.wr_addr) >= write_base
                                  && 32'(beat_c4_i.wr_addr) < write_base + path_words);

  // every slot of a spine read lies inside the list, every stage inside the banks
  always_comb begin
    beta_read_inside = (32'(rd_path) < (32'(1) << rd_slots));
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (rd_en.en_l[s]
          && (32'(rd_bl[s]) >= (32'(1) << rd_slots) || s + 32'(rd_slots) >= STAGES)) begin
        beta_read_inside = 1'b0;
      end
      if (rd_en.en_r[s] && (32'(rd_br) >= (32'(1) << rd_slots) || s + 32'(rd_slots) >= STAGES)) begin
        beta_read_inside = 1'b0;
      end
    end
  end

  assign beta_write_inside = !(slots_on && (bwr.valid_l || bwr.valid_r))
                             || 32'(wr_slot) + 32'(bwr.span) < list_size;

  // node decoders write in the c3 cycle of their own beat, so the beat names the path
  assign node_write_own = !(list_on && (bwr_i.valid_l || bwr_i.valid_r)) || (beat_c3_i.valid
                          && beat_c3_i.op inside {OP_RATE1, OP_SPC, OP_LEAF_IF}
                          && bwr_i.path == beat_c3_i.path);

  // a path's mask refers to the ranked positions of the slot whose right-leaf beta it reads
  logic  ctl_list;
  tail_e ctl_tail;

  assign ctl_list         = cw_q1 ? (cw_list_q != '0) : list_on;
  assign ctl_tail         = cw_q1 ? cw_spine_q.tail : beat_c2_i.spine.tail;
  assign rec_slot_of_leaf = !(ctl_d.valid && ctl_list && slot_q.rec.flips != '0
                              && ctl_tail inside {TAIL_MEM, TAIL_SPC})
                            || slot_q.rec.src == slot_q.br;

  `PCP_ASSERT(list_beat_slots_a, beat_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_alpha_read_inside_a, alpha_read_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_alpha_write_own_slot_a, alpha_write_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_beta_read_inside_a, rd_en == '0 || beta_read_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_beta_write_inside_a, beta_write_inside, clk_i, rst_ni)
  `PCP_ASSERT(list_node_write_own_path_a, node_write_own, clk_i, rst_ni)
  `PCP_ASSERT(list_rec_slot_of_leaf_a, rec_slot_of_leaf, clk_i, rst_ni)

  // A packed beat reads and writes slots path to path + span, group k in slot path + k. Slots
  // and groups are counted here apart from the lane selects above.
  logic [31:0]      pack_group_log2;
  logic [L_MAX-1:0] write_slots;
  logic             pack_write_own;
  logic             pack_node_write_own;
  path_t            pack_path_q;
  path_t            pack_span_q;
  stage_t           pack_stage_q;
  logic             lane_slots_own;
  logic             pack_rec_other_group;

  assign pack_group_log2 = 32'(LL) - 32'(bwr.stage);

  always_comb begin
    write_slots = '0;
    for (int unsigned k = 0; k < L_MAX; k++) begin
      if (k <= 32'(bwr.span) && 32'(bwr.path) + k < L_MAX) begin
        write_slots[32'(bwr.path)+k] = 1'b1;
      end
    end
    pack_write_own = !(bwr.pack && (bwr.valid_l || bwr.valid_r))
                     || (bwr.stage <= stage_t'(SMALL_MAX) && wr_slots[bwr.stage] == write_slots
                         && 32'(bwr.span) < (32'(1) << pack_group_log2)
                         && (32'(bwr.path) & ((32'(1) << pack_group_log2) - 1)) == 0);
  end

  // REP-SPC writes in c4 of its beat, the other node decoders in c3
  assign pack_node_write_own = !(bwr_i.pack && (bwr_i.valid_l || bwr_i.valid_r))
                               || (beat_c3_i.valid && beat_c3_i.pack
                                   && beat_c3_i.op inside {OP_RATE1, OP_SPC, OP_LEAF_IF}
                                   && bwr_i.path == beat_c3_i.path && bwr_i.span == beat_c3_i.span)
                               || (beat_c4_i.valid && beat_c4_i.pack && beat_c4_i.op == OP_REPSPC
                                   && bwr_i.path == beat_c4_i.path && bwr_i.span == beat_c4_i.span);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_path_q  <= '0;
      pack_span_q  <= '0;
      pack_stage_q <= '0;
    end else begin
      pack_path_q  <= beat_c2_i.path;
      pack_span_q  <= beat_c2_i.span;
      pack_stage_q <= beat_c2_i.stage;
    end
  end

  // every lane of group k up to span of a packed consumer takes the slot and record of path + k
  always_comb begin
    lane_slots_own       = 1'b1;
    pack_rec_other_group = 1'b0;
    for (int unsigned j = 0; j < LANES; j++) begin
      if ((j >> (32'(pack_stage_q) - 1)) <= 32'(pack_span_q)
          && 32'(ctl_q.lane_slot[j]) != 32'(pack_path_q) + (j >> (32'(pack_stage_q) - 1))) begin
        lane_slots_own = 1'b0;
      end
      if ((j >> (32'(pack_stage_q) - 1)) != 0 && (j >> (32'(pack_stage_q) - 1)) <= 32'(pack_span_q)
          && (rep_lane[j] || flip_lane[j])) begin
        pack_rec_other_group = 1'b1;
      end
    end
  end

  `PCP_ASSERT(pack_beta_write_slots_a, pack_write_own, clk_i, rst_ni)
  `PCP_ASSERT(pack_node_write_own_beat_a, pack_node_write_own, clk_i, rst_ni)
  `PCP_ASSERT(pack_consumer_slots_a, !(ctl_q.valid && ctl_q.pack) || lane_slots_own, clk_i, rst_ni)
  `PCP_ASSERT(
    pack_consumer_stage_a,
    !(ctl_q.valid && ctl_q.pack) || (pack_stage_q >= stage_t'(2) && pack_stage_q <= stage_t'(LL)),
    clk_i, rst_ni)
  `PCP_ASSERT(
    pack_only_at_one_path_a,
    !((ctl_q.valid && ctl_q.pack) || (bwr.pack && (bwr.valid_l || bwr.valid_r))) || !list_on,
    clk_i, rst_ni)
  `PCP_COVER(pack_rec_other_group_c, ctl_q.valid && ctl_q.pack && pack_rec_other_group, clk_i,
             rst_ni)
  `PCP_COVER(pack_rep_applied_c, ctl_q.valid && ctl_q.pack && ctl_q.rep && rep_lane != '0, clk_i,
             rst_ni)
  `PCP_COVER(pack_flip_applied_c, ctl_q.valid && ctl_q.pack && ctl_q.spc && flip_lane != '0, clk_i,
             rst_ni)
  `PCP_COVER(
    pack_flip_partial_c,
    ctl_q.valid && ctl_q.pack && ctl_q.spc && flip_lane != '0 && pack_span_q != '0 && !pack_rec_other_group,
    clk_i, rst_ni)
  for (genvar m = 2; m <= LL; m++) begin : g_pack_cover
    `PCP_COVER(pack_consumer_read_c,
               ctl_q.valid && ctl_q.pack && pack_stage_q == stage_t'(m) && pack_span_q != '0
               && ctl_q.en_l != '0,
               clk_i, rst_ni)
    `PCP_COVER(pack_consumer_write_c,
               bwr.pack && bwr.valid_l && beat_c3_i.op == OP_G && bwr.stage == stage_t'(m - 1)
               && bwr.span != '0,
               clk_i, rst_ni)
  end
  `PCP_ASSERT(cw_rank_inside_a, !cw_rd_en_i || 32'(cw_rank_i) < (32'(1) << cw_slots_q), clk_i,
              rst_ni)

  // every slot that a beta read names holds data written in the current attempt, tracked per
  // slot, kind and logical stage, so a survivor left pointing at its own unwritten slot is caught.
  // An attempt starts with the one root step that is not a g step, of frame 0 in a packed job.
  // Bank reads in c1 and register reads in c3 see the writes of earlier cycles, and codeword reads
  // see the state at the latch. A codeword read that the selector drops can still be in flight
  // when the next job latches, and its register stages are then checked against the state of the
  // latch before.
  typedef logic [L_MAX-1:0][STAGES-1:0] written_t;

  logic     attempt_start;
  written_t bl_written_d;
  written_t bl_written_q;
  written_t br_written_d;
  written_t br_written_q;
  written_t cw_bl_written_q;
  written_t cw_br_written_q;
  written_t cw_bl_before_q;
  written_t cw_br_before_q;
  logic     [1:0] cw_latch_q;
  logic     bank_read_written;
  logic     reg_read_written;

  assign attempt_start = beat_c1_i.valid && beat_c1_i.src == SRC_CH && beat_c1_i.first
                         && beat_c1_i.op != OP_G && (list_on || beat_c1_i.path == '0);

  always_comb begin
    bl_written_d = attempt_start ? '0 : bl_written_q;
    br_written_d = attempt_start ? '0 : br_written_q;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (bwr.stage <= stage_t'(SMALL_MAX) ? wr_slots[bwr.stage][p] : wr_slot == path_t'(p)) begin
        if (bwr.valid_l) begin
          bl_written_d[p][bwr.stage] = 1'b1;
        end
        if (bwr.valid_r) begin
          br_written_d[p][bwr.stage] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bl_written_q    <= '0;
      br_written_q    <= '0;
      cw_bl_written_q <= '0;
      cw_br_written_q <= '0;
      cw_bl_before_q  <= '0;
      cw_br_before_q  <= '0;
      cw_latch_q      <= '0;
    end else begin
      bl_written_q <= bl_written_d;
      br_written_q <= br_written_d;
      cw_latch_q   <= {cw_latch_q[0], cw_latch_i};
      if (cw_latch_i) begin
        cw_bl_written_q <= bl_written_d;
        cw_br_written_q <= br_written_d;
        cw_bl_before_q  <= cw_bl_written_q;
        cw_br_before_q  <= cw_br_written_q;
      end
    end
  end

  always_comb begin
    written_t bl_seen;
    written_t br_seen;
    bl_seen           = cw_rd_en_i ? cw_bl_written_q : bl_written_q;
    br_seen           = cw_rd_en_i ? cw_br_written_q : br_written_q;
    bank_read_written = 1'b1;
    for (int unsigned s = SMALL_MAX + 1; s < STAGES; s++) begin
      bank_read_written = bank_read_written && !(rd_en.en_l[s] && !bl_seen[rd_bl[s]][s])
                          && !(rd_en.en_r[s] && !br_seen[rd_br][s]);
    end

    bl_seen = ctl_q.cw ? ((cw_latch_q != '0) ? cw_bl_before_q : cw_bl_written_q) : bl_written_q;
    br_seen = ctl_q.cw ? ((cw_latch_q != '0) ? cw_br_before_q : cw_br_written_q) : br_written_q;
    reg_read_written = 1'b1;
    for (int unsigned s = 0; s <= SMALL_MAX; s++) begin
      if (ctl_q.pack) begin
        for (int unsigned k = 0; k < L_MAX; k++) begin
          if (k <= 32'(pack_span_q) && 32'(pack_path_q) + k < L_MAX) begin
            reg_read_written = reg_read_written
                               && !(ctl_q.en_l[s] && !bl_seen[32'(pack_path_q)+k][s])
                               && !(ctl_q.en_r[s] && !br_seen[32'(pack_path_q)+k][s]);
          end
        end
      end else begin
        reg_read_written = reg_read_written && !(ctl_q.en_l[s] && !bl_seen[ctl_q.slot_l[s]][s])
                           && !(ctl_q.en_r[s] && !br_seen[ctl_q.slot_r][s]);
      end
    end
  end

  `PCP_ASSERT(beta_bank_read_written_a, bank_read_written, clk_i, rst_ni)
  `PCP_ASSERT(beta_reg_read_written_a, reg_read_written, clk_i, rst_ni)
  `PCP_COVER(attempt_start_c, attempt_start && list_log2 == list_log2_t'(5), clk_i, rst_ni)
`endif

  `PCP_ASSERT(cw_consumer_apart_a, !(cw_rd_en_i && beat_c1_i.valid && beat_c1_i.op == OP_G), clk_i,
              rst_ni)
  `PCP_ASSERT(cw_xor_apart_a, !(cw_q1 && beat_c2_i.valid && beat_c2_i.op == OP_G), clk_i, rst_ni)
  `PCP_ASSERT(beta_write_single_a,
              !(beat_c3_i.valid && beat_c3_i.op == OP_G && (bwr_i.valid_l || bwr_i.valid_r)),
              clk_i, rst_ni)
  `PCP_COVER(cw_read_c, cw_rd_en_i, clk_i, rst_ni)
  `PCP_COVER(spine_sibling_leaves_c, ctl_q.valid && !ctl_q.cw && (ctl_q.en_l & ctl_q.en_r) != '0,
             clk_i, rst_ni)
  `PCP_COVER(list_decision_c, ctl_q.valid && !ctl_q.cw && ctl_q.decided != '0, clk_i, rst_ni)
  `PCP_COVER(list_shared_slot_c, list_on && ctl_d.valid && !ctl_d.cw && slot_q.br != slot_q.path,
             clk_i, rst_ni)
  `PCP_COVER(list_cw_rank_c, cw_rd_en_i && cw_list_q != '0 && cw_rank_i != '0, clk_i, rst_ni)
  `PCP_COVER(list_consumer_read_l16_c,
             beat_c1_i.valid && beat_c1_i.op == OP_G && list_log2 == list_log2_t'(4) && rd_en != '0,
             clk_i, rst_ni)
  `PCP_COVER(list_consumer_read_l32_c,
             beat_c1_i.valid && beat_c1_i.op == OP_G && list_log2 == list_log2_t'(5) && rd_en != '0,
             clk_i, rst_ni)
  `PCP_COVER(list_cw_read_l16_c, cw_rd_en_i && cw_list_q == list_log2_t'(4), clk_i, rst_ni)
  `PCP_COVER(list_cw_read_l32_c, cw_rd_en_i && cw_list_q == list_log2_t'(5), clk_i, rst_ni)
  `PCP_COVER(list_cw_read_high_rank_c,
             cw_rd_en_i && cw_list_q == list_log2_t'(5) && 32'(cw_rank_i) == L_MAX - 1, clk_i,
             rst_ni)
  `PCP_COVER(list_flip_high_rank_c, ctl_d.valid && slot_q.rec.flips[LRB_MAX-1], clk_i, rst_ni)
  `PCP_COVER(list_flip_other_slot_c,
             ctl_d.valid && slot_q.rec.flips != '0 && slot_q.rec.src != slot_q.path, clk_i, rst_ni)

endmodule

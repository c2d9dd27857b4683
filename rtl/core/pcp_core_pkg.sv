package pcp_core_pkg;

  import pcp_pkg::*;

  // stages are log2 of node length
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned STAGES = N_MAX_LOG2;
  localparam int unsigned SMALL_MAX = 6;

  // one beat is a pair of words, one of each half of the node
  localparam int unsigned BEAT_W = (N_MAX_LOG2 - 1 > LANES_LOG2) ? N_MAX_LOG2 - 1 - LANES_LOG2 : 1;
  localparam int unsigned WORD_W = N_MAX_LOG2 - LANES_LOG2;
  localparam int unsigned DUR_W = BEAT_W + 2;

  // alpha half banks
  // the words in use, (N_MAX / 2 - 64) / LANES, rounded up to a power of two
  localparam int unsigned A_WORDS = (N_MAX / 2 - 64) / LANES;
  localparam int unsigned A_ADDR_W = (A_WORDS > 1) ? $clog2(A_WORDS) : 1;
  localparam int unsigned A_DEPTH = 1 << A_ADDR_W;
  localparam int unsigned RD_ADDR_W = (A_ADDR_W > CH_ADDR_W) ? A_ADDR_W : CH_ADDR_W;
  localparam int unsigned PATH_W = $clog2(L_MAX);
  localparam int unsigned AREG_VALUES = 2 * (1 << SMALL_MAX) - 2;
  localparam int unsigned BREG_BITS = 2 * (1 << SMALL_MAX) - 1;

  // node decoder widths
  localparam int unsigned SUM_W = ALPHA_W + N_MAX_LOG2;
  localparam int unsigned MAG_W = ALPHA_W;
  localparam int unsigned POS_W = LANES_LOG2 + 1;
  localparam int unsigned IDX_W = N_MAX_LOG2;

  typedef logic [STAGE_W-1:0] stage_t;
  typedef logic [BEAT_W-1:0] beat_idx_t;
  typedef logic [WORD_W-1:0] word_t;

  typedef enum logic [2:0] {
    OP_F       = 3'd0,
    OP_G       = 3'd1,
    OP_RATE1   = 3'd2,
    OP_REP     = 3'd3,
    OP_SPC     = 3'd4,
    OP_REPSPC  = 3'd5,
    OP_LEAF_IF = 3'd6,
    OP_RATE0   = 3'd7
  } op_e;

  typedef enum logic [1:0] {
    SRC_CH   = 2'd0,
    SRC_SRAM = 2'd1,
    SRC_REG  = 2'd2
  } src_e;

  // how the last decoded leaf contributes to a partial sum
  typedef enum logic [2:0] {
    TAIL_NONE = 3'd0,
    TAIL_MEM  = 3'd1,
    TAIL_REP  = 3'd2,
    TAIL_SPC  = 3'd3,
    TAIL_IF   = 3'd4
  } tail_e;

  // right spine of the node being completed: left betas of stages lo and up, then the tail
  typedef struct packed {
    stage_t lo;
    tail_e  tail;
  } spine_t;

  typedef logic [PATH_W-1:0] path_t;

  // A packed beat carries span + 1 frames of a packed job, frame k of the beat in slot path + k.
  // Frame k owns lanes k * 2^(stage - 1) to (k + 1) * 2^(stage - 1) - 1 of both half words.
  typedef struct packed {
    logic                 pack;
    path_t                span;
    logic                 valid;
    op_e                  op;
    stage_t               stage;
    beat_idx_t            word;
    logic                 first;
    logic                 last;
    path_t                path;
    path_t                rd_slot;
    src_e                 src;
    logic [RD_ADDR_W-1:0] rd_addr;
    logic                 wr_sram;
    logic                 wr_reg;
    logic                 wr_bank;
    logic [A_ADDR_W-1:0]  wr_addr;
    spine_t               spine;
  } beat_ctl_t;

  // Beta write of a node decoder: left-child beta and right-leaf beta of one stage, into slot
  // path. A packed write puts lanes k * 2^stage to (k + 1) * 2^stage - 1 into slot path + k, for
  // every k up to span.
  typedef struct packed {
    logic             pack;
    path_t            path;
    path_t            span;
    logic             valid_l;
    logic             valid_r;
    stage_t           stage;
    beat_idx_t        word;
    logic [LANES-1:0] data_l;
    logic [LANES-1:0] data_r;
  } bwr_t;

  // Decision of the last REP and SPC leaf of each slot at L = 1, applied on every read of that
  // leaf until the g step that consumes it stores the corrected beta. The SPC record holds the
  // odd parity and the index within the node of the weakest position.
  typedef logic [L_MAX-1:0] rep_tab_t;

  typedef struct packed {
    logic             odd;
    logic [IDX_W-1:0] idx;
  } spc_rec_t;

  typedef spc_rec_t [L_MAX-1:0] spc_tab_t;

  // list decoding
  localparam int unsigned LIST_LOG2_W = $clog2(L_MAX_LOG2 + 1);
  localparam int unsigned PM_W = 16;
  localparam int unsigned PEN_W = ALPHA_W - 1 + LIST_N_MAX_LOG2;
  localparam int unsigned LMAG_W = ALPHA_W - 1;
  localparam int unsigned LPOS_W = LIST_N_MAX_LOG2;
  localparam int unsigned LRB_MAX = L_MAX;
  localparam int unsigned ACTIVE_W = PATH_W + 1;

  // cycles from a path's last node beat in c0 to its node result, and of one candidate step
  localparam int unsigned RES_LAT = 12;
  localparam int unsigned CAND_CYCLES = 4;

  // lists above 8 paths take two more sorter cycles a step and copy the pointer rows afterwards
  localparam int unsigned LIST_SHORT_LOG2 = 3;
  localparam int unsigned CAND_CYCLES_SHORT = CAND_CYCLES;
  localparam int unsigned CAND_CYCLES_LONG = 6;
  localparam int unsigned COPY_CYCLES_LONG = 4;

  typedef logic [LIST_LOG2_W-1:0] list_log2_t;
  typedef logic [PM_W-1:0] pm_t;
  typedef logic [PEN_W-1:0] pen_t;
  typedef logic [ACTIVE_W-1:0] active_t;

  function automatic logic [2:0] cand_cycles(input logic [LIST_LOG2_W-1:0] list_log2);
    return (list_log2 > LIST_LOG2_W'(LIST_SHORT_LOG2)) ? 3'(CAND_CYCLES_LONG) :
                                                          3'(CAND_CYCLES_SHORT);
  endfunction

  function automatic logic [2:0] copy_cycles(input logic [LIST_LOG2_W-1:0] list_log2);
    return (list_log2 > LIST_LOG2_W'(LIST_SHORT_LOG2)) ? 3'(COPY_CYCLES_LONG) : 3'd0;
  endfunction

  // one of the least reliable positions of a node, index within the node
  typedef struct packed {
    logic [LPOS_W-1:0] pos;
    logic [LMAG_W-1:0] mag;
  } lrb_t;

  // node result of one path for the list manager, RES_LAT cycles after the path's last beat
  typedef struct packed {
    logic                      valid;
    path_t                     path;
    op_e                       op;
    pen_t                      pen0;
    pen_t                      pen1;
    logic                      parity;
    lrb_t [LRB_MAX-1:0]        lrb;
  } node_res_t;

  // physical slots that hold a path's alpha, left-child beta and right-leaf beta per stage
  typedef struct packed {
    path_t [STAGES-1:0] alpha;
    path_t [STAGES-1:0] bl;
    path_t [STAGES-1:0] br;
  } ptr_row_t;

  typedef ptr_row_t [L_MAX-1:0] ptr_tab_t;

  // decision record of a path for the last leaf: REP or leaf IF bit, a mask over the ranked
  // positions of the slot that ran the leaf's node step, and that slot
  typedef struct packed {
    logic               value;
    path_t              src;
    logic [LRB_MAX-1:0] flips;
  } dec_rec_t;

  typedef dec_rec_t [L_MAX-1:0] dec_rec_tab_t;
  typedef logic [L_MAX-1:0][LRB_MAX-1:0][LPOS_W-1:0] flip_pos_tab_t;

  // pointer update of one issued step: the stages it writes point at the issuing path
  typedef struct packed {
    logic   valid;
    path_t  path;
    op_e    op;
    stage_t stage;
  } ptr_set_t;

  // list phase of a forking node, raised once after the last path's node step is issued
  typedef struct packed {
    logic   valid;
    op_e    op;
    stage_t stage;
  } list_cmd_t;

  typedef logic signed [ALPHA_W-1:0] llr_t;
  typedef llr_t [LANES-1:0] llr_vec_t;

  localparam logic signed [ALPHA_W:0] SUM_HI = (ALPHA_W + 1)'(ALPHA_SAT);
  localparam logic signed [ALPHA_W:0] SUM_LO = (ALPHA_W + 1)'(-ALPHA_SAT);

  function automatic llr_t sat_alpha(input logic signed [ALPHA_W:0] value);
    if (value > SUM_HI) begin
      return llr_t'(SUM_HI);
    end else if (value < SUM_LO) begin
      return llr_t'(SUM_LO);
    end
    return llr_t'(value);
  endfunction

  function automatic llr_t f_llr(input llr_t a, input llr_t b);
    logic [ALPHA_W-1:0] mag_a;
    logic [ALPHA_W-1:0] mag_b;
    logic [ALPHA_W-1:0] mag;
    mag_a = a[ALPHA_W-1] ? ALPHA_W'(-a) : ALPHA_W'(a);
    mag_b = b[ALPHA_W-1] ? ALPHA_W'(-b) : ALPHA_W'(b);
    mag   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[ALPHA_W-1] ^ b[ALPHA_W-1]) ? llr_t'(-mag) : llr_t'(mag);
  endfunction

  function automatic llr_t g_llr(input llr_t a, input llr_t b, input logic beta);
    logic signed [ALPHA_W:0] sum;
    sum = beta ? (ALPHA_W + 1)'(b) - (ALPHA_W + 1)'(a) : (ALPHA_W + 1)'(b) + (ALPHA_W + 1)'(a);
    return sat_alpha(sum);
  endfunction

  // beats of a step on a node of stage m: words in one half of the node
  function automatic logic [DUR_W-1:0] beats_of(input stage_t stage);
    if (stage > stage_t'(LANES_LOG2)) begin
      return DUR_W'(1) << (stage - stage_t'(LANES_LOG2) - 1);
    end
    return DUR_W'(1);
  endfunction

  // first word of a node's alpha in each half bank
  function automatic logic [A_ADDR_W-1:0] alpha_base(input stage_t stage);
    return A_ADDR_W'((1 << (stage - stage_t'(LANES_LOG2) - 1)) - (64 >> LANES_LOG2));
  endfunction

  // words per path in each half bank at code length 2^n
  function automatic logic [A_ADDR_W-1:0] alpha_path_words(input stage_t n);
    return alpha_base(n);
  endfunction

  // lanes that carry a value of one half of a node of stage m
  function automatic logic [LANES-1:0] half_lanes(input stage_t stage);
    logic [LANES-1:0] lanes;
    for (int unsigned j = 0; j < LANES; j++) begin
      lanes[j] = (stage > stage_t'(LANES_LOG2)) || (j < (1 << (stage - 1)));
    end
    return lanes;
  endfunction

endpackage

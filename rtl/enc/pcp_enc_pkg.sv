package pcp_enc_pkg;

  import pcp_pkg::*;

  // word and frame geometry
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned WORDS_PER_BEAT = BEAT_W / LANES;
  localparam int unsigned FRAME_WORDS = N_MAX / LANES;
  localparam int unsigned XSTAGES = N_MAX_LOG2 - LANES_LOG2;
  localparam int unsigned WORD_IDX_W = XSTAGES;
  localparam int unsigned PREFIX_W = LANES_LOG2;
  localparam int unsigned CLEAR_W = LANES_LOG2 + 1;
  localparam int unsigned BEATS_W = $clog2(N_MAX / BEAT_W + 1);
  localparam int unsigned PIECE_BITS_W = $clog2(BEAT_W + 1);

  // a register after the in-word stages and after every XGROUP cross-word stages
  localparam int unsigned XGROUP = 3;
  localparam int unsigned PASS_REGS = 1 + (XSTAGES + XGROUP - 1) / XGROUP;
  localparam int unsigned PASS_LAT = FRAME_WORDS - 1 + PASS_REGS;
  localparam int unsigned SPAN_W = (XSTAGES > 1) ? XSTAGES - 1 : 1;
  localparam int unsigned WLOG2_W = $clog2(XSTAGES + 1);

  // output writes open in the dma at once, its limit per write client
  localparam int unsigned ENC_WR_OPEN = 4;

  // a frame of at least 2^PAD_LOG2 words may take the delay of stages it does not need
  localparam int unsigned PAD_LOG2 = (XSTAGES > 2) ? XSTAGES - 2 : 1;

  typedef logic [LANES-1:0] lane_word_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [WLOG2_W-1:0] words_log2_t;

  // a word of a frame of 2^words_log2 words, delayed by cross-word stages 0 to stages - 1 of each pass
  typedef struct packed {
    logic        valid;
    logic        sof;
    words_log2_t words_log2;
    words_log2_t stages;
  } enc_slot_t;

  // a run of information bits, bit 0 first
  typedef struct packed {
    beat_t                   data;
    logic [PIECE_BITS_W-1:0] bits;
  } enc_piece_t;

  // placed word u with its mask word, entering the first pass
  typedef struct packed {
    lane_word_t word;
    lane_word_t mask;
    logic       sof;
    logic       eof;
    logic [3:0] n_log2;
    job_id_t    id;
  } enc_uword_t;

  // codeword word leaving the second pass
  typedef struct packed {
    lane_word_t word;
    logic       sof;
    logic       eof;
  } enc_xword_t;

  // status raised by a stage for one job
  typedef struct packed {
    logic    valid;
    job_id_t id;
    status_e status;
  } enc_report_t;

  function automatic logic [15:0] frame_words(logic [3:0] n_log2);
    return (32'(n_log2) > LANES_LOG2) ? 16'(1 << (32'(n_log2) - LANES_LOG2)) : 16'd1;
  endfunction

  function automatic words_log2_t frame_words_log2(logic [3:0] n_log2);
    return (32'(n_log2) > LANES_LOG2) ? words_log2_t'(32'(n_log2) - LANES_LOG2) : '0;
  endfunction

endpackage

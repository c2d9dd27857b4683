`ifndef PCP_LANES
`define PCP_LANES 64
`endif
`ifndef PCP_N_MAX_LOG2
`define PCP_N_MAX_LOG2 15
`endif
`ifndef PCP_LIST_EN
`define PCP_LIST_EN 1
`endif
`ifndef PCP_COMBINE_EN
`define PCP_COMBINE_EN 1
`endif

package pcp_pkg;

  // build options
  localparam int unsigned LANES = `PCP_LANES;
  localparam int unsigned N_MAX_LOG2 = `PCP_N_MAX_LOG2;
  localparam bit LIST_EN = 1'(`PCP_LIST_EN);
  localparam bit COMBINE_EN = 1'(`PCP_COMBINE_EN);

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned N_MAX = 1 << N_MAX_LOG2;
  localparam int unsigned N_MIN_LOG2 = 5;
  localparam int unsigned LIST_N_MAX_LOG2 = 12;
  localparam int unsigned L_MAX = 32;
  localparam int unsigned L_MAX_LOG2 = $clog2(L_MAX);
  localparam int unsigned LIST_W = L_MAX_LOG2 + 1;
  localparam int unsigned CRC_MAX = 24;

  // packed jobs: decode needs the path slots of list decoding, and encode is not built yet
  localparam int unsigned FRAMES_MAX = 32;
  localparam int unsigned FRAMES_LOG2 = $clog2(FRAMES_MAX);
  localparam bit PACK_DEC_EN = LIST_EN;
  localparam bit PACK_ENC_EN = 1'b0;

  // identity
  localparam logic [31:0] ID_VALUE = 32'h5043_5031;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // fixed point
  localparam int unsigned CH_W = 6;
  localparam int unsigned ALPHA_W = 8;
  localparam int signed CH_SAT = 31;
  localparam int signed ALPHA_SAT = 127;

  typedef logic signed [CH_W-1:0] ch_llr_t;
  typedef logic signed [ALPHA_W-1:0] alpha_t;

  // axi
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // job status, as written to the completion record
  typedef enum logic [7:0] {
    ST_OK          = 8'd0,
    ST_INVALID     = 8'd1,
    ST_UNSUPPORTED = 8'd2,
    ST_DMA_ERROR   = 8'd3,
    ST_SG_ERROR    = 8'd4,
    ST_ABORTED     = 8'd5
  } status_e;

  typedef enum logic [7:0] {
    JOB_DECODE = 8'd0,
    JOB_ENCODE = 8'd1
  } job_type_e;

  // chase post-processing
  localparam int unsigned CHASE_T_MAX = 6;
  localparam int unsigned CHASE_T_W = 3;
  localparam int unsigned CHASE_J_W = 6;
  localparam int unsigned CHASE_P_MAX = 1 << CHASE_T_MAX;

  // attempts of one job: two regular ones and every pattern
  localparam int unsigned ATTEMPTS_MAX = 2 + CHASE_P_MAX;
  localparam int unsigned ATTEMPTS_W = $clog2(ATTEMPTS_MAX + 1);

  typedef logic [N_MAX_LOG2-1:0] ch_pos_t;
  typedef logic [ATTEMPTS_W-1:0] attempts_t;

  // ranked positions of one channel buffer, rank 0 the least reliable
  typedef ch_pos_t [CHASE_T_MAX-1:0] chase_rank_t;

  // pattern of one attempt, carried by each of its channel reads
  typedef struct packed {
    logic                 en;
    logic [CHASE_T_W-1:0] t;
    logic [CHASE_J_W-1:0] j;
  } chase_tag_t;

  // record byte 0x09
  typedef struct packed {
    logic                 ran;
    logic                 passed;
    logic [CHASE_J_W-1:0] pattern;
  } chase_result_t;

  // descriptor flags
  typedef struct packed {
    logic [CHASE_J_W-1:0] chase_p;
    logic [CHASE_T_W-1:0] chase_t;
    logic       comb_sg;
    logic       out_sg;
    logic       in_sg;
    logic       puncture;
    logic       combine;
    logic       out_codeword;
    logic       adaptive;
  } desc_flags_t;

  localparam logic [15:0] DESC_FLAGS_DEC_MASK = 16'hFFFF;
  localparam logic [15:0] DESC_FLAGS_ENC_MASK = 16'h0038;

  // 64-byte descriptor, byte 0 in the low bits
  typedef struct packed {
    logic [63:0] reserved_38;
    addr_t       comb_addr;
    addr_t       out_addr;
    addr_t       in_addr;
    addr_t       mask_addr;
    logic [31:0] crc_init;
    logic [31:0] crc_poly;
    logic [15:0] profile_id;
    logic [7:0]  frames;
    logic [7:0]  crc_len;
    logic [15:0] e_len;
    logic [15:0] k_len;
    desc_flags_t flags;
    logic [7:0]  list_size;
    logic [7:0]  n_log2;
    logic [31:0] tag;
  } desc_t;

  localparam int unsigned DESC_BYTES = 64;

  // 32-byte completion record, byte 0 in the low bits
  typedef struct packed {
    logic [63:0] reserved_18;
    logic [31:0] crc_pass;
    logic [31:0] select_cycles;
    logic [31:0] cycles;
    logic [15:0] ring_index;
    chase_result_t chase;
    logic [7:0]  attempts;
    logic [7:0]  list_used;
    logic [4:0]  reserved_flags;
    logic        comb_written;
    logic        comb_undefined;
    logic        crc_ok;
    job_type_e   job_type;
    status_e     status;
    logic [31:0] tag;
  } cpl_t;

  localparam int unsigned CPL_BYTES = 32;

  // 16-byte scatter-list entry
  typedef struct packed {
    logic [30:0] reserved;
    logic        last;
    logic [31:0] len;
    addr_t       addr;
  } sg_entry_t;

  localparam int unsigned SG_ENTRY_BYTES = 16;

  // dma clients; the read client index is also its axi id
  typedef enum logic [2:0] {
    RD_DESC        = 3'd0,
    RD_PROF_MASK   = 3'd1,
    RD_LLR         = 3'd2,
    RD_COMB        = 3'd3,
    RD_ENC_MASK    = 3'd4,
    RD_ENC_PAYLOAD = 3'd5
  } rd_client_e;

  typedef enum logic [1:0] {
    WR_CPL        = 2'd0,
    WR_COMB       = 2'd1,
    WR_DEC_RESULT = 2'd2,
    WR_ENC_OUT    = 2'd3
  } wr_client_e;

  localparam int unsigned RD_CLIENTS = 6;
  localparam int unsigned WR_CLIENTS = 4;
  localparam logic [AXI_ID_W-1:0] SG_FETCH_ID = AXI_ID_W'(7);
  localparam int unsigned RD_OUTSTANDING = 16;
  localparam int unsigned WR_OUTSTANDING = 8;
  localparam int unsigned MAX_BURST_BYTES = 256;

  typedef struct packed {
    addr_t       addr;
    logic [31:0] len;
    logic        sg;
  } dma_req_t;

  typedef struct packed {
    beat_t       data;
    logic [4:0]  bytes;
    logic        last;
    status_e     status;
  } dma_rd_beat_t;

  typedef struct packed {
    beat_t data;
    logic  last;
  } dma_wr_beat_t;

  // decode job tracking
  localparam int unsigned JOB_ID_W = 3;
  localparam int unsigned JOB_SLOTS = 1 << JOB_ID_W;

  typedef logic [JOB_ID_W-1:0] job_id_t;

  // frames of a job, less one
  typedef logic [FRAMES_LOG2-1:0] frames_t;

  typedef struct packed {
    frames_t     frames;
    job_id_t     id;
    logic [15:0] ring_index;
    logic [31:0] tag;
    logic [3:0]  n_log2;
    logic [15:0] k_len;
    logic [15:0] e_len;
    logic [4:0]  crc_len;
    logic [23:0] crc_poly;
    logic [23:0] crc_init;
    desc_flags_t flags;
    logic [LIST_W-1:0] list_size;
    logic [15:0] profile_id;
    addr_t       mask_addr;
    addr_t       in_addr;
    addr_t       out_addr;
    addr_t       comb_addr;
  } job_t;

  // profile cache
  localparam int unsigned PROF_SLOTS = 4;
  localparam int unsigned SLOT_RECORDS = 8192;
  localparam int unsigned REC_W = 4;
  localparam int unsigned REC_PER_WORD = 16;
  localparam int unsigned REC_WORD_W = REC_W * REC_PER_WORD;
  localparam int unsigned SLOT_REC_WORDS = SLOT_RECORDS / REC_PER_WORD;
  localparam int unsigned REC_ADDR_W = $clog2(PROF_SLOTS * SLOT_REC_WORDS);
  localparam int unsigned MASK_WORDS = N_MAX / LANES;
  localparam int unsigned MASK_ADDR_W = $clog2(PROF_SLOTS * MASK_WORDS);

  typedef enum logic [REC_W-1:0] {
    REC_INTERNAL = 4'd0,
    REC_RATE0    = 4'd1,
    REC_RATE1    = 4'd2,
    REC_REP      = 4'd3,
    REC_SPC      = 4'd4,
    REC_REPSPC   = 4'd5,
    REC_LEAF_IF  = 4'd6
  } rec_e;

  typedef struct packed {
    logic [PROF_SLOTS-1:0]         pinned;
    logic [PROF_SLOTS-1:0][1:0]    order;
    logic [2:0]                    count;
  } prof_ref_t;

  // token passed between decode stages
  typedef struct packed {
    logic [FRAMES_MAX-1:0] crc_pass;
    logic [LIST_W-1:0] paths;
    job_t        job;
    status_e     status;
    prof_ref_t   prof;
    logic        buf_valid;
    logic        buf_id;
    logic        crc_ok;
    logic        comb_undefined;
    logic [LIST_W-1:0] list_used;
    attempts_t   attempts;
    chase_result_t chase;
    logic [31:0] decode_cycles;
    logic [31:0] select_cycles;
  } dec_token_t;

  // a further attempt can follow the one just decoded
  function automatic logic attempt_follows(
    input status_e status, input logic adaptive, input logic crc_on,
    input logic [CHASE_T_W-1:0] chase_t, input logic [CHASE_J_W-1:0] chase_p,
    input attempts_t attempts, input logic chase_ran, input logic [CHASE_J_W-1:0] chase_pattern);
    logic adaptive_left;
    logic pattern_left;
    adaptive_left = LIST_EN && adaptive && (attempts == attempts_t'(1));
    pattern_left  = (chase_t != '0) && crc_on && (!chase_ran || (chase_pattern != chase_p));
    return (status == ST_OK) && (adaptive_left || pattern_left);
  endfunction

  // the attempt that follows: the adaptive retry first, then each pattern in order
  function automatic chase_tag_t next_attempt(
    input logic adaptive, input logic [CHASE_T_W-1:0] chase_t, input attempts_t attempts,
    input logic chase_ran, input logic [CHASE_J_W-1:0] chase_pattern);
    chase_tag_t tag;
    tag.en = !(LIST_EN && adaptive && (attempts == attempts_t'(1)));
    tag.t  = chase_t;
    tag.j  = chase_ran ? chase_pattern + 1'b1 : '0;
    return tag;
  endfunction

  typedef struct packed {
    logic                  valid;
    logic [PROF_SLOTS-1:0] slots;
    logic                  buf_valid;
    logic                  buf_id;
  } retire_t;

  // encode job tracking
  typedef struct packed {
    job_t    job;
    status_e status;
  } enc_token_t;

  typedef struct packed {
    job_t        job;
    status_e     status;
    logic [31:0] cycles;
  } enc_done_t;

  // channel buffer: two halves of N_MAX/2 llrs, LANES llrs a word
  localparam int unsigned CH_ADDR_W = N_MAX_LOG2 - 1 - LANES_LOG2;

  // codeword port of the decode core, one LANES-bit word of the root partial sum
  localparam int unsigned CW_ADDR_W = N_MAX_LOG2 - LANES_LOG2;

  // read latency of a wrapped ram with registered output, and of the codeword port
  localparam int unsigned RAM_RD_LAT = 2;
  localparam int unsigned CW_RD_LAT = 3;

  // register file interface
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_LOG2_W = 4;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [RING_LOG2_W-1:0] ring_log2_t;

  // ring entry address from the base and the entry's byte offset, which covers the largest ring
  // and the descriptor size
  localparam int unsigned RING_SLOT_W = (1 << RING_LOG2_W) - 1;
  localparam int unsigned RING_LOW_W = RING_SLOT_W + $clog2(DESC_BYTES);

  // the offset is added to the low base bits alone, and their carry selects the upper base bits or
  // their increment, to keep a long carry chain off the slot path
  function automatic addr_t ring_entry_addr(input addr_t base, input logic [RING_LOW_W-1:0] offset);
    logic [RING_LOW_W:0]              low_sum;
    logic [AXI_ADDR_W-RING_LOW_W-1:0] high;
    low_sum = {1'b0, base[RING_LOW_W-1:0]} + {1'b0, offset};
    high    = low_sum[RING_LOW_W] ? base[AXI_ADDR_W-1:RING_LOW_W] + 1'b1 :
                                    base[AXI_ADDR_W-1:RING_LOW_W];
    return {high, low_sum[RING_LOW_W-1:0]};
  endfunction

  typedef struct packed {
    addr_t      base;
    ring_log2_t size_log2;
  } ring_cfg_t;

  typedef struct packed {
    logic      dec_en;
    logic      enc_en;
    logic      cpl_en;
    logic      stop;
    logic      pack_en;
    ring_cfg_t dec_ring;
    ring_cfg_t enc_ring;
    ring_cfg_t cpl_ring;
    ring_idx_t dec_prod;
    ring_idx_t enc_prod;
    ring_idx_t cpl_cons;
  } queue_cfg_t;

  typedef struct packed {
    logic      valid;
    ring_idx_t ring_index;
  } abort_req_t;

  typedef struct packed {
    logic      idle;
    logic      dec_halt;
    logic      enc_halt;
    logic      cpl_halt;
    ring_idx_t dec_cons;
    ring_idx_t enc_cons;
    ring_idx_t cpl_prod;
  } queue_status_t;

  typedef struct packed {
    logic cpl_ring_err;
    logic enc_ring_err;
    logic dec_ring_err;
    logic cpl;
  } irq_cause_t;

  // completion interrupt coalescing
  localparam int unsigned COALESCE_COUNT_W = 16;
  localparam int unsigned COALESCE_TIMEOUT_W = 32;

  typedef struct packed {
    logic [COALESCE_COUNT_W-1:0]   count;
    logic [COALESCE_TIMEOUT_W-1:0] timeout;
  } irq_coalesce_t;

endpackage

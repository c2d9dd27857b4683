`include "pcp_assert.svh"

module pcp_queue_check
  import pcp_pkg::*;
(
  input  desc_t   desc_i,
  input  logic    encode_i,
  input  logic    pack_en_i,
  output job_t    job_o,
  output status_e status_o
);

  localparam int unsigned LEN_W = N_MAX_LOG2 + 2;
  localparam int unsigned N_LOG2_W = $bits(job_o.n_log2);
  localparam int unsigned LOAD_LOG2_W = 9;

  logic [LEN_W-1:0]       n_len;
  logic [LEN_W-1:0]       k_len;
  logic [LEN_W-1:0]       e_len;
  logic [L_MAX_LOG2-1:0]  list_log2;
  logic [LOAD_LOG2_W-1:0] list_load_log2;
  logic                   list_legal;
  logic                   list_multi;
  logic                   n_bad;
  logic                   k_bad;
  logic                   e_bad;
  logic                   crc_bad;
  logic                   list_bad;
  logic                   adaptive_bad;
  logic                   chase_on;
  logic                   chase_bad;
  logic                   flags_bad;
  logic [FRAMES_LOG2:0]   frames_log2;
  logic [LOAD_LOG2_W-1:0] pack_load_log2;
  logic                   multi_frame;
  logic                   frames_bad;
  logic                   pack_mode_bad;
  logic                   pack_size_bad;
  logic                   pack_unsupported;
  logic                   invalid;
  logic                   unsupported;
  logic                   unused_fields;

  // code lengths, saturated where a field is out of range
  assign n_len = n_bad ? '1 : LEN_W'(1) << desc_i.n_log2[N_LOG2_W-1:0];
  assign k_len = (desc_i.k_len > 16'(N_MAX)) ? '1 : LEN_W'(desc_i.k_len);
  assign e_len = (desc_i.e_len > 16'(N_MAX)) ? '1 : LEN_W'(desc_i.e_len);

  // list size, a power of two up to L_MAX
  always_comb begin
    list_legal = 1'b0;
    list_log2  = '0;
    for (int unsigned i = 0; i <= L_MAX_LOG2; i++) begin
      if (desc_i.list_size == 8'(1 << i)) begin
        list_legal = 1'b1;
        list_log2  = L_MAX_LOG2'(i);
      end
    end
  end

  // L * N above N_MAX, as a sum of logarithms
  assign list_load_log2 = LOAD_LOG2_W'(desc_i.n_log2) + LOAD_LOG2_W'(list_log2);

  // field checks
  assign n_bad        = (desc_i.n_log2 < 8'(N_MIN_LOG2)) || (desc_i.n_log2 > 8'(N_MAX_LOG2));
  assign k_bad        = (desc_i.k_len == '0) || (k_len > n_len);
  assign e_bad        = (desc_i.e_len < desc_i.k_len) || (e_len > n_len);
  assign crc_bad      = (desc_i.crc_len > 8'(CRC_MAX)) || (16'(desc_i.crc_len) >= desc_i.k_len);
  assign list_multi   = desc_i.list_size > 8'd1;
  assign list_bad     = !list_legal || (list_multi && desc_i.n_log2 > 8'(LIST_N_MAX_LOG2)) ||
                        (list_multi && (list_load_log2 > LOAD_LOG2_W'(N_MAX_LOG2)));
  assign adaptive_bad = desc_i.flags.adaptive &&
                        ((desc_i.crc_len == '0) || (desc_i.list_size == 8'd1));
  assign flags_bad    = |(desc_i.flags & ~(encode_i ? DESC_FLAGS_ENC_MASK : DESC_FLAGS_DEC_MASK));

  // P above 2^T leaves a bit of P - 1 set at or above bit T
  assign chase_on  = (desc_i.flags.chase_t != '0);
  assign chase_bad = chase_on && ((32'(desc_i.flags.chase_t) > CHASE_T_MAX) ||
                                  (desc_i.crc_len == '0) ||
                                  ((desc_i.flags.chase_p >> desc_i.flags.chase_t) != '0) ||
                                  (desc_i.e_len < 16'(desc_i.flags.chase_t)));

  // log2 of FRAMES + 1 rounded up to a power of two is the bit length of FRAMES, which matters
  // only where FRAMES is in range
  always_comb begin
    frames_log2 = '0;
    for (int unsigned i = 0; i < FRAMES_LOG2; i++) begin
      if (desc_i.frames[i]) begin
        frames_log2 = (FRAMES_LOG2 + 1)'(i + 1);
      end
    end
  end

  assign pack_load_log2 = LOAD_LOG2_W'(desc_i.n_log2) + LOAD_LOG2_W'(frames_log2);

  // packed checks, none of which applies while PACK_EN is clear
  assign multi_frame      = pack_en_i && (desc_i.frames != '0);
  assign frames_bad       = pack_en_i && (desc_i.frames > 8'(FRAMES_MAX - 1));
  assign pack_mode_bad    = multi_frame && ((desc_i.list_size != 8'd1) || desc_i.flags.adaptive ||
                                            desc_i.flags.combine || chase_on);
  assign pack_size_bad    = multi_frame && ((desc_i.n_log2 > 8'(LIST_N_MAX_LOG2)) ||
                                            (pack_load_log2 > LOAD_LOG2_W'(N_MAX_LOG2)));
  assign pack_unsupported = multi_frame && (encode_i ? !PACK_ENC_EN : !PACK_DEC_EN);

  assign invalid = n_bad || k_bad || e_bad || crc_bad || flags_bad || frames_bad ||
                   (!encode_i && (list_bad || adaptive_bad || chase_bad || pack_mode_bad ||
                                  pack_size_bad));

  assign unsupported = pack_unsupported ||
                       (!encode_i && ((!LIST_EN && (list_multi || desc_i.flags.adaptive)) ||
                                      (!COMBINE_EN && desc_i.flags.combine)));

  always_comb begin
    if (invalid) begin
      status_o = ST_INVALID;
    end else if (unsupported) begin
      status_o = ST_UNSUPPORTED;
    end else begin
      status_o = ST_OK;
    end
  end

  // job fields, truncated only where the status is already INVALID
  always_comb begin
    job_o            = '0;
    job_o.tag        = desc_i.tag;
    job_o.n_log2     = desc_i.n_log2[N_LOG2_W-1:0];
    job_o.k_len      = desc_i.k_len;
    job_o.e_len      = desc_i.e_len;
    job_o.crc_len    = desc_i.crc_len[4:0];
    job_o.crc_poly   = desc_i.crc_poly[23:0];
    job_o.crc_init   = desc_i.crc_init[23:0];
    job_o.flags      = desc_i.flags;
    job_o.list_size  = desc_i.list_size[LIST_W-1:0];
    job_o.profile_id = desc_i.profile_id;
    job_o.mask_addr  = desc_i.mask_addr;
    job_o.in_addr    = desc_i.in_addr;
    job_o.out_addr   = desc_i.out_addr;
    job_o.comb_addr  = desc_i.comb_addr;
    job_o.frames     = multi_frame ? frames_t'(desc_i.frames) : '0;
  end

  assign unused_fields = ^{desc_i.reserved_38, desc_i.crc_poly[31:24], desc_i.crc_init[31:24]};

endmodule

`include "pcp_assert.svh"

module pcp_crc_par
  import pcp_pkg::*;
#(
  parameter int unsigned WIDTH = LANES,
  localparam int unsigned BITS_W = $clog2(WIDTH + 1)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // job start: builds the next-state matrix, then idle_o rises
  input  logic                 init_i,
  input  logic [CRC_MAX-1:0]   poly_i,
  input  logic [4:0]           len_i,
  input  logic [CRC_MAX-1:0]   seed_i,

  // frames of one job: the register restarts from the seed after each frame's last word, and a
  // word of exactly tail_bits_i bits goes through a table of its own in one cycle
  input  logic                 framed_i = 1'b0,
  input  logic [BITS_W-1:0]    tail_bits_i = '0,

  // message bits, bit 0 first, data_bits_i valid bits in the low end
  input  logic                 data_valid_i,
  output logic                 data_ready_o,
  input  logic [WIDTH-1:0]     data_i,
  input  logic [BITS_W-1:0]    data_bits_i,
  input  logic                 data_end_i = 1'b0,

  // register value once every accepted bit is in, or for frames the value of the frame whose
  // last word was taken two cycles earlier
  output logic                 idle_o,
  output logic [CRC_MAX-1:0]   crc_o
);

  localparam int unsigned WIDTH_LOG2 = $clog2(WIDTH);
  localparam int unsigned CHUNKS = WIDTH_LOG2 + 1;
  localparam int unsigned BUILD_STEP = 4;
  localparam int unsigned BUILD_GROUPS = WIDTH / BUILD_STEP;
  localparam int unsigned GROUP_W = $clog2(BUILD_GROUPS + 1);
  localparam int unsigned SHIFT_W = $clog2(CRC_MAX + 1);

  typedef logic [CRC_MAX-1:0] crc_t;

  if (WIDTH < BUILD_STEP || (1 << WIDTH_LOG2) != WIDTH) begin : g_width_check
    $error("pcp_crc_par: WIDTH must be a power of two of at least 4");
  end

  // one message bit through the register, which is held left-aligned in CRC_MAX bits
  function automatic crc_t crc_step(crc_t state, crc_t poly);
    return (state << 1) ^ (state[CRC_MAX-1] ? poly : '0);
  endfunction

  crc_t                    poly_q;
  logic [SHIFT_W-1:0]      align_q;
  crc_t                    state_q;
  crc_t                    state_d;
  crc_t                    table_q [WIDTH];
  crc_t                    frontier_q;
  logic [GROUP_W-1:0]      build_q;
  logic [WIDTH-1:0]        rest_q;
  logic [BITS_W-1:0]       left_q;
  logic                    framed_q;
  logic [BITS_W-1:0]       tail_q;
  logic                    tail_on;
  logic                    tail_word_q;
  logic                    end_q;
  crc_t                    seed_q;
  crc_t                    result_q;
  crc_t                    tail_table_q [WIDTH];
  logic [GROUP_W-1:0]      tail_build_q;
  logic [1:0]              tail_pad_q;
  crc_t                    prior_q [BUILD_STEP];
  crc_t                    tail_group [BUILD_STEP];
  logic                    frame_done;
  crc_t                    frame_value;

  logic                    built;
  logic                    last_chunk;
  logic                    accept;
  logic [CHUNKS-1:0]       chunk_sel;
  logic [BITS_W-1:0]       chunk_bits;
  logic [WIDTH-1:0]        state_rev;
  logic [WIDTH-1:0]        head;
  logic [WIDTH-1:0]        inject;
  crc_t                    carry;
  logic [WIDTH-1:0]        rest_next;
  crc_t                    poly_init;
  crc_t                    seed_init;
  logic [SHIFT_W-1:0]      align_init;
  crc_t                    group [BUILD_STEP+1];

  assign built      = (build_q == '0);
  assign last_chunk = tail_word_q || ((left_q & (left_q - 1'b1)) == '0);
  assign tail_on    = (tail_q != '0);
  assign accept     = data_valid_i && data_ready_o;

  // gated by the reset because an empty register would otherwise look ready
  assign data_ready_o = rst_ni && built && last_chunk;
  assign idle_o       = built && (left_q == '0);
  assign crc_o        = (framed_q ? result_q : state_q) >> align_q;

  // alignment at job start
  assign align_init = SHIFT_W'(CRC_MAX) - SHIFT_W'(len_i);
  assign poly_init  = poly_i << align_init;
  assign seed_init  = seed_i << align_init;

  // largest power of two in the bits left
  always_comb begin
    chunk_sel = '0;
    for (int j = 0; j < CHUNKS; j++) begin
      if (left_q[j]) begin
        chunk_sel = '0;
        chunk_sel[j] = 1'b1;
      end
    end
  end

  // a chunk of 2^j bits is moved to the top of the word, where the table holds A^(2^j-1-i)·poly
  always_comb begin
    state_rev = '0;
    for (int i = 0; i < WIDTH && i < CRC_MAX; i++) begin
      state_rev[i] = state_q[CRC_MAX-1-i];
    end
    head       = rest_q ^ state_rev;
    inject     = '0;
    carry      = '0;
    rest_next  = '0;
    chunk_bits = '0;
    if (tail_word_q) begin
      inject     = head;
      carry      = state_q << tail_q;
      chunk_bits = left_q;
    end else begin
      for (int j = 0; j < CHUNKS; j++) begin
        inject |= {WIDTH{chunk_sel[j]}} & (head << (WIDTH - (1 << j)));
        rest_next |= {WIDTH{chunk_sel[j]}} & (rest_q >> (1 << j));
        chunk_bits |= {BITS_W{chunk_sel[j]}} & BITS_W'(1 << j);
        if ((1 << j) < CRC_MAX) begin
          carry |= {CRC_MAX{chunk_sel[j]}} & (state_q << (1 << j));
        end
      end
    end
  end

  always_comb begin
    state_d = carry;
    for (int p = 0; p < WIDTH; p++) begin
      state_d ^= {CRC_MAX{inject[p]}} & (tail_word_q ? tail_table_q[p] : table_q[p]);
    end
  end

  // a frame ends once its last word is through, and the next frame starts from the seed
  assign frame_done  = end_q && last_chunk;
  assign frame_value = (left_q != '0) ? state_d : state_q;

  // next group of table vectors
  always_comb begin
    group[0] = frontier_q;
    for (int t = 1; t <= BUILD_STEP; t++) begin
      group[t] = crc_step(group[t-1], poly_q);
    end
  end

  // control and register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q      <= '0;
      left_q       <= '0;
      poly_q       <= '0;
      align_q      <= '0;
      state_q      <= '0;
      seed_q       <= '0;
      framed_q     <= 1'b0;
      tail_q       <= '0;
      tail_word_q  <= 1'b0;
      end_q        <= 1'b0;
      tail_build_q <= '0;
      tail_pad_q   <= '0;
    end else if (init_i) begin
      build_q      <= GROUP_W'(BUILD_GROUPS);
      left_q       <= '0;
      poly_q       <= poly_init;
      align_q      <= align_init;
      state_q      <= seed_init;
      seed_q       <= seed_init;
      framed_q     <= framed_i;
      tail_q       <= tail_bits_i;
      tail_word_q  <= 1'b0;
      end_q        <= 1'b0;
      tail_build_q <= GROUP_W'((tail_bits_i + BITS_W'(BUILD_STEP - 1)) >> 2);
      tail_pad_q   <= 2'(-tail_bits_i);
    end else begin
      if (frame_done) begin
        state_q <= seed_q;
      end else if (left_q != '0) begin
        state_q <= state_d;
      end
      if (!built) begin
        build_q <= build_q - 1'b1;
      end
      if (tail_build_q != '0) begin
        tail_build_q <= tail_build_q - 1'b1;
      end
      if (accept) begin
        left_q      <= data_bits_i;
        tail_word_q <= tail_on && (data_bits_i == tail_q);
        end_q       <= framed_q && data_end_i;
      end else begin
        if (left_q != '0) begin
          left_q <= left_q - chunk_bits;
        end
        if (last_chunk) begin
          tail_word_q <= 1'b0;
          end_q       <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_done) begin
      result_q <= frame_value;
    end
  end

  // message and table build
  always_ff @(posedge clk_i) begin
    if (init_i) begin
      frontier_q <= poly_init;
    end else if (!built) begin
      frontier_q <= group[BUILD_STEP];
    end
    if (accept) begin
      rest_q <= data_i;
    end else if (left_q != '0) begin
      rest_q <= rest_next;
    end
  end

  // table shifts up one group a cycle, so the first vector built ends at the top
  always_ff @(posedge clk_i) begin
    if (!init_i && !built) begin
      for (int p = WIDTH - 1; p >= int'(BUILD_STEP); p--) begin
        table_q[p] <= table_q[p-BUILD_STEP];
      end
      for (int t = 0; t < int'(BUILD_STEP); t++) begin
        table_q[BUILD_STEP-1-t] <= group[t];
      end
    end
  end

  // tail table, the same vectors behind tail_pad_q zero vectors so that they end at the tail's top
  always_comb begin
    for (int t = 0; t < int'(BUILD_STEP); t++) begin
      tail_group[t] = '0;
      for (int pad = 0; pad < int'(BUILD_STEP); pad++) begin
        if (int'(tail_pad_q) == pad) begin
          tail_group[t] = (t >= pad) ? group[(t >= pad) ? t - pad : 0] :
                                       prior_q[(t < pad) ? int'(BUILD_STEP) + t - pad : 0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      for (int p = 0; p < WIDTH; p++) begin
        tail_table_q[p] <= '0;
      end
      for (int t = 0; t < int'(BUILD_STEP); t++) begin
        prior_q[t] <= '0;
      end
    end else if (tail_build_q != '0) begin
      for (int p = WIDTH - 1; p >= int'(BUILD_STEP); p--) begin
        tail_table_q[p] <= tail_table_q[p-BUILD_STEP];
      end
      for (int t = 0; t < int'(BUILD_STEP); t++) begin
        tail_table_q[BUILD_STEP-1-t] <= tail_group[t];
        prior_q[t]                   <= group[t];
      end
    end
  end

  `PCP_ASSERT_HANDSHAKE(data_hs_a, data_valid_i, data_ready_o, {data_i, data_bits_i}, clk_i, rst_ni)
  `PCP_ASSERT(data_bits_range_a, !data_valid_i || (data_bits_i <= BITS_W'(WIDTH)), clk_i, rst_ni)
  `PCP_ASSERT(len_range_a, !init_i || (len_i <= 5'(CRC_MAX)), clk_i, rst_ni)
  `PCP_ASSERT(init_no_data_a, !(init_i && accept), clk_i, rst_ni)
  `PCP_ASSERT(left_range_a, left_q <= BITS_W'(WIDTH), clk_i, rst_ni)
  `PCP_ASSERT(build_range_a, build_q <= GROUP_W'(BUILD_GROUPS), clk_i, rst_ni)
  `PCP_ASSERT(busy_while_build_a, built || (left_q == '0), clk_i, rst_ni)
  `PCP_ASSERT(chunk_onehot_a, (left_q == '0) || $onehot(chunk_sel), clk_i, rst_ni)
  `PCP_ASSERT(state_aligned_a, (state_q & ~({CRC_MAX{1'b1}} << align_q)) == '0, clk_i, rst_ni)
  `PCP_ASSERT(poly_aligned_a, (poly_q & ~({CRC_MAX{1'b1}} << align_q)) == '0, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(init_known_a, init_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(data_valid_known_a, data_valid_i, clk_i, rst_ni)
  `PCP_ASSERT(crc_known_a, !idle_o || framed_q || !$isunknown(crc_o), clk_i, rst_ni)
  `PCP_ASSERT(tail_range_a,
              !init_i || (tail_bits_i < BITS_W'(WIDTH) && (framed_i || tail_bits_i == '0)), clk_i,
              rst_ni)
  `PCP_ASSERT(tail_built_in_time_a, built || (tail_build_q <= build_q), clk_i, rst_ni)
  `PCP_ASSERT(end_only_framed_a, !(accept && data_end_i) || framed_q, clk_i, rst_ni)
  `PCP_ASSERT(
    framed_single_chunk_a,
    !(accept && framed_q) || (data_bits_i == '0) || (tail_on && data_bits_i == tail_q) || (data_bits_i == BITS_W'(WIDTH)),
    clk_i, rst_ni)
  `PCP_ASSERT(frame_reseeded_a, frame_done && !init_i |=> state_q == seed_q, clk_i, rst_ni)
  `PCP_ASSERT(frame_not_rebuilt_a, !(init_i && framed_q && (end_q || left_q != '0)), clk_i, rst_ni)
  `PCP_ASSERT(tail_head_clean_a, !tail_word_q || left_q == '0 || (rest_q >> tail_q) == '0, clk_i,
              rst_ni)
  `PCP_COVER(tail_word_c, tail_word_q && left_q != '0, clk_i, rst_ni)
  `PCP_COVER(frame_back_to_back_c, frame_done && accept && data_end_i, clk_i, rst_ni)

endmodule

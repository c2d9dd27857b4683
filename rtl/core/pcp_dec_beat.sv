`include "pcp_assert.svh"

module pcp_dec_beat
  import pcp_pkg::*;
  import pcp_core_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // job control
  input  logic                 start_i,
  input  stage_t               n_i,
  input  logic                 list_i,
  input  logic                 buf_i,
  input  chase_tag_t           tag_i,

  // beat of the step being issued
  input  logic                 go_i,
  input  op_e                  op_i,
  input  stage_t               stage_i,
  input  logic [DUR_W-1:0]     beat_i,
  input  logic [DUR_W-1:0]     beats_i,
  input  logic [DUR_W-1:0]     count_i,
  input  path_t                path_i,
  input  logic                 pack_i,
  input  path_t                span_i,
  input  spine_t               spine_i,

  // pointer rows of the list manager
  input  ptr_tab_t             ptr_i,
  output ptr_set_t             ptr_set_o,

  // channel buffer
  output logic                 ch_rd_en_o,
  output logic                 ch_rd_buf_o,
  output logic [CH_ADDR_W-1:0] ch_rd_addr_o,
  output chase_tag_t           ch_rd_tag_o,

  // issued beats, one register per pipeline cycle
  output beat_ctl_t            beat_c1_o,
  output beat_ctl_t            beat_c2_o,
  output beat_ctl_t            beat_c3_o,
  output beat_ctl_t            beat_c4_o
);

  // log2 of 64 / LANES, the words of each half bank below the first node of 128
  localparam int unsigned BASE_SHIFT = SMALL_MAX - LANES_LOG2;

  stage_t              n_q;
  logic                list_q;
  logic                buf_q;
  chase_tag_t          tag_q;
  path_t               rd_slot;
  logic [A_ADDR_W-1:0] wr_off;
  logic [A_ADDR_W-1:0] rd_off;
  beat_ctl_t           beat_c0;
  beat_ctl_t           beat_c1_q;
  beat_ctl_t           beat_c2_q;
  beat_ctl_t           beat_c3_q;
  beat_ctl_t           beat_c4_q;

  // path p starts at p * words(N), and words(N) is 2^(n-1-LANES_LOG2) - 64/LANES, so the product
  // is two shifts and a subtraction rather than a multiplier behind the 32-way pointer select
  function automatic logic [A_ADDR_W-1:0] path_offset(input path_t path, input stage_t n);
    logic [A_ADDR_W-1:0] wide;
    wide = A_ADDR_W'(path);
    return (wide << (n - stage_t'(LANES_LOG2) - 1'b1)) - (wide << BASE_SHIFT);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_q    <= '0;
      list_q <= 1'b0;
      buf_q  <= 1'b0;
      tag_q  <= '0;
    end else if (start_i) begin
      n_q    <= n_i;
      list_q <= list_i;
      buf_q  <= buf_i;
      tag_q  <= tag_i;
    end
  end

  // alpha slot of the node being read, the channel buffer at the root
  always_comb begin
    path_t [STAGES-1:0] row;
    row     = ptr_i[path_i].alpha;
    rd_slot = list_q ? '0 : path_i;
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (list_q && stage_i == stage_t'(s) && stage_i != n_q) begin
        rd_slot = row[s];
      end
    end
  end

  // a path writes its own slot and reads the alpha its pointer row names
  assign wr_off = path_offset(path_i, n_q);
  assign rd_off = path_offset(rd_slot, n_q);

  always_comb begin
    stage_t           child;
    logic [DUR_W-1:0] half_words;

    beat_c0         = '0;
    child           = stage_i - 1'b1;
    half_words      = beats_of(child);
    beat_c0.valid   = go_i;
    beat_c0.op      = op_i;
    beat_c0.stage   = stage_i;
    beat_c0.word    = BEAT_W'(beat_i);
    beat_c0.first   = (beat_i == '0);
    beat_c0.last    = (beat_i == beats_i - 1'b1);
    beat_c0.path    = path_i;
    beat_c0.pack    = pack_i;
    beat_c0.span    = span_i;
    beat_c0.rd_slot = rd_slot;
    beat_c0.spine   = spine_i;

    // frames follow each other in the channel buffer, so the root word is the beat of the step
    if (stage_i == n_q) begin
      beat_c0.src     = SRC_CH;
      beat_c0.rd_addr = RD_ADDR_W'(list_q ? beat_i : count_i);
    end else if (stage_i > stage_t'(SMALL_MAX)) begin
      beat_c0.src     = SRC_SRAM;
      beat_c0.rd_addr = RD_ADDR_W'(alpha_base(stage_i) + A_ADDR_W'(beat_i) + rd_off);
    end else begin
      beat_c0.src     = SRC_REG;
      beat_c0.rd_addr = '0;
    end

    if (op_i inside {OP_F, OP_G}) begin
      if (child > stage_t'(SMALL_MAX)) begin
        beat_c0.wr_sram = 1'b1;
        beat_c0.wr_bank = |(beat_i & half_words);
        beat_c0.wr_addr = alpha_base(child) + A_ADDR_W'(beat_i & (half_words - 1'b1)) + wr_off;
      end else begin
        beat_c0.wr_reg = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_c1_q <= '0;
      beat_c2_q <= '0;
      beat_c3_q <= '0;
      beat_c4_q <= '0;
    end else begin
      beat_c1_q <= beat_c0;
      beat_c2_q <= beat_c1_q;
      beat_c3_q <= beat_c2_q;
      beat_c4_q <= beat_c3_q;
    end
  end

  // pointer update with a path's first beat
  always_comb begin
    ptr_set_o       = '0;
    ptr_set_o.valid = list_q && go_i && (beat_i == '0);
    ptr_set_o.path  = path_i;
    ptr_set_o.op    = op_i;
    ptr_set_o.stage = stage_i;
  end

  assign beat_c1_o = beat_c1_q;
  assign beat_c2_o = beat_c2_q;
  assign beat_c3_o = beat_c3_q;
  assign beat_c4_o = beat_c4_q;

  assign ch_rd_en_o   = beat_c1_q.valid && (beat_c1_q.src == SRC_CH);
  assign ch_rd_buf_o  = buf_q;
  assign ch_rd_addr_o = CH_ADDR_W'(beat_c1_q.rd_addr);
  assign ch_rd_tag_o  = tag_q;

  `PCP_ASSERT(read_slot_of_path_a, list_q || !go_i || rd_slot == path_i, clk_i, rst_ni)
  `PCP_ASSERT(no_pack_in_list_a, !(go_i && list_q && (pack_i || span_i != '0)), clk_i, rst_ni)
  `PCP_ASSERT(pack_one_word_a, !(go_i && pack_i) || (beats_i == DUR_W'(1) && beat_i == '0), clk_i,
              rst_ni)
  `PCP_ASSERT(
    root_word_of_frame_a,
    !(go_i && !list_q && stage_i == n_q) || 32'(count_i) == (pack_i ? 32'(path_i) >> (LANES_LOG2 + 1 - 32'(n_q)) : 32'(path_i) * 32'(beats_i) + 32'(beat_i)),
    clk_i, rst_ni)
  `PCP_ASSERT(wr_offset_product_a,
              !(go_i && beat_c0.wr_sram) || wr_off == A_ADDR_W'(path_i * alpha_path_words(n_q)),
              clk_i, rst_ni)
  `PCP_ASSERT(rd_offset_product_a,
              !(go_i && beat_c0.src == SRC_SRAM) || rd_off == A_ADDR_W'(rd_slot * alpha_path_words(
              n_q)), clk_i, rst_ni)

`ifdef PCP_ASSERTIONS_ON
  // alpha of every slot and stage written by an f or g beat of the current attempt (DR-35)
  logic [L_MAX-1:0][STAGES-1:0] alpha_written_q;
  logic                         read_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_written_q <= '0;
    end else if (start_i) begin
      alpha_written_q <= '0;
    end else if (go_i && op_i inside {OP_F, OP_G} && stage_i != '0) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (p >= 32'(path_i) && p <= 32'(path_i) + 32'(span_i)) begin
          alpha_written_q[p][stage_i-1'b1] <= 1'b1;
        end
      end
    end
  end

  // every frame of a packed beat reads its own slot
  always_comb begin
    read_written = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (p >= 32'(rd_slot) && p <= 32'(rd_slot) + 32'(span_i) && !alpha_written_q[p][stage_i]) begin
        read_written = 1'b0;
      end
    end
    if (beat_c0.src == SRC_CH) begin
      read_written = 1'b1;
    end
  end

  `PCP_ASSERT(alpha_read_written_a, !go_i || read_written, clk_i, rst_ni)
`endif

  `PCP_ASSERT(start_not_in_beat_a, !(start_i && go_i), clk_i, rst_ni)
  `PCP_ASSERT(channel_read_of_root_a, !ch_rd_en_o || beat_c1_q.stage == n_q, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(beat_valid_known_a, beat_c1_q.valid, clk_i, rst_ni)

endmodule

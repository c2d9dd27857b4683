`include "pcp_assert.svh"

module pcp_llr_place
  import pcp_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // job shape, held through the load
  input  logic                               clear_i,
  input  logic                               combining_i,
  input  logic [3:0]                         n_log2_i,
  input  frames_t                            frames_i,

  // chunk from the split, with the stored bytes of its positions
  input  logic                               go_i,
  input  logic [BEAT_BYTES-1:0][CH_W-1:0]    chunk_llr_i,
  input  logic [BEAT_BYTES-1:0][7:0]         stored_i,
  input  logic [N_MAX_LOG2-5:0]              chunk_idx_i,
  input  frames_t                            chunk_frame_i,
  input  logic                               chunk_last_i,
  input  logic                               chunk_half_i,
  input  logic [N_MAX_LOG2-6:0]              chunk_slot_i,
  input  logic                               chunk_tail_i,

  // the chunk as written, for the ranking
  output logic                               chunk_valid_o,
  output logic [N_MAX_LOG2-5:0]              chunk_idx_o,
  output logic [BEAT_BYTES-1:0][CH_W-1:0]    chunk_sum_o,

  // half words into the channel buffer
  output logic                               wr_en_o,
  output logic                               wr_half_o,
  output logic [CH_ADDR_W-1:0]               wr_addr_o,
  output logic [LANES-1:0][CH_W-1:0]         wr_data_o
);

  localparam int unsigned CHUNK = BEAT_BYTES;
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK);
  localparam int unsigned CHUNK_IDX_W = N_MAX_LOG2 - CHUNK_LOG2;
  localparam int unsigned SLOT_W = CHUNK_IDX_W - 1;
  localparam int unsigned GROUPS = LANES / CHUNK;
  localparam int unsigned GROUPS_LOG2 = LANES_LOG2 - CHUNK_LOG2;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? GROUPS_LOG2 : 1;

  // chunk stage
  logic                       chunk_valid_q;
  logic [CHUNK-1:0][CH_W-1:0] chunk_data_q;
  logic [CHUNK_IDX_W-1:0]     chunk_idx_q;
  frames_t                    chunk_frame_q;
  logic                       chunk_last_q;
  logic                       chunk_half_q;
  logic [SLOT_W-1:0]          chunk_slot_q;
  logic                       chunk_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= go_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      chunk_data_q  <= chunk_llr_i;
      chunk_idx_q   <= chunk_idx_i;
      chunk_frame_q <= chunk_frame_i;
      chunk_last_q  <= chunk_last_i;
      chunk_half_q  <= chunk_half_i;
      chunk_slot_q  <= chunk_slot_i;
      chunk_tail_q  <= chunk_tail_i;
    end
  end

  assign chunk_valid_o = chunk_valid_q;
  assign chunk_idx_o   = chunk_idx_q;

  // stored bytes added to the channel llrs
  if (COMBINE_EN) begin : g_combine
    logic [CHUNK-1:0][7:0] chunk_stored_q;

    always_ff @(posedge clk_i) begin
      if (go_i) begin
        chunk_stored_q <= combining_i ? stored_i : '0;
      end
    end

    always_comb begin
      for (int j = 0; j < CHUNK; j++) begin
        logic signed [8:0] sum;
        sum = 9'(signed'(chunk_data_q[j])) + 9'(signed'(chunk_stored_q[j]));
        if (sum > 9'sd31) begin
          chunk_sum_o[j] = CH_W'(31);
        end else if (sum < -9'sd31) begin
          chunk_sum_o[j] = CH_W'(-31);
        end else begin
          chunk_sum_o[j] = CH_W'(sum);
        end
      end
    end
  end else begin : g_plain
    assign chunk_sum_o = chunk_data_q;

    logic unused_stored;
    assign unused_stored = ^{combining_i, stored_i};
  end

  // One half word is gathered for each half, because the chunks of one frame alternate between
  // the halves and a word of N / 2 below LANES holds the chunks of several frames.
  logic [1:0][GROUPS-1:0][CHUNK-1:0][CH_W-1:0] word_q;
  logic [GROUPS-1:0][CHUNK-1:0][CH_W-1:0]      word_next;
  logic [GROUP_W-1:0]                          chunk_group;
  logic                                        word_end;
  logic                                        wr_en_q;
  logic                                        wr_half_q;
  logic [CH_ADDR_W-1:0]                        wr_addr_q;
  logic [LANES-1:0][CH_W-1:0]                  wr_data_q;

  assign chunk_group = GROUP_W'(chunk_slot_q & SLOT_W'(GROUPS - 1));
  assign word_end    = (32'(chunk_group) == GROUPS - 1) || chunk_tail_q;

  always_comb begin
    word_next              = word_q[chunk_half_q];
    word_next[chunk_group] = chunk_sum_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= chunk_valid_q && word_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      word_q <= '0;
    end else if (chunk_valid_q) begin
      word_q[chunk_half_q] <= word_end ? '0 : word_next;
    end
    if (chunk_valid_q && word_end) begin
      wr_half_q <= chunk_half_q;
      wr_addr_q <= CH_ADDR_W'(chunk_slot_q >> GROUPS_LOG2);
      wr_data_q <= word_next;
    end
  end

  assign wr_en_o   = wr_en_q;
  assign wr_half_o = wr_half_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;

  // checks, with the next slot of each half kept for them
  logic [1:0][SLOT_W:0]    next_slot_q;
  logic [SLOT_W:0]         frame_slots;
  logic [SLOT_W+1:0]       job_slots;
  logic [SLOT_W+1:0]       frame_base;
  logic [N_MAX_LOG2:0]     frame_placed_q;

  assign frame_slots = (SLOT_W + 1)'(1) << (n_log2_i - 4'(CHUNK_LOG2 + 1));
  assign job_slots   = (SLOT_W + 2)'({1'b0, frames_i} + 1'b1) << (n_log2_i - 4'(CHUNK_LOG2 + 1));
  assign frame_base  = (SLOT_W + 2)'(chunk_frame_q) << (n_log2_i - 4'(CHUNK_LOG2 + 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_slot_q    <= '0;
      frame_placed_q <= '0;
    end else if (clear_i) begin
      next_slot_q    <= '0;
      frame_placed_q <= '0;
    end else if (chunk_valid_q) begin
      next_slot_q[chunk_half_q] <= (SLOT_W + 1)'(chunk_slot_q) + 1'b1;
      frame_placed_q            <= chunk_last_q ? '0 : frame_placed_q + (N_MAX_LOG2 + 1)'(CHUNK);
    end
  end

  `PCP_ASSERT(slot_order_a,
              !chunk_valid_q || ((SLOT_W + 1)'(chunk_slot_q) == next_slot_q[chunk_half_q]), clk_i,
              rst_ni)
  `PCP_ASSERT(
    slot_frame_a,
    !chunk_valid_q || (((SLOT_W + 2)'(chunk_slot_q) >= frame_base) && ((SLOT_W + 2)'(chunk_slot_q) < frame_base + (SLOT_W + 2)'(frame_slots))),
    clk_i, rst_ni)
  `PCP_ASSERT(
    frame_placed_a,
    !(chunk_valid_q && chunk_last_q) || (frame_placed_q + (N_MAX_LOG2 + 1)'(CHUNK) == (N_MAX_LOG2 + 1)'(1) << n_log2_i),
    clk_i, rst_ni)
  `PCP_ASSERT(
    tail_a, !(chunk_valid_q && chunk_tail_q) || ((SLOT_W + 2)'(chunk_slot_q) + 1'b1 == job_slots),
    clk_i, rst_ni)
  `PCP_ASSERT(write_region_a, !wr_en_q || (((SLOT_W + 2)'(wr_addr_q) << GROUPS_LOG2) < job_slots),
              clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(chunk_valid_known_a, chunk_valid_q, clk_i, rst_ni)

endmodule

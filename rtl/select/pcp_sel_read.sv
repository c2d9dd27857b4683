`include "pcp_assert.svh"

module pcp_sel_read
  import pcp_pkg::*;
#(
  localparam int unsigned CNT_W = LANES_LOG2 + 1,
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned SLOT_W = $clog2(PROF_SLOTS)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // reads of one pass over the codeword of the ranked path
  input  logic                   start_i,
  input  logic                   run_i,
  input  logic [WORD_IDX_W:0]    words_i,
  input  logic [3:0]             n_log2_i,
  input  logic [SLOT_W-1:0]      prof_slot_i,

  // frames of a packed job, read in turn as ranks 0 to frames_i
  input  frames_t                frames_i,
  output frames_t                frame_o,

  // codeword port of the core
  output logic                   cw_rd_en_o,
  output logic [CW_ADDR_W-1:0]   cw_rd_addr_o,
  input  logic [LANES-1:0]       cw_rd_data_i,

  // mask port of the profile cache
  output logic                   mask_rd_en_o,
  output logic [MASK_ADDR_W-1:0] mask_rd_addr_o,
  input  logic [LANES-1:0]       mask_rd_data_i,

  // extracted words, in codeword order
  input  logic                   flush_i,
  output logic                   word_valid_o,
  input  logic                   word_ready_i,
  output logic                   word_last_o,
  output logic                   word_end_o,
  output logic [LANES-1:0]       word_cw_o,
  output logic [LANES-1:0]       word_bits_o,
  output logic [CNT_W-1:0]       word_count_o,

  // no read in flight, and the data of the last word returning this cycle
  output logic                   idle_o,
  output logic                   last_read_o
);

  localparam int unsigned EXTRACT_LAT = 5;
  localparam int unsigned FIFO_DEPTH = CW_RD_LAT + EXTRACT_LAT + 2;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic             last;
    logic             frame_end;
    logic [LANES-1:0] cw;
    logic [LANES-1:0] bits;
    logic [CNT_W-1:0] count;
  } word_t;

  logic [WORD_IDX_W:0]    rd_next_q;
  logic                   rd_issue;
  logic [FIFO_CNT_W-1:0]  inflight_q;
  logic [FIFO_CNT_W-1:0]  fifo_count;
  logic                   mask_en_q;
  logic [MASK_ADDR_W-1:0] mask_addr_q;
  logic [CW_RD_LAT-1:0]   cw_pipe_q;
  logic [CW_RD_LAT-1:0]   cw_last_q;
  logic [CW_RD_LAT-1:0]   cw_end_q;
  frames_t                frame_q;
  logic                   word_end;
  logic                   frame_end;
  logic [LANES-1:0]       lane_valid;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_valid[j] = (n_log2_i >= 4'(LANES_LOG2)) || (j < (32'(1) << n_log2_i));
    end
  end

  // codeword and mask reads, the mask one cycle later to align the latencies
  // a read is issued only with room for its word, counted from the reads in flight
  assign rd_issue       = run_i && (rd_next_q < words_i) &&
                          ((inflight_q + fifo_count) < FIFO_CNT_W'(FIFO_DEPTH));
  assign cw_rd_en_o     = rd_issue;
  assign cw_rd_addr_o   = CW_ADDR_W'(rd_next_q);
  assign frame_o        = frame_q;
  assign word_end       = (rd_next_q + 1'b1 == words_i);
  assign frame_end      = word_end && (frames_i != '0);
  assign mask_rd_en_o   = mask_en_q;
  assign mask_rd_addr_o = mask_addr_q;
  assign last_read_o    = cw_pipe_q[CW_RD_LAT-1] && cw_last_q[CW_RD_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_next_q <= '0;
      frame_q   <= '0;
      mask_en_q <= 1'b0;
      cw_pipe_q <= '0;
      cw_last_q <= '0;
      cw_end_q  <= '0;
    end else begin
      if (start_i) begin
        rd_next_q <= '0;
        frame_q   <= '0;
      end else if (rd_issue && word_end && frame_q != frames_i) begin
        rd_next_q <= '0;
        frame_q   <= frame_q + 1'b1;
      end else if (rd_issue) begin
        rd_next_q <= rd_next_q + 1'b1;
      end
      mask_en_q <= rd_issue;
      cw_pipe_q <= {cw_pipe_q[CW_RD_LAT-2:0], rd_issue};
      cw_last_q <= {cw_last_q[CW_RD_LAT-2:0], rd_issue && word_end && (frame_q == frames_i)};
      cw_end_q  <= {cw_end_q[CW_RD_LAT-2:0], rd_issue && frame_end};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      mask_addr_q <= {prof_slot_i, WORD_IDX_W'(rd_next_q)};
    end
  end

  // information bit extraction
  logic             ext_valid;
  logic             ext_last;
  logic             ext_end;
  logic [LANES-1:0] ext_cw;
  logic [LANES-1:0] ext_bits;
  logic [CNT_W-1:0] ext_count;

  pcp_sel_extract u_extract (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (cw_pipe_q[CW_RD_LAT-1]),
    .last_i  (cw_last_q[CW_RD_LAT-1]),
    .end_i   (cw_end_q[CW_RD_LAT-1]),
    .cw_i    (cw_rd_data_i & lane_valid),
    .mask_i  (mask_rd_data_i | ~lane_valid),
    .valid_o (ext_valid),
    .last_o  (ext_last),
    .end_o   (ext_end),
    .cw_o    (ext_cw),
    .bits_o  (ext_bits),
    .count_o (ext_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + FIFO_CNT_W'(rd_issue) - FIFO_CNT_W'(ext_valid);
    end
  end

  assign idle_o = (inflight_q == '0);

  // extracted words
  word_t fifo_in;
  word_t fifo_out;
  logic  fifo_in_ready;

  assign fifo_in.last  = ext_last;
  assign fifo_in.frame_end = ext_end;
  assign fifo_in.cw    = ext_cw;
  assign fifo_in.bits  = ext_bits;
  assign fifo_in.count = ext_count;

  pcp_fifo #(
    .data_t (word_t),
    .DEPTH  (FIFO_DEPTH)
  ) u_word_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (ext_valid),
    .in_ready_o  (fifo_in_ready),
    .in_data_i   (fifo_in),
    .out_valid_o (word_valid_o),
    .out_ready_i (word_ready_i),
    .out_data_o  (fifo_out),
    .count_o     (fifo_count)
  );

  assign word_last_o  = fifo_out.last;
  assign word_end_o   = fifo_out.frame_end;
  assign word_cw_o    = fifo_out.cw;
  assign word_bits_o  = fifo_out.bits;
  assign word_count_o = fifo_out.count;

  // checks
  `PCP_ASSERT(mask_read_paired_a, mask_rd_en_o == cw_pipe_q[0], clk_i, rst_ni)
  `PCP_ASSERT(word_fifo_room_a, !ext_valid || fifo_in_ready, clk_i, rst_ni)
  `PCP_ASSERT(reads_in_range_a, !rd_issue || rd_next_q < words_i, clk_i, rst_ni)
  `PCP_ASSERT(inflight_range_a, inflight_q <= FIFO_CNT_W'(FIFO_DEPTH), clk_i, rst_ni)
  `PCP_ASSERT(start_not_reading_a, !(start_i && rd_issue), clk_i, rst_ni)
`ifdef PCP_ASSERTIONS_ON
  logic    issued_q;
  logic    issued_end_q;
  frames_t issued_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q       <= 1'b0;
      issued_end_q   <= 1'b0;
      issued_frame_q <= '0;
    end else if (start_i) begin
      issued_q <= 1'b0;
    end else if (rd_issue) begin
      issued_q       <= 1'b1;
      issued_end_q   <= word_end;
      issued_frame_q <= frame_q;
    end
  end
`endif

  `PCP_ASSERT(first_read_at_start_a,
              !(rd_issue && !issued_q) || (frame_q == '0 && rd_next_q == '0), clk_i, rst_ni)
  `PCP_ASSERT(
    frames_in_order_a,
    !(rd_issue && issued_q) || (issued_end_q ? (frame_q == issued_frame_q + 1'b1 && rd_next_q == '0) : (frame_q == issued_frame_q)),
    clk_i, rst_ni)
  `PCP_COVER(frame_read_follows_c, rd_issue && issued_q && issued_end_q, clk_i, rst_ni)
  `PCP_ASSERT(frame_in_range_a, frame_q <= frames_i, clk_i, rst_ni)
  `PCP_ASSERT(last_ends_frame_a, !(ext_valid && ext_last && frames_i != '0) || ext_end, clk_i,
              rst_ni)
  `PCP_ASSERT(flush_not_reading_a, !flush_i || (idle_o && !rd_issue), clk_i, rst_ni)

endmodule

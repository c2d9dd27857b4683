`include "pcp_assert.svh"

module pcp_sel_crc
  import pcp_pkg::*;
#(
  localparam int unsigned CNT_W = LANES_LOG2 + 1,
  localparam int unsigned FRAME_CNT_W = FRAMES_LOG2 + 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // crc of the job or pass about to start
  input  logic               init_i,
  input  logic [CRC_MAX-1:0] init_poly_i,
  input  logic [4:0]         init_len_i,
  input  logic [CRC_MAX-1:0] init_seed_i,
  input  logic               init_framed_i,
  input  logic [CNT_W-1:0]   init_tail_i,

  // crc length of the job in progress, zero for none
  input  logic [4:0]         crc_len_i,
  input  frames_t            frames_i,

  // payload length of the job or pass about to start, taken at clear
  input  logic               clear_i,
  input  logic [15:0]        payload_len_i,

  // information bits of one word, low end first
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  logic [LANES-1:0]   in_bits_i,
  input  logic [CNT_W-1:0]   in_count_i,
  input  logic               in_end_i,

  // emit the partial last word
  input  logic               tail_i,
  output logic               empty_o,

  // payload words as the crc takes them
  output logic               word_valid_o,
  output logic               word_taken_o,
  output logic [LANES-1:0]   word_o,
  output logic [CNT_W-1:0]   word_bits_o,
  output logic               word_end_o,

  // verdict once the crc is idle after the last word
  output logic               idle_o,
  output logic               match_o,

  // verdicts of a packed job, frame f in bit f, and every frame checked
  output logic [FRAMES_MAX-1:0]  frame_pass_o,
  output logic [FRAME_CNT_W-1:0] frames_checked_o,
  output logic                   frames_done_o
);

  logic               crc_on;
  logic               crc_ready;
  logic               word_ready;
  logic [CNT_W-1:0]   word_bits;
  logic [CRC_MAX-1:0] window;
  logic [CRC_MAX-1:0] crc_value;
  logic               word_end;
  logic [CRC_MAX-1:0] word_window;
  logic               end_taken;

  assign crc_on       = (crc_len_i != '0);
  assign word_ready   = !crc_on || crc_ready;
  assign word_taken_o = word_valid_o && word_ready;
  assign word_bits_o  = word_bits;
  assign word_end_o   = word_end;
  assign end_taken    = crc_on && word_taken_o && word_end;

  // payload packing
  pcp_sel_pack u_pack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .payload_len_i (payload_len_i),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready_o),
    .in_bits_i     (in_bits_i),
    .in_count_i    (in_count_i),
    .in_end_i      (in_end_i),
    .tail_i        (tail_i),
    .empty_o       (empty_o),
    .out_valid_o   (word_valid_o),
    .out_ready_i   (word_ready),
    .out_word_o    (word_o),
    .out_bits_o    (word_bits),
    .out_end_o     (word_end),
    .window_o      (window),
    .out_window_o  (word_window)
  );

  pcp_crc_par #(
    .WIDTH(LANES)
  ) u_crc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_i       (init_i),
    .poly_i       (init_poly_i),
    .len_i        (init_len_i),
    .seed_i       (init_seed_i),
    .framed_i     (init_framed_i),
    .tail_bits_i  (init_tail_i),
    .data_valid_i (crc_on && word_valid_o),
    .data_ready_o (crc_ready),
    .data_i       (word_o),
    .data_bits_i  (word_bits),
    .data_end_i   (word_end),
    .idle_o       (idle_o),
    .crc_o        (crc_value)
  );

  // received against computed crc
  function automatic logic crc_matches(logic [CRC_MAX-1:0] value, logic [CRC_MAX-1:0] received,
                                       logic [4:0] len);
    logic same;
    same = 1'b1;
    for (int j = 0; j < CRC_MAX; j++) begin
      if (5'(j) < len && value[j] != received[CRC_MAX-1-j]) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  assign match_o = crc_matches(crc_value, window, crc_len_i);

  // frame verdicts, the frame's value leaving the engine two cycles after its last word
  logic [1:0]                  end_pipe_q;
  logic [1:0][CRC_MAX-1:0]     window_pipe_q;
  logic [FRAME_CNT_W-1:0]      checked_q;
  logic [FRAMES_MAX-1:0]       pass_q;
  logic                        frame_match;

  assign frame_match = crc_matches(crc_value, window_pipe_q[1], crc_len_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_pipe_q <= '0;
      checked_q  <= '0;
      pass_q     <= '0;
    end else if (clear_i) begin
      end_pipe_q <= '0;
      checked_q  <= '0;
      pass_q     <= '0;
    end else begin
      end_pipe_q <= {end_pipe_q[0], end_taken};
      if (end_pipe_q[1]) begin
        checked_q                         <= checked_q + 1'b1;
        pass_q[FRAMES_LOG2'(checked_q)] <= frame_match;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    window_pipe_q <= {window_pipe_q[0], word_window};
  end

  assign frame_pass_o     = pass_q;
  assign frames_checked_o = checked_q;
  assign frames_done_o = (checked_q == FRAME_CNT_W'(frames_i) + 1'b1);

  `PCP_ASSERT(frames_in_range_a, checked_q <= FRAME_CNT_W'(frames_i) + 1'b1, clk_i, rst_ni)
  `PCP_ASSERT(frame_check_in_range_a, !end_pipe_q[1] || !frames_done_o, clk_i, rst_ni)
  `PCP_ASSERT(frame_end_single_a, !end_taken || frames_i != '0, clk_i, rst_ni)
  `PCP_COVER(frame_fails_c, end_pipe_q[1] && !frame_match, clk_i, rst_ni)
  `PCP_COVER(frame_checks_back_to_back_c, end_pipe_q == 2'b11, clk_i, rst_ni)

endmodule

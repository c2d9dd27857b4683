`include "pcp_assert.svh"

module pcp_sel_crc
  import pcp_pkg::*;
#(
  localparam int unsigned CNT_W = LANES_LOG2 + 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // crc of the job or pass about to start
  input  logic               init_i,
  input  logic [CRC_MAX-1:0] init_poly_i,
  input  logic [4:0]         init_len_i,
  input  logic [CRC_MAX-1:0] init_seed_i,

  // crc length of the job in progress, zero for none
  input  logic [4:0]         crc_len_i,

  // payload length of the job or pass about to start, taken at clear
  input  logic               clear_i,
  input  logic [15:0]        payload_len_i,

  // information bits of one word, low end first
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  logic [LANES-1:0]   in_bits_i,
  input  logic [CNT_W-1:0]   in_count_i,

  // emit the partial last word
  input  logic               tail_i,
  output logic               empty_o,

  // payload words as the crc takes them
  output logic               word_valid_o,
  output logic               word_taken_o,
  output logic [LANES-1:0]   word_o,

  // verdict once the crc is idle after the last word
  output logic               idle_o,
  output logic               match_o
);

  logic               crc_on;
  logic               crc_ready;
  logic               word_ready;
  logic [CNT_W-1:0]   word_bits;
  logic [CRC_MAX-1:0] window;
  logic [CRC_MAX-1:0] crc_value;

  assign crc_on       = (crc_len_i != '0);
  assign word_ready   = !crc_on || crc_ready;
  assign word_taken_o = word_valid_o && word_ready;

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
    .tail_i        (tail_i),
    .empty_o       (empty_o),
    .out_valid_o   (word_valid_o),
    .out_ready_i   (word_ready),
    .out_word_o    (word_o),
    .out_bits_o    (word_bits),
    .window_o      (window)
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
    .data_valid_i (crc_on && word_valid_o),
    .data_ready_o (crc_ready),
    .data_i       (word_o),
    .data_bits_i  (word_bits),
    .idle_o       (idle_o),
    .crc_o        (crc_value)
  );

  // received against computed crc
  always_comb begin
    match_o = 1'b1;
    for (int j = 0; j < CRC_MAX; j++) begin
      if (5'(j) < crc_len_i && crc_value[j] != window[CRC_MAX-1-j]) begin
        match_o = 1'b0;
      end
    end
  end

endmodule

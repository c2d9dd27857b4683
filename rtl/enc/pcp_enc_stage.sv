`include "pcp_assert.svh"

// fifo fill levels are not needed here
/* verilator lint_off PINCONNECTEMPTY */

module pcp_enc_stage
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
#(
  parameter int unsigned SPAN_LOG2 = 1,
  localparam int unsigned COUNT_W = (SPAN_LOG2 > 0) ? SPAN_LOG2 : 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               step_i,
  input  logic [COUNT_W-1:0] count_i,
  input  enc_slot_t          slot_i,
  input  lane_word_t         word_i,
  output enc_slot_t          slot_o,
  output lane_word_t         word_o
);

  localparam int unsigned SPAN = 1 << SPAN_LOG2;

  // frame starts inside the delay line, which delayed frames enter at least min(2 * SPAN, 2^PAD_LOG2)
  // steps apart, with room for one more in the step the oldest leaves
  localparam int unsigned MARKS = (SPAN_LOG2 >= PAD_LOG2) ? 2 << (SPAN_LOG2 - PAD_LOG2) : 1;

  typedef struct packed {
    logic [COUNT_W-1:0] stamp;
    words_log2_t        words_log2;
    words_log2_t        stages;
  } marker_t;

  logic               used;
  logic               upper;
  logic [SPAN_LOG2:0] index;
  logic [SPAN_LOG2:0] index_q;
  lane_word_t         held;

  logic               mark_push;
  logic               mark_ready;
  logic               mark_valid;
  marker_t            mark_in;
  marker_t            mark;
  logic               held_sof;
  logic               held_valid;
  word_idx_t          held_left_q;
  words_log2_t        held_log2_q;
  words_log2_t        held_stages_q;

  // a frame goes through the delay line when it takes this stage, and passes by otherwise
  assign used = slot_i.valid && (32'(slot_i.stages) > SPAN_LOG2);

  // word index in the frame, whose bit SPAN_LOG2 marks the upper half of a 2 * SPAN block
  assign index = slot_i.sof ? '0 : index_q;
  assign upper = used && index[SPAN_LOG2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (step_i && slot_i.valid) begin
      index_q <= index + 1'b1;
    end
  end

  // the word SPAN steps back, into which a word of the upper half folds
  if (SPAN_LOG2 == 0) begin : g_reg
    lane_word_t held_q;

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        held_q <= word_i;
      end
    end

    assign held = held_q;
  end else begin : g_ram
    logic [SPAN_LOG2-1:0] next_count;

    assign next_count = count_i + 1'b1;

    // unregistered read, so the data stays aligned to steps across stalls
    pcp_ram_1r1w #(
      .DEPTH   (SPAN),
      .WIDTH   (LANES),
      .OUT_REG (1'b0)
    ) u_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (step_i),
      .wr_addr_i (count_i),
      .wr_data_i (word_i),
      .rd_en_i   (step_i),
      .rd_addr_i (next_count),
      .rd_data_o (held)
    );
  end

  // a delayed frame leaves SPAN steps after it entered, when the step count is back at its stamp
  assign mark_push = step_i && used && slot_i.sof;
  assign mark_in   = '{stamp: count_i, words_log2: slot_i.words_log2, stages: slot_i.stages};

  if (MARKS > 1) begin : g_marks
    pcp_fifo #(
      .data_t (marker_t),
      .DEPTH  (MARKS)
    ) u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .in_valid_i  (mark_push),
      .in_ready_o  (mark_ready),
      .in_data_i   (mark_in),
      .out_valid_o (mark_valid),
      .out_ready_i (step_i && held_sof),
      .out_data_o  (mark),
      .count_o     ()
    );
  end else begin : g_mark
    logic    mark_valid_q;
    marker_t mark_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mark_valid_q <= 1'b0;
        mark_q       <= '0;
      end else if (mark_push) begin
        mark_valid_q <= 1'b1;
        mark_q       <= mark_in;
      end else if (step_i && held_sof) begin
        mark_valid_q <= 1'b0;
      end
    end

    assign mark_ready = !mark_valid_q || (step_i && held_sof);
    assign mark_valid = mark_valid_q;
    assign mark       = mark_q;
  end

  if (SPAN_LOG2 == 0) begin : g_next
    logic unused_stamp;

    assign unused_stamp = ^mark.stamp;
    assign held_sof     = mark_valid;
  end else begin : g_stamp
    assign held_sof = mark_valid && (count_i == mark.stamp);
  end

  assign held_valid = held_sof || (held_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_left_q   <= '0;
      held_log2_q   <= '0;
      held_stages_q <= '0;
    end else if (step_i) begin
      if (held_sof) begin
        held_left_q   <= word_idx_t'(((WORD_IDX_W + 1)'(1) << mark.words_log2) - 1'b1);
        held_log2_q   <= mark.words_log2;
        held_stages_q <= mark.stages;
      end else if (held_left_q != '0) begin
        held_left_q <= held_left_q - 1'b1;
      end
    end
  end

  // the delayed word, or the input word of a frame that does not take this stage
  always_comb begin
    if (held_valid) begin
      slot_o.valid      = 1'b1;
      slot_o.sof        = held_sof;
      slot_o.words_log2 = held_sof ? mark.words_log2 : held_log2_q;
      slot_o.stages     = held_sof ? mark.stages : held_stages_q;
      word_o            = held ^ (upper ? word_i : '0);
    end else begin
      slot_o.valid      = slot_i.valid && !used;
      slot_o.sof        = slot_i.sof;
      slot_o.words_log2 = slot_i.words_log2;
      slot_o.stages     = slot_i.stages;
      word_o            = word_i;
    end
  end

  `PCP_ASSERT(no_collision_a, !(step_i && held_valid && slot_i.valid && !used), clk_i, rst_ni)
  `PCP_ASSERT(upper_has_partner_a, !(step_i && upper) || held_valid, clk_i, rst_ni)
  `PCP_ASSERT(mark_room_a, !mark_push || mark_ready, clk_i, rst_ni)
  `PCP_ASSERT(frames_apart_a, !held_sof || (held_left_q == '0), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(step_known_a, step_i, clk_i, rst_ni)
  `PCP_ASSERT(slot_known_a, !step_i || !$isunknown(slot_i.valid), clk_i, rst_ni)

endmodule

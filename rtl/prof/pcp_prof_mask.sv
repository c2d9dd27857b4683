`include "pcp_assert.svh"

module pcp_prof_mask
  import pcp_pkg::*;
  import pcp_prof_pkg::*;
#(
  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2,
  localparam int unsigned WEIGHT_W   = N_MAX_LOG2 + 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic                  start_i,
  input  addr_t                 addr_i,
  input  logic [3:0]            n_log2_i,
  input  logic                  abort_i,

  // mask read client
  output logic                  rd_req_valid_o,
  input  logic                  rd_req_ready_i,
  output dma_req_t              rd_req_o,
  output logic                  rd_cancel_o,
  input  logic                  rd_beat_valid_i,
  output logic                  rd_beat_ready_o,
  input  dma_rd_beat_t          rd_beat_i,

  // mask words in order, bits above N set, with their classes for the upper tree
  output logic                  word_valid_o,
  output logic [WORD_IDX_W-1:0] word_idx_o,
  output logic [LANES-1:0]      word_o,
  output node_flags_t           word_flags_o,

  output logic                  done_o,
  output status_e               status_o,
  output logic [WEIGHT_W-1:0]   weight_o
);

  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / LANES;
  localparam int unsigned WIB_W = (WORDS_PER_BEAT > 1) ? $clog2(WORDS_PER_BEAT) : 1;
  localparam int unsigned GROUPS = LANES / 8;
  localparam int unsigned CNT_W = LANES_LOG2 + 1;

  if (LANES > AXI_DATA_W || LANES < 16) begin : g_lanes_check
    $error("pcp_prof_mask supports 16 to 128 lanes");
  end

  typedef enum logic [2:0] {
    M_IDLE,
    M_REQ,
    M_DATA,
    M_DRAIN,
    M_DONE
  } mask_state_e;

  mask_state_e state_q;
  logic        seen_last_q;
  logic        killed_q;
  status_e     status_q;
  logic [3:0]  n_log2_q;
  logic [WORD_IDX_W:0] words_total;

  logic              have_beat_q;
  beat_t             beat_q;
  logic [WIB_W-1:0]  wib_q;
  logic [WORD_IDX_W:0] word_cnt_q;
  logic [2:0]        drain_q;

  // N / LANES mask words, at least one
  assign words_total = (n_log2_q > 4'(LANES_LOG2)) ?
                       (WORD_IDX_W + 1)'(1) << (n_log2_q - 4'(LANES_LOG2)) :
                       (WORD_IDX_W + 1)'(1);

  // request
  assign rd_req_valid_o = (state_q == M_REQ);
  assign rd_req_o.addr  = addr_i;
  assign rd_req_o.len   = 32'(1) << (n_log2_q - 4'd3);
  assign rd_req_o.sg    = 1'b0;
  assign rd_cancel_o    = (state_q == M_DATA) && !seen_last_q && killed_q;

  // word emission
  logic              emit;
  logic              beat_done;
  logic [LANES-1:0]  word_raw;
  logic [LANES-1:0]  word_pad;

  assign emit      = have_beat_q;
  assign word_raw  = beat_q[32'(wib_q) * LANES +: LANES];
  assign beat_done = emit && ((32'(wib_q) == WORDS_PER_BEAT - 1) ||
                              (word_cnt_q + 1'b1 == words_total));

  always_comb begin
    word_pad = word_raw;
    for (int j = 0; j < LANES; j++) begin
      if ((n_log2_q < 4'(LANES_LOG2)) && (j >= (32'(1) << n_log2_q))) begin
        word_pad[j] = 1'b1;
      end
    end
  end

  assign rd_beat_ready_o = (state_q == M_DATA) && !seen_last_q && (!have_beat_q || beat_done);

  logic beat_take;
  logic beat_failed;
  assign beat_take   = rd_beat_valid_i && rd_beat_ready_o;
  assign beat_failed = rd_beat_valid_i && (rd_beat_i.status != ST_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= M_IDLE;
      seen_last_q  <= 1'b0;
      killed_q     <= 1'b0;
      status_q     <= ST_OK;
      n_log2_q     <= '0;
      have_beat_q  <= 1'b0;
      wib_q        <= '0;
      word_cnt_q   <= '0;
      drain_q      <= '0;
    end else begin
      case (state_q)
        M_IDLE: begin
          if (start_i) begin
            state_q      <= M_REQ;
            n_log2_q     <= n_log2_i;
            seen_last_q  <= 1'b0;
            killed_q     <= 1'b0;
            status_q     <= ST_OK;
            have_beat_q  <= 1'b0;
            wib_q        <= '0;
            word_cnt_q   <= '0;
          end
        end
        M_REQ: begin
          if (rd_req_ready_i) begin
            state_q <= M_DATA;
          end
        end
        M_DATA: begin
          if (emit) begin
            word_cnt_q <= word_cnt_q + 1'b1;
            wib_q      <= beat_done ? '0 : wib_q + 1'b1;
          end
          if (beat_done) begin
            have_beat_q <= 1'b0;
          end
          if (abort_i) begin
            killed_q    <= 1'b1;
            have_beat_q <= 1'b0;
          end
          // a failed read is taken from the port, ahead of the words of the beat in hand
          if (beat_failed && status_q == ST_OK) begin
            status_q <= rd_beat_i.status;
          end
          if (beat_take) begin
            if (rd_beat_i.last) begin
              seen_last_q <= 1'b1;
            end
            if (rd_beat_i.status == ST_OK && rd_beat_i.bytes != '0 && !abort_i && !killed_q) begin
              have_beat_q <= 1'b1;
            end
          end
          if (seen_last_q && !have_beat_q) begin
            if (status_q == ST_OK && (killed_q || abort_i)) begin
              status_q <= ST_ABORTED;
            end else if (status_q == ST_OK && word_cnt_q != words_total) begin
              // a short transfer cannot be classified
              status_q <= ST_DMA_ERROR;
            end
            drain_q <= 3'd4;
            state_q <= M_DRAIN;
          end
        end
        M_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == 3'd1) begin
            state_q <= M_DONE;
          end
        end
        M_DONE: begin
          state_q <= M_IDLE;
        end
        default: state_q <= M_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      beat_q <= rd_beat_i.data;
    end
  end

  assign done_o   = (state_q == M_DONE);
  assign status_o = status_q;

  // mask ram write
  logic                  word_write;
  logic                  word_valid_q;
  logic [WORD_IDX_W-1:0] word_idx_q;
  logic [LANES-1:0]      word_q;
  node_flags_t           word_flags_q;

  assign word_write = emit && !abort_i && !killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= word_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_write) begin
      word_idx_q      <= WORD_IDX_W'(word_cnt_q);
      word_q          <= word_pad;
      word_flags_q.all_frozen <= &word_pad;
      word_flags_q.all_info   <= ~|word_pad;
      word_flags_q.rep        <= !word_pad[LANES-1] && (&word_pad[LANES-2:0]);
      word_flags_q.spc        <= word_pad[0] && !(|word_pad[LANES-1:1]);
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_idx_o   = word_idx_q;
  assign word_o       = word_q;
  assign word_flags_o = word_flags_q;

  // clear-bit count, two pipeline stages
  logic [GROUPS-1:0][3:0] group_cnt_q;
  logic                   group_valid_q;
  logic [CNT_W-1:0]       word_cnt_sum;
  logic [WEIGHT_W-1:0]    weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= word_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_write) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_cnt_q[g] <= 4'($countones(~word_pad[g*8+:8]));
      end
    end
  end

  always_comb begin
    word_cnt_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      word_cnt_sum = word_cnt_sum + CNT_W'(group_cnt_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else if (start_i && state_q == M_IDLE) begin
      weight_q <= '0;
    end else if (group_valid_q) begin
      weight_q <= weight_q + WEIGHT_W'(word_cnt_sum);
    end
  end

  assign weight_o = weight_q;

  `PCP_ASSERT_HANDSHAKE(req_hs_a, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `PCP_ASSERT(start_idle_a, !start_i || state_q == M_IDLE, clk_i, rst_ni)
  `PCP_ASSERT(failed_raised_a, (state_q == M_DATA && beat_failed) |=> (status_q != ST_OK), clk_i,
              rst_ni)
  `PCP_ASSERT(beat_bytes_a, !beat_take || rd_beat_i.last || rd_beat_i.bytes == 5'd16, clk_i, rst_ni)
  `PCP_ASSERT(error_last_a, !beat_take || rd_beat_i.status == ST_OK || rd_beat_i.last, clk_i,
              rst_ni)
  `PCP_ASSERT(no_extra_words_a, !word_write || word_cnt_q < words_total, clk_i, rst_ni)
  `PCP_ASSERT(cancel_held_a, (rd_cancel_o && !(beat_take && rd_beat_i.last)) |=> rd_cancel_o,
              clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(beat_valid_known_a, rd_beat_valid_i, clk_i, rst_ni)

endmodule

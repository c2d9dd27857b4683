`include "pcp_assert.svh"

module pcp_comb_wb
  import pcp_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // write-back of one loaded job
  input  logic                            start_i,
  input  logic                            start_buf_i,
  input  logic [3:0]                      start_n_log2_i,
  input  dma_req_t                        start_req_i,
  output logic                            idle_o,

  // per channel buffer: write-back not yet done, done with every response OKAY, and the
  // status of a failed one
  input  logic [1:0]                      clear_i,
  output logic [1:0]                      pending_o,
  output logic [1:0]                      written_o,
  output status_e [1:0]                   status_o,

  // channel buffer read, granted in cycles the decoder leaves the buffer free
  input  logic                            ch_grant_i,
  output logic                            ch_rd_en_o,
  output logic                            ch_rd_buf_o,
  output logic [CH_ADDR_W-1:0]            ch_rd_addr_o,
  input  logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data_i,

  // combining buffer write client
  output logic                            wr_req_valid_o,
  input  logic                            wr_req_ready_i,
  output dma_req_t                        wr_req_o,
  output logic                            wr_beat_valid_o,
  input  logic                            wr_beat_ready_i,
  output dma_wr_beat_t                    wr_beat_o,
  input  logic                            wr_done_valid_i,
  output logic                            wr_done_ready_o,
  input  status_e                         wr_done_status_i
);

  localparam int unsigned CHUNK = BEAT_BYTES;
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK);
  localparam int unsigned SUB_LOG2 = LANES_LOG2 - CHUNK_LOG2;
  localparam int unsigned SUB_W = (SUB_LOG2 > 0) ? SUB_LOG2 : 1;
  localparam int unsigned BEAT_CNT_W = N_MAX_LOG2 - CHUNK_LOG2 + 1;
  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned WORD_CNT_W = $clog2(WORD_DEPTH + 1);

  typedef logic [LANES-1:0][CH_W-1:0] ch_word_t;

  typedef enum logic [1:0] {
    W_IDLE,
    W_REQ,
    W_RUN,
    W_DONE
  } wb_state_e;

  wb_state_e             state_q;
  logic                  buf_q;
  logic [3:0]            n_log2_q;
  dma_req_t              req_q;
  logic [1:0]            pending_q;
  logic [1:0]            written_q;
  status_e [1:0]         status_q;

  // words per half buffer and beats per word
  logic [3:0]            half_log2;
  logic [CH_ADDR_W-1:0]  last_addr;
  logic [SUB_W-1:0]      last_sub;

  assign half_log2 = n_log2_q - 4'd1;
  assign last_addr = (half_log2 >= 4'(LANES_LOG2)) ?
                     CH_ADDR_W'((CH_ADDR_W + 1)'(1) << (half_log2 - 4'(LANES_LOG2))) - 1'b1 : '0;
  assign last_sub  = (half_log2 >= 4'(LANES_LOG2)) ? SUB_W'(LANES / CHUNK - 1) :
                     SUB_W'((SUB_W + 1)'(1) << (half_log2 - 4'(CHUNK_LOG2))) - 1'b1;

  // word reads, half 0 first
  logic                  rd_more_q;
  logic                  rd_half_q;
  logic [CH_ADDR_W-1:0]  rd_addr_q;
  logic [RAM_RD_LAT-1:0] pipe_valid_q;
  logic [RAM_RD_LAT-1:0] pipe_half_q;
  logic [WORD_CNT_W-1:0] word_count;
  logic [WORD_CNT_W-1:0] in_flight;
  logic                  issue;
  logic                  word_ready;
  logic                  word_valid;
  ch_word_t              word;
  logic                  word_pop;

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < int'(RAM_RD_LAT); i++) begin
      in_flight += WORD_CNT_W'(pipe_valid_q[i]);
    end
  end

  assign issue = (state_q == W_RUN) && rd_more_q && ch_grant_i &&
                 (word_count + in_flight < WORD_CNT_W'(WORD_DEPTH));

  assign ch_rd_en_o   = issue;
  assign ch_rd_buf_o  = buf_q;
  assign ch_rd_addr_o = rd_addr_q;

  pcp_fifo #(
    .data_t (ch_word_t),
    .DEPTH  (WORD_DEPTH)
  ) u_words (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (pipe_valid_q[RAM_RD_LAT-1]),
    .in_ready_o  (word_ready),
    .in_data_i   (ch_rd_data_i[pipe_half_q[RAM_RD_LAT-1]]),
    .out_valid_o (word_valid),
    .out_ready_i (word_pop),
    .out_data_o  (word),
    .count_o     (word_count)
  );

  // beats of sixteen sign-extended sums
  logic [SUB_W-1:0]      sub_q;
  logic [BEAT_CNT_W-1:0] beats_left_q;
  logic                  beat_take;
  logic                  last_beat;

  assign last_beat       = (beats_left_q == BEAT_CNT_W'(1));
  assign wr_beat_valid_o = (state_q == W_RUN) && word_valid;
  assign beat_take       = wr_beat_valid_o && wr_beat_ready_i;
  assign word_pop        = beat_take && (sub_q == last_sub);

  always_comb begin
    wr_beat_o.last = last_beat;
    for (int j = 0; j < int'(CHUNK); j++) begin
      logic [CH_W-1:0] sum;
      sum = word[((SUB_LOG2 > 0) ? (32'(sub_q) << CHUNK_LOG2) : 32'd0) + j];
      wr_beat_o.data[8*j +: 8] = 8'(signed'(sum));
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= W_IDLE;
      buf_q        <= 1'b0;
      n_log2_q     <= 4'(N_MIN_LOG2);
      req_q        <= '0;
      pending_q    <= '0;
      written_q    <= '0;
      status_q     <= {ST_OK, ST_OK};
      rd_more_q    <= 1'b0;
      rd_half_q    <= 1'b0;
      rd_addr_q    <= '0;
      pipe_valid_q <= '0;
      pipe_half_q  <= '0;
      sub_q        <= '0;
      beats_left_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[RAM_RD_LAT-2:0], issue};
      pipe_half_q  <= {pipe_half_q[RAM_RD_LAT-2:0], rd_half_q};
      written_q    <= written_q & ~clear_i;
      for (int b = 0; b < 2; b++) begin
        if (clear_i[b]) begin
          status_q[b] <= ST_OK;
        end
      end

      if (issue) begin
        if (rd_addr_q == last_addr) begin
          rd_addr_q <= '0;
          rd_half_q <= 1'b1;
          rd_more_q <= !rd_half_q;
        end else begin
          rd_addr_q <= rd_addr_q + 1'b1;
        end
      end

      if (beat_take) begin
        sub_q        <= word_pop ? '0 : sub_q + 1'b1;
        beats_left_q <= beats_left_q - 1'b1;
      end

      unique case (state_q)
        W_IDLE: begin
          if (start_i) begin
            state_q            <= W_REQ;
            buf_q              <= start_buf_i;
            n_log2_q           <= start_n_log2_i;
            req_q              <= start_req_i;
            pending_q[start_buf_i] <= 1'b1;
            written_q[start_buf_i] <= 1'b0;
            status_q[start_buf_i]  <= ST_OK;
            rd_more_q          <= 1'b1;
            rd_half_q          <= 1'b0;
            rd_addr_q          <= '0;
            sub_q              <= '0;
            beats_left_q       <= BEAT_CNT_W'((BEAT_CNT_W + 1)'(1) << (start_n_log2_i - 4'(CHUNK_LOG2)));
          end
        end
        W_REQ: begin
          if (wr_req_ready_i) begin
            state_q <= W_RUN;
          end
        end
        W_RUN: begin
          if (beat_take && last_beat) begin
            state_q <= W_DONE;
          end
        end
        W_DONE: begin
          if (wr_done_valid_i) begin
            state_q          <= W_IDLE;
            pending_q[buf_q] <= 1'b0;
            written_q[buf_q] <= (wr_done_status_i == ST_OK);
            status_q[buf_q]  <= wr_done_status_i;
          end
        end
        default: state_q <= W_IDLE;
      endcase
    end
  end

  assign wr_req_valid_o  = (state_q == W_REQ);
  assign wr_req_o        = req_q;
  assign wr_done_ready_o = (state_q == W_DONE);
  assign idle_o          = (state_q == W_IDLE);
  assign pending_o       = pending_q;
  assign written_o       = written_q;
  assign status_o        = status_q;

  // checks
  `PCP_ASSERT_HANDSHAKE(req_hs_a, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(beat_hs_a, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o, clk_i, rst_ni)
  `PCP_ASSERT(start_idle_a, start_i |-> (state_q == W_IDLE), clk_i, rst_ni)
  `PCP_ASSERT(start_len_a, start_i |-> (start_req_i.len == 32'(1) << start_n_log2_i), clk_i, rst_ni)
  `PCP_ASSERT(word_room_a, pipe_valid_q[RAM_RD_LAT-1] |-> word_ready, clk_i, rst_ni)
  `PCP_ASSERT(reads_done_a,
              (state_q == W_DONE) |-> (!rd_more_q && !word_valid && pipe_valid_q == '0), clk_i,
              rst_ni)
  `PCP_ASSERT(pending_one_a, $onehot0(pending_q), clk_i, rst_ni)
  `PCP_ASSERT(pending_busy_a, (pending_q != '0) == (state_q != W_IDLE), clk_i, rst_ni)
  `PCP_ASSERT(clear_idle_a, (clear_i & pending_q) == '0, clk_i, rst_ni)
  `PCP_ASSERT(done_expected_a, wr_done_valid_i |-> (state_q == W_DONE), clk_i, rst_ni)
  `PCP_ASSERT(done_status_a,
              wr_done_valid_i |-> (wr_done_status_i inside {ST_OK, ST_DMA_ERROR, ST_SG_ERROR}),
              clk_i, rst_ni)
  `PCP_ASSERT(written_done_a, (pending_q & written_q) == '0, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(status_known_a, status_q, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(start_known_a, start_i, clk_i, rst_ni)

  // a buffer pending or written holds no failure
  for (genvar b = 0; b < 2; b++) begin : g_outcome
    `PCP_ASSERT(outcome_a, !(pending_q[b] || written_q[b]) || (status_q[b] == ST_OK), clk_i, rst_ni)
  end

endmodule

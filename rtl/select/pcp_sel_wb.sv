`include "pcp_assert.svh"

module pcp_sel_wb
  import pcp_pkg::*;
#(
  localparam int unsigned LINE_ADDR_W = N_MAX_LOG2 - $clog2(AXI_DATA_W)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // selected jobs, in order
  input  logic                   in_valid_i,
  output logic                   in_ready_o,
  input  dec_token_t             in_token_i,
  input  logic                   in_uses_buf_i,

  // finished jobs to the queue
  output logic                   done_valid_o,
  input  logic                   done_ready_i,
  output dec_token_t             done_o,

  input  logic [JOB_SLOTS-1:0]   abort_i,
  output logic                   wb_start_valid_o,
  output job_id_t                wb_start_id_o,

  // result buffer read port, RAM_RD_LAT cycles
  output logic                   res_rd_en_o,
  output logic [LINE_ADDR_W-1:0] res_rd_addr_o,
  input  beat_t                  res_rd_data_i,
  output logic                   res_free_o,

  // result write client
  output logic                   wr_req_valid_o,
  input  logic                   wr_req_ready_i,
  output dma_req_t               wr_req_o,
  output logic                   wr_beat_valid_o,
  input  logic                   wr_beat_ready_i,
  output dma_wr_beat_t           wr_beat_o,
  input  logic                   wr_done_valid_i,
  output logic                   wr_done_ready_o,
  input  status_e                wr_done_status_i
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [2:0] {
    B_IDLE,
    B_CHECK,
    B_REQ,
    B_DATA,
    B_WAIT,
    B_OUT
  } wb_state_e;

  wb_state_e         state_q;
  dec_token_t        tok_q;
  logic              uses_q;
  logic              req_raised_q;
  logic              aborted;
  logic              late_abort;
  logic [15:0]       payload_len;
  logic [15:0]       frame_len;
  logic [5:0]        frame_count;
  logic [21:0]       total_len;
  logic [31:0]       byte_len;
  logic [LINE_ADDR_W:0] beats;

  assign aborted     = abort_i[tok_q.job.id];
  assign payload_len = tok_q.job.k_len - 16'(tok_q.job.crc_len);
  assign frame_len   = tok_q.job.flags.out_codeword ?
                       (16'(1) << (tok_q.job.n_log2 - 4'd3)) :
                       16'((17'(payload_len) + 17'd7) >> 3);
  assign beats       = (LINE_ADDR_W + 1)'((byte_len + 32'd15) >> 4);

  // the frames of a packed job follow each other in one transfer
  assign frame_count = 6'(tok_q.job.frames) + 6'd1;
  assign total_len   = 22'(frame_len) * 22'(frame_count);

  logic [31:0] byte_len_q;

  always_ff @(posedge clk_i) begin
    if (state_q == B_CHECK) begin
      byte_len_q <= 32'(total_len);
    end
  end

  assign byte_len = byte_len_q;

  // request
  // an abort registered one cycle late still wins until the request is raised
  assign late_abort       = (state_q == B_REQ) && !req_raised_q && aborted;
  assign wr_req_valid_o   = (state_q == B_REQ) && !late_abort;
  assign wr_req_o.addr    = tok_q.job.out_addr;
  assign wr_req_o.len     = byte_len;
  assign wr_req_o.sg      = tok_q.job.flags.out_sg;
  assign wb_start_valid_o = (state_q == B_REQ) && !req_raised_q && !aborted;
  assign wb_start_id_o    = tok_q.job.id;

  // result lines into a small beat fifo
  logic [LINE_ADDR_W:0]    rd_next_q;
  logic [RAM_RD_LAT-1:0]   rd_pipe_q;
  logic [RAM_RD_LAT-1:0]   last_pipe_q;
  logic [FIFO_CNT_W-1:0]   rd_inflight;
  logic [FIFO_CNT_W-1:0]   fifo_count;
  logic                    fifo_in_ready;
  logic                    fifo_out_valid;
  dma_wr_beat_t            fifo_out;
  dma_wr_beat_t            fifo_in;
  logic                    rd_issue;
  logic                    beat_take;

  always_comb begin
    rd_inflight = '0;
    for (int i = 0; i < RAM_RD_LAT; i++) begin
      rd_inflight = rd_inflight + FIFO_CNT_W'(rd_pipe_q[i]);
    end
  end

  assign rd_issue      = (state_q == B_DATA) && (rd_next_q < beats) &&
                         ((fifo_count + rd_inflight) < FIFO_CNT_W'(FIFO_DEPTH));
  assign res_rd_en_o   = rd_issue;
  assign res_rd_addr_o = LINE_ADDR_W'(rd_next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q   <= '0;
      last_pipe_q <= '0;
    end else begin
      rd_pipe_q   <= {rd_pipe_q[RAM_RD_LAT-2:0], rd_issue};
      last_pipe_q <= {last_pipe_q[RAM_RD_LAT-2:0], rd_issue && (rd_next_q + 1'b1 == beats)};
    end
  end

  assign fifo_in.data = res_rd_data_i;
  assign fifo_in.last = last_pipe_q[RAM_RD_LAT-1];

  pcp_fifo #(
    .data_t (dma_wr_beat_t),
    .DEPTH  (FIFO_DEPTH)
  ) u_beat_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (rd_pipe_q[RAM_RD_LAT-1]),
    .in_ready_o  (fifo_in_ready),
    .in_data_i   (fifo_in),
    .out_valid_o (fifo_out_valid),
    .out_ready_i (wr_beat_ready_i),
    .out_data_o  (fifo_out),
    .count_o     (fifo_count)
  );

  assign wr_beat_valid_o = fifo_out_valid;
  assign wr_beat_o       = fifo_out;
  assign beat_take       = wr_beat_valid_o && wr_beat_ready_i;
  assign wr_done_ready_o = (state_q == B_WAIT);

  // control
  assign in_ready_o   = (state_q == B_IDLE);
  assign done_valid_o = (state_q == B_OUT);
  assign done_o       = tok_q;
  assign res_free_o   = uses_q && (((state_q == B_DATA) && beat_take && fifo_out.last) ||
                                   ((state_q == B_CHECK) && (tok_q.status != ST_OK || aborted)) ||
                                   late_abort);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= B_IDLE;
      uses_q       <= 1'b0;
      req_raised_q <= 1'b0;
      rd_next_q    <= '0;
    end else begin
      case (state_q)
        B_IDLE: begin
          if (in_valid_i) begin
            uses_q  <= in_uses_buf_i;
            state_q <= B_CHECK;
          end
        end
        B_CHECK: begin
          req_raised_q <= 1'b0;
          rd_next_q    <= '0;
          state_q      <= (tok_q.status == ST_OK && !aborted) ? B_REQ : B_OUT;
        end
        B_REQ: begin
          req_raised_q <= 1'b1;
          if (late_abort) begin
            state_q <= B_OUT;
          end else if (wr_req_ready_i) begin
            state_q <= B_DATA;
          end
        end
        B_DATA: begin
          if (rd_issue) begin
            rd_next_q <= rd_next_q + 1'b1;
          end
          if (beat_take && fifo_out.last) begin
            state_q <= B_WAIT;
          end
        end
        B_WAIT: begin
          if (wr_done_valid_i) begin
            state_q <= B_OUT;
          end
        end
        B_OUT: begin
          if (done_ready_i) begin
            state_q <= B_IDLE;
          end
        end
        default: state_q <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      tok_q <= in_token_i;
    end else if ((state_q == B_CHECK && tok_q.status == ST_OK && aborted) || late_abort) begin
      tok_q.status   <= ST_ABORTED;
      tok_q.crc_pass <= '0;
    end else if (state_q == B_WAIT && wr_done_valid_i && wr_done_status_i != ST_OK) begin
      tok_q.status   <= wr_done_status_i;
      tok_q.crc_pass <= '0;
    end
  end

  `PCP_ASSERT_HANDSHAKE(in_hs_a, in_valid_i, in_ready_o, {in_token_i, in_uses_buf_i}, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(done_hs_a, done_valid_o, done_ready_i, done_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(req_hs_a, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(beat_hs_a, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o, clk_i, rst_ni)
  `PCP_ASSERT(beat_fifo_room_a, !rd_pipe_q[RAM_RD_LAT-1] || fifo_in_ready, clk_i, rst_ni)
  `PCP_ASSERT(wb_start_with_request_a, !wb_start_valid_o || wr_req_valid_o, clk_i, rst_ni)
  `PCP_ASSERT(done_when_waiting_a, !wr_done_valid_i || state_q == B_WAIT, clk_i, rst_ni)
  `PCP_ASSERT(beats_only_in_data_a, !wr_beat_valid_o || state_q == B_DATA, clk_i, rst_ni)
  `PCP_ASSERT(beats_range_a,
              state_q != B_DATA || (beats != '0 && beats <= (LINE_ADDR_W + 1)'(1 << LINE_ADDR_W)),
              clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(done_valid_known_a, wr_done_valid_i, clk_i, rst_ni)
  `PCP_ASSERT(crc_pass_only_ok_a, !done_valid_o || tok_q.status == ST_OK || tok_q.crc_pass == '0,
              clk_i, rst_ni)
  `PCP_ASSERT(result_fits_buffer_a, state_q != B_DATA || byte_len <= 32'(N_MAX / 8), clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

// fifo fill levels are not needed here
/* verilator lint_off PINCONNECTEMPTY */

module pcp_enc_wr
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic          dispatch_i,
  input  job_id_t       dispatch_id_i,

  output job_id_t       job_id_o,
  input  dma_req_t      job_req_i,
  input  logic          job_stop_i,
  input  logic          job_abort_i,
  input  logic          job_dropped_i,

  input  logic          beat_valid_i,
  output logic          beat_ready_o,
  input  dma_wr_beat_t  beat_i,

  output logic          wr_req_valid_o,
  input  logic          wr_req_ready_i,
  output dma_req_t      wr_req_o,
  output logic          wr_beat_valid_o,
  input  logic          wr_beat_ready_i,
  output dma_wr_beat_t  wr_beat_o,
  input  logic          wr_done_valid_i,
  output logic          wr_done_ready_o,
  input  status_e       wr_done_status_i,

  output logic          wb_start_valid_o,
  output job_id_t       wb_start_id_o,

  output enc_report_t   report_o,

  // jobs ended by their write response, and jobs that wrote nothing
  output logic          finish_o,
  output job_id_t       finish_id_o,
  output logic          skip_o,
  output job_id_t       skip_id_o,
  output logic          drop_clear_o
);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_REQ,
    WR_DATA,
    WR_DROP
  } state_e;

  state_e    state_q;
  dma_req_t  req_q;
  logic      req_shown_q;
  logic      id_valid;
  logic      id_ready;
  logic      id_pop;
  logic      beat_fire;
  logic      frame_end;
  logic      pass_over;

  logic      resp_push;
  logic      resp_room;
  logic      resp_valid;
  job_id_t   resp_id;
  logic      resp_pop;

  pcp_fifo #(
    .data_t (job_id_t),
    .DEPTH  (JOB_SLOTS)
  ) u_ids (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (dispatch_i),
    .in_ready_o  (id_ready),
    .in_data_i   (dispatch_id_i),
    .out_valid_o (id_valid),
    .out_ready_i (id_pop),
    .out_data_o  (job_id_o),
    .count_o     ()
  );

  // a job whose frame was dropped before the writer has no beats and ends at once
  assign pass_over = (state_q == WR_IDLE) && id_valid && job_dropped_i;

  // a failed or aborted job's beats are dropped, but once the request is out its beats must follow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WR_IDLE;
      req_q       <= '0;
      req_shown_q <= 1'b0;
    end else begin
      req_shown_q <= (state_q == WR_REQ);
      unique case (state_q)
        WR_IDLE: begin
          if (id_valid && !job_dropped_i && beat_valid_i) begin
            if (job_stop_i || job_abort_i) begin
              state_q <= WR_DROP;
            end else if (resp_room) begin
              state_q <= WR_REQ;
              req_q   <= job_req_i;
            end
          end
        end
        WR_REQ: begin
          if (wr_req_ready_i) begin
            state_q <= WR_DATA;
          end
        end
        WR_DATA: begin
          if (beat_fire && beat_i.last) begin
            state_q <= WR_IDLE;
          end
        end
        WR_DROP: begin
          if (beat_valid_i && beat_i.last) begin
            state_q <= WR_IDLE;
          end
        end
        default: state_q <= WR_IDLE;
      endcase
    end
  end

  assign wr_req_valid_o  = (state_q == WR_REQ);
  assign wr_req_o        = req_q;
  assign wr_beat_valid_o = (state_q == WR_DATA) && beat_valid_i;
  assign wr_beat_o       = beat_i;
  assign beat_fire       = wr_beat_valid_o && wr_beat_ready_i;
  assign beat_ready_o    = beat_fire || (state_q == WR_DROP);

  // write-back begins in the first cycle of the request, which cannot be withdrawn once raised
  assign wb_start_valid_o = (state_q == WR_REQ) && !req_shown_q;
  assign wb_start_id_o    = job_id_o;

  assign frame_end = (beat_fire && beat_i.last) ||
                     ((state_q == WR_DROP) && beat_valid_i && beat_i.last);
  assign id_pop       = frame_end || pass_over;
  assign skip_o       = ((state_q == WR_DROP) && beat_valid_i && beat_i.last) || pass_over;
  assign skip_id_o    = job_id_o;
  assign drop_clear_o = pass_over;

  // jobs whose request was taken, in order, waiting for their write response
  assign resp_push = wr_req_valid_o && wr_req_ready_i;

  pcp_fifo #(
    .data_t (job_id_t),
    .DEPTH  (ENC_WR_OPEN)
  ) u_resp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (resp_push),
    .in_ready_o  (resp_room),
    .in_data_i   (job_id_o),
    .out_valid_o (resp_valid),
    .out_ready_i (resp_pop),
    .out_data_o  (resp_id),
    .count_o     ()
  );

  assign wr_done_ready_o = resp_valid;
  assign resp_pop        = wr_done_valid_i && resp_valid;
  assign finish_o        = resp_pop;
  assign finish_id_o     = resp_id;

  assign report_o = '{valid: resp_pop && (wr_done_status_i != ST_OK),
                      id: resp_id,
                      status: wr_done_status_i};

  `PCP_ASSERT(dispatch_room_a, !dispatch_i || id_ready, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(wr_req_hs_a, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(wr_beat_hs_a, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o, clk_i, rst_ni)
  `PCP_ASSERT(resp_push_room_a, !resp_push || resp_room, clk_i, rst_ni)
  `PCP_ASSERT(done_when_waiting_a, !wr_done_valid_i || resp_valid, clk_i, rst_ni)
  `PCP_ASSERT(done_status_a,
              !wr_done_valid_i || wr_done_status_i inside {ST_OK, ST_DMA_ERROR, ST_SG_ERROR},
              clk_i, rst_ni)
  `PCP_ASSERT(job_present_a, (state_q == WR_IDLE) || id_valid, clk_i, rst_ni)
  `PCP_ASSERT(no_dropped_beat_a, (state_q == WR_IDLE) || !job_dropped_i, clk_i, rst_ni)
  `PCP_ASSERT(finish_apart_a, !(finish_o && skip_o && (finish_id_o == skip_id_o)), clk_i, rst_ni)
  `PCP_ASSERT(request_after_check_a, wb_start_valid_o |-> $past
                                     (state_q == WR_IDLE && !job_abort_i && !job_stop_i), clk_i,
              rst_ni)
  `PCP_ASSERT_KNOWN(wr_done_valid_known_a, wr_done_valid_i, clk_i, rst_ni)

endmodule

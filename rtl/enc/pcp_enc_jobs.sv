`include "pcp_assert.svh"

module pcp_enc_jobs
  import pcp_pkg::*;
  import pcp_enc_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  logic                          job_valid_i,
  output logic                          job_ready_o,
  input  enc_token_t                    job_i,

  output logic                          done_valid_o,
  input  logic                          done_ready_i,
  output enc_done_t                     done_o,

  input  logic [JOB_SLOTS-1:0]          abort_i,

  // every job that starts work, in order, to each stage
  output logic                          dispatch_o,
  output job_id_t                       dispatch_id_o,

  output job_t    [JOB_SLOTS-1:0]       jobs_o,
  output status_e [JOB_SLOTS-1:0]       status_o,

  input  enc_report_t                   mask_report_i,
  input  enc_report_t                   pay_report_i,
  input  enc_report_t                   place_report_i,
  input  enc_report_t                   wr_report_i,
  input  logic                          wb_start_i,
  input  job_id_t                       wb_start_id_i,
  input  logic                          finish_i,
  input  job_id_t                       finish_id_i,
  input  logic                          skip_i,
  input  job_id_t                       skip_id_i,

  // each read client has handed on the job's last beat
  input  logic                          mask_release_i,
  input  job_id_t                       mask_release_id_i,
  input  logic                          pay_release_i,
  input  job_id_t                       pay_release_id_i
);

  localparam int unsigned ORDER_CNT_W = $clog2(JOB_SLOTS + 1);

  job_t    [JOB_SLOTS-1:0] job_q;
  status_e [JOB_SLOTS-1:0] status_q;
  logic    [JOB_SLOTS-1:0] active_q;
  logic    [JOB_SLOTS-1:0] finished_q;
  logic    [JOB_SLOTS-1:0] wb_started_q;
  logic    [JOB_SLOTS-1:0] mask_held_q;
  logic    [JOB_SLOTS-1:0] pay_held_q;
  logic    [JOB_SLOTS-1:0][31:0] cycles_q;

  logic                    accept;
  job_id_t                 accept_id;
  status_e                 accept_status;
  logic                    order_ready;
  logic                    order_valid;
  job_id_t                 order_head;
  logic                    order_pop;
  logic [ORDER_CNT_W-1:0]  order_count;
  logic                    done_valid_q;
  job_id_t                 done_id_q;

  // gated by the reset because the order fifo has room while reset is held
  assign job_ready_o = rst_ni && order_ready;
  assign accept      = job_valid_i && job_ready_o;
  assign accept_id   = job_i.job.id;

  always_comb begin
    accept_status = ST_OK;
    if (job_i.status != ST_OK) begin
      accept_status = job_i.status;
    end else if (abort_i[accept_id]) begin
      accept_status = ST_ABORTED;
    end
  end

  assign dispatch_o    = accept && (accept_status == ST_OK);
  assign dispatch_id_o = accept_id;

  // completion order
  pcp_fifo #(
    .data_t (job_id_t),
    .DEPTH  (JOB_SLOTS)
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (accept),
    .in_ready_o  (order_ready),
    .in_data_i   (accept_id),
    .out_valid_o (order_valid),
    .out_ready_i (order_pop),
    .out_data_o  (order_head),
    .count_o     (order_count)
  );

  // a job whose frame was dropped can finish before its reads have ended, and its id is kept
  // until they have, so that a cancel in flight still sees the job's status
  assign order_pop = order_valid && finished_q[order_head] && !mask_held_q[order_head]
                  && !pay_held_q[order_head] && (!done_valid_q || done_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_id_q    <= '0;
    end else if (order_pop) begin
      done_valid_q <= 1'b1;
      done_id_q    <= order_head;
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = '{job: job_q[done_id_q], status: status_q[done_id_q], cycles: cycles_q[done_id_q]};

  // per-job state
  for (genvar id = 0; id < JOB_SLOTS; id++) begin : g_slot
    logic    hit_accept;
    logic    hit_finish;
    logic    hit_wb_start;
    logic    hit_pop;
    logic    hit_mask_release;
    logic    hit_pay_release;
    logic    abortable;
    status_e raised;

    assign hit_accept   = accept && (accept_id == job_id_t'(id));
    assign hit_finish   = (finish_i && (finish_id_i == job_id_t'(id))) ||
                          (skip_i && (skip_id_i == job_id_t'(id)));
    assign hit_wb_start = wb_start_i && (wb_start_id_i == job_id_t'(id));
    assign hit_pop      = order_pop && (order_head == job_id_t'(id));
    assign hit_mask_release = mask_release_i && (mask_release_id_i == job_id_t'(id));
    assign hit_pay_release  = pay_release_i && (pay_release_id_i == job_id_t'(id));
    assign abortable    = active_q[id] && !finished_q[id] && !wb_started_q[id] && !hit_wb_start;

    // errors of the same cycle win over an abort, and an abort meeting the write-back start loses
    always_comb begin
      raised = ST_OK;
      if (mask_report_i.valid && mask_report_i.id == job_id_t'(id)) begin
        raised = mask_report_i.status;
      end else if (pay_report_i.valid && pay_report_i.id == job_id_t'(id)) begin
        raised = pay_report_i.status;
      end else if (place_report_i.valid && place_report_i.id == job_id_t'(id)) begin
        raised = place_report_i.status;
      end else if (wr_report_i.valid && wr_report_i.id == job_id_t'(id)) begin
        raised = wr_report_i.status;
      end else if (abort_i[id] && abortable) begin
        raised = ST_ABORTED;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[id]     <= ST_OK;
        active_q[id]     <= 1'b0;
        finished_q[id]   <= 1'b0;
        wb_started_q[id] <= 1'b0;
        mask_held_q[id]  <= 1'b0;
        pay_held_q[id]   <= 1'b0;
        cycles_q[id]     <= '0;
      end else if (hit_accept) begin
        status_q[id]     <= accept_status;
        active_q[id]     <= 1'b1;
        finished_q[id]   <= (accept_status != ST_OK);
        wb_started_q[id] <= 1'b0;
        mask_held_q[id]  <= (accept_status == ST_OK);
        pay_held_q[id]   <= (accept_status == ST_OK);
        cycles_q[id]     <= '0;
      end else begin
        if (hit_mask_release) begin
          mask_held_q[id] <= 1'b0;
        end
        if (hit_pay_release) begin
          pay_held_q[id] <= 1'b0;
        end
        if (active_q[id] && status_q[id] == ST_OK) begin
          status_q[id] <= raised;
        end
        if (active_q[id] && !finished_q[id] && cycles_q[id] != '1) begin
          cycles_q[id] <= cycles_q[id] + 1'b1;
        end
        if (hit_finish) begin
          finished_q[id] <= 1'b1;
        end
        if (hit_wb_start) begin
          wb_started_q[id] <= 1'b1;
        end
        if (hit_pop) begin
          active_q[id] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (hit_accept) begin
        job_q[id] <= job_i.job;
      end
    end

    `PCP_ASSERT(finish_active_a, !hit_finish || (active_q[id] && !finished_q[id]), clk_i, rst_ni)
    `PCP_ASSERT(wb_start_active_a,
                !hit_wb_start || (active_q[id] && !finished_q[id] && !wb_started_q[id]), clk_i,
                rst_ni)
    `PCP_ASSERT(wb_start_ok_a, !hit_wb_start || (status_q[id] == ST_OK), clk_i, rst_ni)
    `PCP_ASSERT(mask_release_held_a, !hit_mask_release || mask_held_q[id], clk_i, rst_ni)
    `PCP_ASSERT(pay_release_held_a, !hit_pay_release || pay_held_q[id], clk_i, rst_ni)
  end

  assign jobs_o   = job_q;
  assign status_o = status_q;

  `PCP_ASSERT_HANDSHAKE(job_hs_a, job_valid_i, job_ready_o, job_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(done_hs_a, done_valid_o, done_ready_i, done_o, clk_i, rst_ni)
  `PCP_ASSERT(accept_free_id_a, !accept || !active_q[accept_id], clk_i, rst_ni)
  `PCP_ASSERT(order_matches_active_a, 32'(order_count) == 32'($countones(active_q)), clk_i, rst_ni)
  `PCP_ASSERT(mask_report_active_a, !mask_report_i.valid || active_q[mask_report_i.id], clk_i,
              rst_ni)
  `PCP_ASSERT(pay_report_active_a, !pay_report_i.valid || active_q[pay_report_i.id], clk_i, rst_ni)
  `PCP_ASSERT(place_report_active_a, !place_report_i.valid || active_q[place_report_i.id], clk_i,
              rst_ni)
  `PCP_ASSERT(wr_report_active_a, !wr_report_i.valid || active_q[wr_report_i.id], clk_i, rst_ni)
  `PCP_ASSERT(done_finished_a, !done_valid_q || !active_q[done_id_q], clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(done_valid_known_a, done_valid_o, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(job_ready_known_a, job_ready_o, clk_i, rst_ni)

endmodule

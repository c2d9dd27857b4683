module pcp_llr_fe_props_tb;
  import pcp_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic                 clk;
  logic                 rst_ni;
  logic                 job_valid;
  logic                 job_error;
  logic                 job_combine;
  logic                 job_puncture;
  logic [3:0]           job_n_log2;
  logic [15:0]          job_e_len;
  frames_t              job_frames;
  logic                 job_ready;
  logic [JOB_SLOTS-1:0] abort;
  logic                 retire_valid;
  logic                 retire_buf_valid;
  logic                 retire_buf_id;
  logic                 rd_req_ready;
  logic                 rd_beat_valid;
  logic                 rd_beat_last;
  logic                 rd_beat_ok;
  logic                 comb_req_ready;
  logic                 comb_beat_valid;
  logic                 comb_beat_last;
  logic                 comb_beat_ok;
  logic                 wb_req_ready;
  logic                 wb_beat_ready;
  logic                 wb_done_valid;
  logic                 wb_done_ok;
  logic                 comb_start_ready;
  logic                 ch_rd_en;
  logic                 ch_rd_buf;
  logic                 job_ready_o;
  logic                 job_valid_o;
  logic [1:0]           down;
  logic [1:0]           comb_pending;
  logic [3:0]           wb_open;

  pcp_llr_fe_props u_props (
    .clk_i              (clk),
    .rst_ni             (rst_ni),
    .job_valid_i        (job_valid),
    .job_error_i        (job_error),
    .job_combine_i      (job_combine),
    .job_puncture_i     (job_puncture),
    .job_n_log2_i       (job_n_log2),
    .job_e_len_i        (job_e_len),
    .job_frames_i       (job_frames),
    .job_ready_i        (job_ready),
    .abort_i            (abort),
    .retire_valid_i     (retire_valid),
    .retire_buf_valid_i (retire_buf_valid),
    .retire_buf_id_i    (retire_buf_id),
    .rd_req_ready_i     (rd_req_ready),
    .rd_beat_valid_i    (rd_beat_valid),
    .rd_beat_last_i     (rd_beat_last),
    .rd_beat_ok_i       (rd_beat_ok),
    .comb_req_ready_i   (comb_req_ready),
    .comb_beat_valid_i  (comb_beat_valid),
    .comb_beat_last_i   (comb_beat_last),
    .comb_beat_ok_i     (comb_beat_ok),
    .wb_req_ready_i     (wb_req_ready),
    .wb_beat_ready_i    (wb_beat_ready),
    .wb_done_valid_i    (wb_done_valid),
    .wb_done_ok_i       (wb_done_ok),
    .comb_start_ready_i (comb_start_ready),
    .ch_rd_en_i         (ch_rd_en),
    .ch_rd_buf_i        (ch_rd_buf),
    .job_ready_o        (job_ready_o),
    .job_valid_o        (job_valid_o),
    .down_o             (down),
    .comb_pending_o     (comb_pending),
    .wb_open_o          (wb_open)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned jobs;
  int unsigned both_down;
  int unsigned comb_waits;
  int unsigned failed_loads;
  int unsigned retires;
  int unsigned packed_loads;
  int unsigned two_bounds;
  int unsigned frame_crosses;
  int unsigned last_mid_beat;

  // jobs of N = 32 and 64, read streams of the requested length that fail or are cancelled now
  // and then, and a decoder that reads and retires the buffers handed to it
  initial begin
    logic job_taken;
    logic rd_open;
    logic comb_open;
    int   rd_left;
    int   comb_left;

    job_taken        = 1'b1;
    rd_open          = 1'b0;
    comb_open        = 1'b0;
    rd_left          = 0;
    comb_left        = 0;
    rst_ni           = 1'b0;
    job_valid        = 1'b0;
    job_error        = 1'b0;
    job_combine      = 1'b0;
    job_puncture     = 1'b0;
    job_n_log2       = 4'd5;
    job_e_len        = 16'd32;
    job_frames       = '0;
    job_ready        = 1'b0;
    abort            = '0;
    retire_valid     = 1'b0;
    retire_buf_valid = 1'b0;
    retire_buf_id    = 1'b0;
    rd_req_ready     = 1'b0;
    rd_beat_valid    = 1'b0;
    rd_beat_last     = 1'b0;
    rd_beat_ok       = 1'b1;
    comb_req_ready   = 1'b0;
    comb_beat_valid  = 1'b0;
    comb_beat_last   = 1'b0;
    comb_beat_ok     = 1'b1;
    wb_req_ready     = 1'b0;
    wb_beat_ready    = 1'b0;
    wb_done_valid    = 1'b0;
    wb_done_ok       = 1'b1;
    comb_start_ready = 1'b0;
    ch_rd_en         = 1'b0;
    ch_rd_buf        = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic oldest;

      rst_ni = ($urandom_range(0, 19999) != 0);

      if (!job_valid || job_taken) begin
        job_valid    = ($urandom_range(0, 99) < 30);
        job_error    = ($urandom_range(0, 19) == 0);
        job_combine  = $urandom_range(0, 1);
        job_puncture = $urandom_range(0, 1);
        job_n_log2   = 4'($urandom_range(N_MIN_LOG2, N_MAX_LOG2));
        job_e_len    = 16'($urandom_range(1, 1 << job_n_log2));
        job_frames   = '0;
        if (!job_combine && (job_n_log2 < 4'(N_MAX_LOG2)) && ($urandom_range(0, 3) != 0)) begin
          job_frames = frames_t'($urandom_range(1, (N_MAX >> job_n_log2) - 1));
        end
      end
      job_ready = ($urandom_range(0, 99) < 50);
      abort     = '0;
      if ($urandom_range(0, 499) == 0) begin
        abort[$urandom_range(0, JOB_SLOTS - 1)] = 1'b1;
      end

      // a buffer past the front end retires once its write-back has ended
      oldest           = (down == 2'b11) ? 1'($urandom_range(0, 1)) : down[1];
      retire_valid     = (down != '0) && ($urandom_range(0, 99) < 10);
      retire_buf_valid = 1'b1;
      retire_buf_id    = oldest;
      if (comb_pending[oldest]) begin
        retire_valid = 1'b0;
      end

      rd_req_ready     = ($urandom_range(0, 99) < 50);
      rd_beat_valid    = rd_open && ($urandom_range(0, 99) < 70);
      rd_beat_ok       = ($urandom_range(0, 199) != 0);
      rd_beat_last     = (rd_left <= 1) || u_props.rd_cancel || !rd_beat_ok;
      comb_req_ready   = ($urandom_range(0, 99) < 50);
      comb_beat_valid  = comb_open && ($urandom_range(0, 99) < 70);
      comb_beat_ok     = ($urandom_range(0, 199) != 0);
      comb_beat_last   = (comb_left <= 1) || u_props.comb_cancel || !comb_beat_ok;
      wb_req_ready     = ($urandom_range(0, 99) < 50);
      wb_beat_ready    = ($urandom_range(0, 99) < 60);
      wb_done_valid    = u_props.wb_done_ready && ($urandom_range(0, 99) < 30);
      wb_done_ok       = ($urandom_range(0, 19) != 0);
      comb_start_ready = ($urandom_range(0, 99) < 50);
      ch_rd_buf        = $urandom_range(0, 1);
      ch_rd_en         = down[ch_rd_buf] && ($urandom_range(0, 99) < 50);
      #1;

      // the read streams of a request end with their last beat
      job_taken = job_valid && job_ready_o;
      if (!rst_ni) begin
        job_taken = 1'b1;
        rd_open   = 1'b0;
        comb_open = 1'b0;
      end else begin
        if (u_props.rd_req_valid && rd_req_ready) begin
          rd_open = 1'b1;
          rd_left = (int'(u_props.rd_req.len) + 15) / 16;
        end else if (rd_beat_valid && u_props.rd_beat_ready) begin
          rd_open = !rd_beat_last;
          rd_left -= 1;
        end
        if (u_props.comb_req_valid && comb_req_ready) begin
          comb_open = 1'b1;
          comb_left = int'(u_props.comb_req.len) / 16;
        end else if (comb_beat_valid && u_props.comb_beat_ready) begin
          comb_open = !comb_beat_last;
          comb_left -= 1;
        end
      end

      if (rst_ni) begin
        jobs          += int'(job_valid_o && job_ready);
        both_down     += int'((down == 2'b11) && job_valid);
        comb_waits    += int'((u_props.u_fe.state_q == 3'd2) && (wb_open != '0));
        failed_loads  += int'(job_valid_o && job_ready && u_props.job_out.buf_valid &&
                              (u_props.job_out.status != ST_OK));
        retires       += int'(retire_valid);
        packed_loads  += int'(job_valid_o && job_ready && (u_props.job_out.job.frames != '0) &&
                              (u_props.job_out.status == ST_OK));
        two_bounds    += int'(u_props.u_fe.u_split.go_i && u_props.u_fe.u_split.frame_end &&
                              (u_props.u_fe.u_split.frame_q != '0) &&
                              (u_props.u_fe.u_split.beats_next == u_props.u_fe.u_split.end_beat_q));
        frame_crosses += int'(u_props.u_fe.u_split.go_i && u_props.u_fe.u_split.need_beat_o &&
                              (u_props.u_fe.u_split.frame_q != '0) &&
                              u_props.u_fe.u_split.first_lead[N_MAX_LOG2+2]);
        last_mid_beat += int'(u_props.u_fe.u_split.go_i && u_props.u_fe.u_split.frame_end &&
                              u_props.u_fe.u_split.last_frame &&
                              (u_props.u_fe.u_split.frame_q != '0) &&
                              (u_props.u_fe.u_split.total_next[3:0] != '0));
      end
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (packed_loads < 1000 || two_bounds < 100 || frame_crosses < 100 || last_mid_beat < 100) begin
      $error("front end stimulus too weak for packed jobs: %0d loads, %0d beats with two frame ends, %0d frames crossing a beat, %0d last frames ending mid-beat",
             packed_loads, two_bounds, frame_crosses, last_mid_beat);
    end
    if (jobs < 1000 || both_down < 1000 || comb_waits < 100 || failed_loads < 100) begin
      $error("front end stimulus too weak: %0d jobs, %0d cycles with both buffers held, %0d cycles waiting for a write-back, %0d failed loads",
             jobs, both_down, comb_waits, failed_loads);
    end
    $display("llr_fe: %0d jobs, %0d retires, %0d cycles with both buffers held, %0d cycles waiting for a write-back, %0d failed loads, %0d packed loads",
             jobs, retires, both_down, comb_waits, failed_loads, packed_loads);
    $finish;
  end

endmodule

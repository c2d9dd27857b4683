module pcp_dma_rd_ch_props_tb;
  import pcp_pkg::*;
  import pcp_dma_pkg::*;

  localparam int unsigned BUF_DEPTH = 128;
  localparam int unsigned HELD_W    = $clog2(BUF_DEPTH + 1) + 1;
  localparam int unsigned CYCLES    = 100000;

  logic              clk;
  logic              rst_ni;
  logic              req_valid;
  dma_req_t          req;
  logic              cancel;
  logic              beat_ready;
  logic              hold;
  logic              burst_grant;
  logic              fetch_grant;
  logic              entry_valid;
  sg_entry_t         entry;
  logic              entry_err;
  logic              data_valid;
  beat_t             data;
  logic              data_err;
  logic              req_ready;
  logic              beat_valid;
  dma_rd_beat_t      beat;
  logic              burst_valid;
  logic              fetch_valid;
  logic              entry_pending;
  logic [HELD_W-1:0] outstanding;

  pcp_dma_rd_ch_props u_props (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid),
    .req_i           (req),
    .cancel_i        (cancel),
    .beat_ready_i    (beat_ready),
    .hold_i          (hold),
    .burst_grant_i   (burst_grant),
    .fetch_grant_i   (fetch_grant),
    .entry_valid_i   (entry_valid),
    .entry_i         (entry),
    .entry_err_i     (entry_err),
    .data_valid_i    (data_valid),
    .data_i          (data),
    .data_err_i      (data_err),
    .req_ready_o     (req_ready),
    .beat_valid_o    (beat_valid),
    .beat_o          (beat),
    .burst_valid_o   (burst_valid),
    .fetch_valid_o   (fetch_valid),
    .entry_pending_o (entry_pending),
    .outstanding_o   (outstanding)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned transfers;
  int unsigned errors_seen;
  int unsigned low_credit;
  logic        busy;

  // a client that drains slowly in some phases, and a memory that answers in order
  initial begin
    int unsigned drain;

    rst_ni      = 1'b0;
    req_valid   = 1'b0;
    req         = '0;
    cancel      = 1'b0;
    beat_ready  = 1'b0;
    hold        = 1'b0;
    burst_grant = 1'b0;
    fetch_grant = 1'b0;
    entry_valid = 1'b0;
    entry       = '0;
    entry_err   = 1'b0;
    data_valid  = 1'b0;
    data        = '0;
    data_err    = 1'b0;
    busy        = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      drain = ((cycle / 3000) % 2 == 0) ? 20 : 95;

      hold      = ($urandom_range(0, 99) < 5);
      #1;
      req_valid = !busy && req_ready && ($urandom_range(0, 99) < 20);
      req.addr  = addr_t'($urandom_range(0, 4095));
      req.len   = 32'($urandom_range(0, 3) == 0 ? $urandom_range(1, 4096) : $urandom_range(1, 300));
      req.sg    = ($urandom_range(0, 3) == 0);
      if (!busy) begin
        cancel = 1'b0;
      end else if ($urandom_range(0, 999) == 0) begin
        cancel = 1'b1;
      end
      beat_ready  = ($urandom_range(0, 99) < drain);
      burst_grant = burst_valid && ($urandom_range(0, 99) < 60);
      fetch_grant = fetch_valid && ($urandom_range(0, 99) < 60);
      entry_valid = entry_pending && ($urandom_range(0, 99) < 50);
      entry.addr  = addr_t'($urandom_range(0, 65535));
      entry.len   = 32'($urandom_range(0, 999) == 0 ? 0 : $urandom_range(1, 1024));
      entry.last  = ($urandom_range(0, 3) == 0);
      entry_err   = ($urandom_range(0, 999) == 0);
      data_valid  = (outstanding != '0) && ($urandom_range(0, 99) < 70);
      data        = {$urandom, $urandom, $urandom, $urandom};
      data_err    = ($urandom_range(0, 4999) == 0);
      rst_ni      = ($urandom_range(0, 19999) != 0);

      #1;
      if (!rst_ni) begin
        busy = 1'b0;
      end else begin
        if (req_valid) begin
          busy = 1'b1;
          transfers++;
        end
        if (beat_valid && beat_ready && beat.last) begin
          busy = 1'b0;
          errors_seen += int'(beat.status != ST_OK);
        end
      end
      low_credit += int'(rst_ni && (u_props.u_ch.credit_q < 16));
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (transfers < 20 || low_credit < 100) begin
      $error("read channel stimulus too weak: %0d transfers, %0d cycles with little credit",
             transfers, low_credit);
    end
    $display("dma_rd_ch: %0d transfers, %0d ended in error or abort, %0d cycles with little credit",
             transfers, errors_seen, low_credit);
    $finish;
  end

endmodule

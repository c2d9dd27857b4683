module pcp_queue_cpl_props_tb;
  import pcp_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic        clk;
  logic        rst_ni;
  logic        cpl_en;
  ring_idx_t   cpl_cons;
  ring_log2_t  size_log2;
  addr_t       base;
  logic        dec_done_valid;
  logic [31:0] dec_tag;
  ring_idx_t   dec_index;
  logic        dec_buf_valid;
  logic        dec_buf_id;
  logic [1:0]  comb_pending;
  logic [1:0]  comb_written;
  logic [1:0]  comb_failed;
  logic        enc_done_valid;
  logic [31:0] enc_tag;
  ring_idx_t   enc_index;
  logic        wr_req_ready;
  logic        wr_beat_ready;
  logic        wr_done_valid;
  logic        wr_done_ok;
  logic        dec_done_ready;
  logic        enc_done_ready;
  logic        wr_req_valid;
  logic        wr_beat_valid;
  logic        wr_done_ready;
  ring_idx_t   cpl_prod;
  logic        complete;
  logic        cpl_written;
  logic        cpl_error;
  logic        cpl_halt;

  pcp_queue_cpl_props u_props (
    .clk_i            (clk),
    .rst_ni           (rst_ni),
    .cpl_en_i         (cpl_en),
    .cpl_cons_i       (cpl_cons),
    .size_log2_i      (size_log2),
    .base_i           (base),
    .dec_done_valid_i (dec_done_valid),
    .dec_tag_i        (dec_tag),
    .dec_index_i      (dec_index),
    .dec_buf_valid_i  (dec_buf_valid),
    .dec_buf_id_i     (dec_buf_id),
    .comb_pending_i   (comb_pending),
    .comb_written_i   (comb_written),
    .comb_failed_i    (comb_failed),
    .enc_done_valid_i (enc_done_valid),
    .enc_tag_i        (enc_tag),
    .enc_index_i      (enc_index),
    .wr_req_ready_i   (wr_req_ready),
    .wr_beat_ready_i  (wr_beat_ready),
    .wr_done_valid_i  (wr_done_valid),
    .wr_done_ok_i     (wr_done_ok),
    .dec_done_ready_o (dec_done_ready),
    .enc_done_ready_o (enc_done_ready),
    .wr_req_valid_o   (wr_req_valid),
    .wr_beat_valid_o  (wr_beat_valid),
    .wr_done_ready_o  (wr_done_ready),
    .cpl_prod_o       (cpl_prod),
    .complete_o       (complete),
    .cpl_written_o    (cpl_written),
    .cpl_error_o      (cpl_error),
    .cpl_halt_o       (cpl_halt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned written;
  int unsigned failures;
  int unsigned dropped;
  int unsigned dropped_disabled;
  int unsigned rewritten;
  int unsigned four_open;
  int unsigned full_ring;

  // a ring of 2 to 8 records, a memory that answers in order and fails now and then, and
  // software that toggles CPL_EN and reads records at its own pace
  initial begin
    int unsigned fail_rate;
    logic        dec_taken;
    logic        enc_taken;

    rst_ni         = 1'b0;
    cpl_en         = 1'b0;
    cpl_cons       = '0;
    size_log2      = ring_log2_t'(2);
    base           = 64'h0000_1000;
    dec_done_valid = 1'b0;
    dec_tag        = '0;
    dec_index      = '0;
    dec_buf_valid  = 1'b0;
    dec_buf_id     = 1'b0;
    comb_pending   = '0;
    comb_written   = '0;
    comb_failed    = '0;
    enc_done_valid = 1'b0;
    enc_tag        = '0;
    enc_index      = '0;
    wr_req_ready   = 1'b0;
    wr_beat_ready  = 1'b0;
    wr_done_valid  = 1'b0;
    wr_done_ok     = 1'b1;
    dec_taken      = 1'b1;
    enc_taken      = 1'b1;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // reset now and then, with a new ring
      rst_ni = ($urandom_range(0, 19999) != 0);
      if (!rst_ni) begin
        size_log2 = ring_log2_t'($urandom_range(1, 3));
        base      = addr_t'($urandom_range(0, 1023)) << 5;
        cpl_cons  = '0;
      end

      fail_rate = ((cycle / 5000) % 2 == 0) ? 2 : 15;
      if (!dec_done_valid || dec_taken) begin
        dec_done_valid = ($urandom_range(0, 99) < 40);
        dec_tag        = $urandom;
        dec_index      = ring_idx_t'($urandom);
        dec_buf_valid  = $urandom_range(0, 1);
        dec_buf_id     = $urandom_range(0, 1);
      end
      if (!enc_done_valid || enc_taken) begin
        enc_done_valid = ($urandom_range(0, 99) < 30);
        enc_tag        = $urandom;
        enc_index      = ring_idx_t'($urandom);
      end
      comb_pending = 2'($urandom_range(0, 3) & {2{$urandom_range(0, 3) == 0}});
      comb_written = 2'($urandom_range(0, 3));
      comb_failed  = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 99) < (cpl_en ? 1 : 20)) begin
        cpl_en = !cpl_en;
      end
      if (rst_ni && (cpl_cons != cpl_prod) && ($urandom_range(0, 99) < 30)) begin
        cpl_cons = cpl_cons + 1'b1;
      end
      wr_req_ready  = ($urandom_range(0, 99) < 60);
      wr_beat_ready = ($urandom_range(0, 99) < 70);
      wr_done_valid = complete && ($urandom_range(0, 99) < 30);
      wr_done_ok    = ($urandom_range(0, 99) >= fail_rate);
      #1;

      dec_taken         = dec_done_valid && dec_done_ready;
      enc_taken         = enc_done_valid && enc_done_ready;
      if (!rst_ni) begin
        dec_taken = 1'b1;
        enc_taken = 1'b1;
      end
      written          += int'(cpl_written);
      failures         += int'(cpl_error);
      dropped          += int'(wr_done_valid && wr_done_ready && !cpl_written && !cpl_error);
      dropped_disabled += int'(wr_done_valid && wr_done_ready && !cpl_written && !cpl_error &&
                               !cpl_en);
      rewritten        += int'(cpl_written && (u_props.epoch_q != '0));
      four_open        += int'(u_props.wq_open == 4);
      full_ring        += int'((u_props.held_q == 4) && (size_log2 == ring_log2_t'(2)));
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (written < 1000 || failures < 50 || dropped_disabled < 10 || rewritten < 100 ||
        four_open < 100 || full_ring < 100) begin
      $error("completion writer stimulus too weak: %0d written, %0d failed, %0d dropped with CPL_EN clear, %0d rewritten, %0d cycles with four open, %0d with a full ring",
             written, failures, dropped_disabled, rewritten, four_open, full_ring);
    end
    $display("queue_cpl: %0d records counted, %0d failed writes, %0d responses taken without effect (%0d with CPL_EN clear), %0d cycles with four writes open",
             written, failures, dropped, dropped_disabled, four_open);
    $finish;
  end

endmodule

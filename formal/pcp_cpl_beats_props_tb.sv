module pcp_cpl_beats_props_tb;
  import pcp_pkg::*;
  import pcp_dma_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic          clk;
  logic          rst_ni;
  queue_cfg_t    cfg;
  logic          dec_done_valid;
  dec_token_t    dec_done;
  logic [1:0]    comb_pending;
  logic [1:0]    comb_written;
  status_e [1:0] comb_status;
  logic          enc_done_valid;
  enc_done_t     enc_done;
  logic          fetch_grant;
  logic          entry_valid;
  sg_entry_t     entry;
  logic          entry_err;
  logic          burst_grant;
  logic          data_ready;
  logic          resp_valid;
  logic          resp_err;
  logic          beat_valid;
  logic          beat_ready;
  logic          cpl_written;
  ring_idx_t     cpl_prod;

  pcp_cpl_beats_props u_props (
    .clk_i            (clk),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .dec_done_valid_i (dec_done_valid),
    .dec_done_i       (dec_done),
    .comb_pending_i   (comb_pending),
    .comb_written_i   (comb_written),
    .comb_status_i    (comb_status),
    .enc_done_valid_i (enc_done_valid),
    .enc_done_i       (enc_done),
    .fetch_grant_i    (fetch_grant),
    .entry_valid_i    (entry_valid),
    .entry_i          (entry),
    .entry_err_i      (entry_err),
    .burst_grant_i    (burst_grant),
    .data_ready_i     (data_ready),
    .resp_valid_i     (resp_valid),
    .resp_err_i       (resp_err),
    .beat_valid_o     (beat_valid),
    .beat_ready_o     (beat_ready),
    .cpl_written_o    (cpl_written),
    .cpl_prod_o       (cpl_prod)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned beats;
  int unsigned records;
  int unsigned issued;

  // finished jobs of random content, software that keeps up with the ring, a reset now and then,
  // and a dma side that grants only what is asked for and answers only bursts it has issued
  initial begin
    rst_ni       = 1'b0;
    cfg          = '0;
    dec_done     = '0;
    enc_done     = '0;
    comb_pending = '0;
    comb_written = '0;
    comb_status  = {ST_OK, ST_OK};
    entry        = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      cfg.cpl_en              = ($urandom_range(0, 99) < 95);
      cfg.cpl_ring.base       = addr_t'(64'h1000);
      cfg.cpl_ring.size_log2  = ring_log2_t'(4);
      cfg.cpl_cons            = cpl_prod;
      dec_done_valid          = ($urandom_range(0, 99) < 20);
      dec_done                = dec_token_t'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                              $urandom, $urandom, $urandom, $urandom, $urandom,
                                              $urandom, $urandom, $urandom, $urandom, $urandom,
                                              $urandom, $urandom, $urandom, $urandom, $urandom});
      dec_done.job.flags      = '0;
      enc_done_valid          = ($urandom_range(0, 99) < 20);
      enc_done                = enc_done_t'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                             $urandom, $urandom, $urandom, $urandom, $urandom,
                                             $urandom, $urandom, $urandom, $urandom, $urandom,
                                             $urandom, $urandom, $urandom, $urandom, $urandom});
      fetch_grant             = 1'b0;
      entry_valid             = 1'b0;
      entry_err               = 1'b0;
      burst_grant             = u_props.burst_valid && (issued < WR_OUTSTANDING) &&
                                ($urandom_range(0, 1) == 0);
      data_ready              = ($urandom_range(0, 99) < 70);
      resp_valid              = (issued != 0) && ($urandom_range(0, 99) < 30);
      resp_err                = ($urandom_range(0, 49) == 0);
      rst_ni                  = ($urandom_range(0, 4999) != 0);
      #1;
      beats   += int'(rst_ni && beat_valid && beat_ready);
      records += int'(rst_ni && cpl_written);
      issued   = !rst_ni ? 0 :
                 issued + int'(burst_grant && !u_props.burst_drop) - int'(resp_valid);
      @(posedge clk);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (beats < 1000 || records < 500) begin
      $error("cpl_beats stimulus too weak: %0d beats taken, %0d records written", beats, records);
    end
    $display("cpl_beats: %0d beats taken, %0d records written", beats, records);
    $finish;
  end

endmodule

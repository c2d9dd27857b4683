module pcp_dma_rr_props_tb;

  localparam int unsigned N      = 4;
  localparam int unsigned CYCLES = 100000;

  logic         clk;
  logic         rst_ni;
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;
  logic [N-1:0] long_wait;

  pcp_dma_rr_props u_props (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .req_i       (req),
    .advance_i   (advance),
    .grant_o     (grant),
    .long_wait_o (long_wait)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned grants;
  int unsigned long_waits;
  logic [N-1:0] taken;

  // requests mostly stay up until granted; a few are withdrawn
  initial begin
    rst_ni  = 1'b0;
    req     = '0;
    advance = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      for (int i = 0; i < int'(N); i++) begin
        if (!req[i]) begin
          req[i] = ($urandom_range(0, 99) < 40);
        end else if ($urandom_range(0, 99) < 3) begin
          req[i] = 1'b0;
        end
      end
      advance = ($urandom_range(0, 99) < 70);
      rst_ni  = ($urandom_range(0, 4999) != 0);
      #1;
      grants     += int'(rst_ni && advance && (grant != '0));
      long_waits += int'(rst_ni && advance && ((grant & long_wait) != '0));
      taken       = (rst_ni && advance) ? grant : '0;
      @(posedge clk);
      @(negedge clk);
      req &= ~taken;
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (long_waits < 100) begin
      $error("rr stimulus too weak: %0d grants after the longest wait", long_waits);
    end
    $display("dma_rr: %0d grants, %0d after the longest wait", grants, long_waits);
    $finish;
  end

endmodule

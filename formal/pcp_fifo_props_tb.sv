module pcp_fifo_props_tb;

  localparam int unsigned CYCLES = 100000;

  logic       clk;
  logic       rst_ni;
  logic       flush;
  logic       in_valid;
  logic [7:0] in_data;
  logic       out_ready;
  logic       watch;
  logic       in_ready;
  logic       out_valid;
  logic       watch_pop;

  pcp_fifo_props u_props (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .in_valid_i  (in_valid),
    .in_data_i   (in_data),
    .out_ready_i (out_ready),
    .watch_i     (watch),
    .in_ready_o  (in_ready),
    .out_valid_o (out_valid),
    .watch_pop_o (watch_pop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned watched;
  int unsigned pushes;
  int unsigned full_cycles;

  // drive on the falling edge; an offer not taken at the rising edge stays as it is
  initial begin
    logic held;

    rst_ni    = 1'b0;
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    watch     = 1'b0;
    held      = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!held) begin
        in_valid = ($urandom_range(0, 99) < 60);
        in_data  = 8'($urandom);
      end
      // the unit's handshake check also forbids a flush right after a stalled offer
      flush     = !held && ($urandom_range(0, 199) == 0);
      out_ready = ($urandom_range(0, 99) < ((cycle / 2000) % 2 == 0 ? 30 : 70));
      watch     = ($urandom_range(0, 9) == 0);
      rst_ni    = ($urandom_range(0, 4999) != 0);
      #2;
      held = rst_ni && in_valid && !in_ready && !flush;
      pushes      += int'(rst_ni && in_valid && in_ready && !flush);
      full_cycles += int'(rst_ni && !in_ready);
      watched     += int'(rst_ni && watch_pop);
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (watched < 100 || full_cycles < 100) begin
      $error("fifo stimulus too weak: %0d watched pops, %0d full cycles", watched, full_cycles);
    end
    $display("fifo: %0d pushes, %0d watched pops, %0d full cycles", pushes, watched, full_cycles);
    $finish;
  end

endmodule

module pcp_dma_buf_props_tb;

  localparam int unsigned DEPTH  = 16;
  localparam int unsigned WIDTH  = 4;
  localparam int unsigned CNT_W  = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 100000;

  logic             clk;
  logic             rst_ni;
  logic             in_valid;
  logic [WIDTH-1:0] in_data;
  logic             out_ready;
  logic             watch;
  logic             in_ready;
  logic             out_valid;
  logic [CNT_W-1:0] held;
  logic             watch_pop;
  logic             slow;

  pcp_dma_buf_props u_props (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid),
    .in_data_i   (in_data),
    .out_ready_i (out_ready),
    .watch_i     (watch),
    .in_ready_o  (in_ready),
    .out_valid_o (out_valid),
    .held_o      (held),
    .watch_pop_o (watch_pop),
    .slow_o      (slow)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned pushes;
  int unsigned watched;
  int unsigned full_cycles;
  int unsigned slow_cycles;

  // beats arrive only while credit is left, as the read channel sends them
  initial begin
    rst_ni    = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    watch     = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      in_valid  = (held < CNT_W'(DEPTH)) && ($urandom_range(0, 99) < 70);
      in_data   = WIDTH'($urandom);
      out_ready = ($urandom_range(0, 99) < ((cycle / 2000) % 2 == 0 ? 20 : 80));
      watch     = ($urandom_range(0, 9) == 0);
      rst_ni    = ($urandom_range(0, 4999) != 0);
      #1;
      pushes      += int'(rst_ni && in_valid);
      watched     += int'(rst_ni && watch_pop);
      full_cycles += int'(rst_ni && (held == CNT_W'(DEPTH)));
      slow_cycles += int'(rst_ni && slow);
      @(posedge clk);
      @(negedge clk);
    end

    // end in reset, so that no attempt is left open
    rst_ni = 1'b0;
    @(negedge clk);

    if (watched < 100 || full_cycles < 100 || slow_cycles < 10) begin
      $error("dma buffer stimulus too weak: %0d watched pops, %0d full cycles, %0d slow starts",
             watched, full_cycles, slow_cycles);
    end
    $display("dma_buf: %0d pushes, %0d watched pops, %0d full cycles, %0d slow starts", pushes,
             watched, full_cycles, slow_cycles);
    $finish;
  end

endmodule

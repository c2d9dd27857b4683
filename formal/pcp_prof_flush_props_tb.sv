module pcp_prof_flush_props_tb;
  import pcp_pkg::*;
  import pcp_prof_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned LEVELS = N_MAX_LOG2 - LANES_LOG2;

  logic                       clk;
  logic                       rst_ni;
  logic                       start;
  logic                       stop;
  logic [3:0]                 n_log2;
  logic [LANES-1:0]           mrd_data;
  logic [LEVELS:1][REC_W-1:0] tree_code;
  logic [2:0]                 slots_taken;
  logic                       done;
  logic                       rec_wr_en;

  pcp_prof_flush_props u_props (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .start_i       (start),
    .stop_i        (stop),
    .n_log2_i      (n_log2),
    .mrd_data_i    (mrd_data),
    .tree_code_i   (tree_code),
    .slots_taken_i (slots_taken),
    .done_o        (done),
    .rec_wr_en_o   (rec_wr_en)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned walks;
  int unsigned flushes;

  // walks of random lengths over random masks and upper codes, stopped now and then
  initial begin
    rst_ni = 1'b0;
    start  = 1'b0;
    stop   = 1'b0;
    n_log2 = 4'(N_MIN_LOG2);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      start  = (u_props.u_walk.state_q == '0) && ($urandom_range(0, 3) == 0);
      stop   = ($urandom_range(0, 999) == 0);
      n_log2 = 4'($urandom_range(N_MIN_LOG2, N_MAX_LOG2 < 10 ? N_MAX_LOG2 : 10));
      for (int j = 0; j < int'(LANES); j += 32) begin
        mrd_data[j +: 32] = $urandom;
      end
      for (int t = 1; t <= int'(LEVELS); t++) begin
        tree_code[t] = REC_W'($urandom);
      end
      slots_taken = 3'($urandom_range(3, 7));
      rst_ni      = ($urandom_range(0, 9999) != 0);
      #1;
      walks   += int'(rst_ni && done && !stop);
      flushes += int'(rst_ni && u_props.flushing && !stop);
      @(posedge clk);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (walks < 500) begin
      $error("prof_flush stimulus too weak: %0d walks", walks);
    end
    $display("prof_flush: %0d walks, %0d cycles of flush", walks, flushes);
    $finish;
  end

endmodule

module pcp_list_sort_props_tb;
  import pcp_pkg::*;
  import pcp_core_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned METRIC_W = 3;
  localparam int unsigned CANDS = 2 * L_MAX;
  localparam int unsigned SHORT_L = 1 << LIST_SHORT_LOG2;

  logic                           clk;
  logic                           rst_ni;
  logic                           long_mode;
  logic [CANDS-1:0][METRIC_W-1:0] metric;
  logic [CANDS-1:0]               valid;
  active_t                        keep;
  logic [2:0]                     cycle;
  logic                           long_step;

  pcp_list_sort_props u_props (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .long_i   (long_mode),
    .metric_i (metric),
    .valid_i  (valid),
    .keep_i   (keep),
    .cycle_o  (cycle),
    .long_o   (long_step)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned long_steps;
  int unsigned full_steps;
  int unsigned short_steps;
  int unsigned tied_steps;

  // new candidates in the first cycle of every step: a prefix of 2A valid candidates as the list
  // manager makes them, or any pattern, with metrics from a few values so that ties are common
  initial begin
    rst_ni    = 1'b0;
    long_mode = 1'b0;
    metric    = '0;
    valid     = '1;
    keep      = active_t'(1);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int step_cycle = 0; step_cycle < CYCLES; step_cycle++) begin
      long_mode = $urandom_range(0, 1);
      if (cycle == 3'd0) begin
        int unsigned span;
        int unsigned count;
        int unsigned values;
        span   = long_step ? CANDS : 2 * SHORT_L;
        values = $urandom_range(1, 8);
        valid  = '0;
        if ($urandom_range(0, 3) != 0) begin
          count = 2 * $urandom_range(1, span / 2);
          for (int unsigned c = 0; c < count; c++) begin
            valid[c] = 1'b1;
          end
        end else begin
          for (int unsigned c = 0; c < span; c++) begin
            valid[c] = $urandom_range(0, 1);
          end
          valid[$urandom_range(0, span - 1)] = 1'b1;
        end
        for (int unsigned c = 0; c < CANDS; c++) begin
          metric[c] = METRIC_W'($urandom_range(0, values - 1));
        end
        count = $countones(valid);
        if (count > (long_step ? L_MAX : SHORT_L)) begin
          count = long_step ? L_MAX : SHORT_L;
        end
        keep = ($urandom_range(0, 1) == 0) ? active_t'(count) :
                                             active_t'($urandom_range(1, count));
        long_steps  += int'(long_step);
        short_steps += int'(!long_step);
        full_steps  += int'(long_step && (valid == '1) && (keep == active_t'(L_MAX)));
        tied_steps  += int'(values == 1);
      end
      @(negedge clk);
    end

    if (long_steps < 1000 || short_steps < 1000 || full_steps < 50 || tied_steps < 100) begin
      $error("list_sort stimulus too weak: %0d long, %0d short, %0d full and %0d tied steps",
             long_steps, short_steps, full_steps, tied_steps);
    end
    $display("list_sort: %0d steps at long lists (%0d keeping 32 of 64), %0d at short lists, %0d with every metric tied",
             long_steps, full_steps, short_steps, tied_steps);
    $finish;
  end

endmodule

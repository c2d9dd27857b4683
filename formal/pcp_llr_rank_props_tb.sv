module pcp_llr_rank_props_tb;
  import pcp_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic                       clk;
  logic                       rst_ni;
  logic                       start;
  logic                       target;
  logic                       puncture;
  logic [N_MAX_LOG2:0]        e_len;
  logic [N_MAX-1:0][CH_W-1:0] frame;
  logic                       gap;
  logic                       kill;
  logic                       done;
  logic                       killed;
  logic [1:0]                 loaded;

  pcp_llr_rank_props u_props (
    .clk_i      (clk),
    .rst_ni     (rst_ni),
    .start_i    (start),
    .target_i   (target),
    .puncture_i (puncture),
    .e_len_i    (e_len),
    .frame_i    (frame),
    .gap_i      (gap),
    .kill_i     (kill),
    .watch_i    ('0),
    .done_o     (done),
    .killed_o   (killed),
    .loaded_o   (loaded)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned loads;
  int unsigned kills;
  int unsigned short_loads;
  int unsigned tied_loads;

  // frames of random, equal, saturated and nearly equal values at every E, both kinds of
  // removed positions, idle cycles between chunks and dropped loads
  initial begin
    rst_ni   = 1'b0;
    start    = 1'b0;
    target   = 1'b0;
    puncture = 1'b0;
    e_len    = (N_MAX_LOG2 + 1)'(N_MAX);
    frame    = '0;
    gap      = 1'b0;
    kill     = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned kind;
      int unsigned level;

      rst_ni = ($urandom_range(0, 49999) != 0);
      start  = ($urandom_range(0, 99) < 40);
      target = $urandom_range(0, 1);
      puncture = $urandom_range(0, 1);
      e_len  = ($urandom_range(0, 3) == 0) ? (N_MAX_LOG2 + 1)'(N_MAX) :
               ($urandom_range(0, 2) == 0) ? (N_MAX_LOG2 + 1)'($urandom_range(1, CHASE_T_MAX + 1)) :
               (N_MAX_LOG2 + 1)'($urandom_range(1, N_MAX));
      kind   = $urandom_range(0, 3);
      level  = $urandom_range(0, CH_SAT);
      for (int unsigned p = 0; p < N_MAX; p++) begin
        int value;
        unique case (kind)
          0: value = $urandom_range(0, 2 * CH_SAT) - CH_SAT;
          1: value = level;
          2: value = CH_SAT;
          default: value = $urandom_range(0, 2);
        endcase
        if ((kind != 0) && $urandom_range(0, 1)) begin
          value = -value;
        end
        frame[p] = CH_W'(value);
      end
      gap  = ($urandom_range(0, 99) < 30);
      kill = ($urandom_range(0, 99) < 3);
      #1;

      if (rst_ni) begin
        loads       += int'(done);
        kills       += int'(killed);
        short_loads += int'(done && (u_props.end_q[u_props.target_q] -
                                     u_props.first_q[u_props.target_q] <
                                     (N_MAX_LOG2 + 1)'(CHASE_T_MAX)));
        tied_loads  += int'(start && (u_props.phase_q == 2'd0) && (kind != 0));
      end
      @(posedge clk);
      @(negedge clk);
    end

    if (loads < 5000 || kills < 1000 || short_loads < 500 || tied_loads < 5000) begin
      $error("ranking stimulus too weak: %0d loads, %0d dropped, %0d with E below %0d, %0d tied frames",
             loads, kills, short_loads, CHASE_T_MAX + 1, tied_loads);
    end
    $display("llr_rank: %0d loads, %0d dropped, %0d with E below %0d, %0d tied frames", loads,
             kills, short_loads, CHASE_T_MAX + 1, tied_loads);
    $finish;
  end

endmodule

module pcp_node_rec_props_tb;
  import pcp_pkg::*;
  import pcp_core_pkg::*;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned LL = LANES_LOG2;

  logic      clk;
  logic      rst_ni;
  beat_ctl_t beat;
  llr_vec_t  opnd_a;
  llr_vec_t  opnd_b;
  rep_tab_t  sign;
  spc_tab_t  flip;

  pcp_node_rec_props u_props (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .beat_i   (beat),
    .opnd_a_i (opnd_a),
    .opnd_b_i (opnd_b),
    .sign_o   (sign),
    .flip_o   (flip)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned packed_beats;
  int unsigned single_beats;
  int unsigned long_beats;
  int unsigned odd_groups;

  // an operand near zero, at full scale or anywhere, never -128
  function automatic llr_t random_llr();
    unique case ($urandom_range(0, 3))
      0:       return llr_t'($signed($urandom_range(0, 6)) - 3);
      1:       return ($urandom_range(0, 1) == 0) ? llr_t'(127) : llr_t'(-127);
      default: return llr_t'($signed($urandom_range(0, 254)) - 127);
    endcase
  endfunction

  // drive on the falling edge: packed beats, beats of one frame, and nodes of several beats
  initial begin
    int unsigned beats_left;
    int unsigned beat_index;
    rst_ni     = 1'b0;
    beat       = '0;
    opnd_a     = '0;
    opnd_b     = '0;
    beats_left = 0;
    beat_index = 0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (beats_left != 0) begin
        beat.first = 1'b0;
        beat.word  = beat_idx_t'(beat_index);
        beat.last  = (beats_left == 1);
        beat_index++;
        beats_left--;
      end else if ($urandom_range(0, 9) < 8) begin
        int unsigned stage;
        int unsigned groups;
        beat       = '0;
        beat.valid = 1'b1;
        beat.op    = ($urandom_range(0, 1) == 0) ? OP_REP : OP_SPC;
        stage      = $urandom_range((beat.op == OP_SPC) ? 2 : 1, N_MAX_LOG2);
        beat.stage = stage_t'(stage);
        beat.first = 1'b1;
        beat.last  = 1'b1;
        if (stage <= LL && $urandom_range(0, 2) != 0) begin
          groups    = 1 << (LL + 1 - stage);
          beat.pack = 1'b1;
          beat.span = path_t'($urandom_range(0, groups - 1));
          beat.path = path_t'($urandom_range(0, L_MAX / groups - 1) * groups);
          packed_beats++;
        end else begin
          beat.path = path_t'($urandom_range(0, L_MAX - 1));
          if (stage > LL + 1) begin
            beats_left = (1 << (stage - LL - 1)) - 1;
            beat.last  = (beats_left == 0);
            beat_index = 1;
            long_beats++;
          end else begin
            single_beats++;
          end
        end
      end else begin
        beat = '0;
      end
      for (int unsigned j = 0; j < LANES; j++) begin
        opnd_a[j] = random_llr();
        opnd_b[j] = random_llr();
      end
      rst_ni = ($urandom_range(0, 4999) != 0);
      if (!rst_ni) begin
        beats_left = 0;
      end
      @(posedge clk);
      #1;
      odd_groups += $countones(u_props.done.odd) * int'(u_props.done.valid && u_props.done.pack);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (packed_beats < 1000 || single_beats < 1000 || long_beats < 100 || odd_groups < 1000) begin
      $error("node_rec stimulus too weak: %0d packed, %0d single, %0d long, %0d odd groups", packed_beats,
             single_beats, long_beats, odd_groups);
    end
    $display("node_rec: %0d packed beats, %0d beats of one frame, %0d nodes of several beats, %0d odd groups",
             packed_beats, single_beats, long_beats, odd_groups);
    $finish;
  end

endmodule

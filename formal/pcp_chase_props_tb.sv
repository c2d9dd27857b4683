module pcp_chase_props_tb;
  import pcp_pkg::*;
  import pcp_core_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic                            clk;
  logic                            rst_ni;
  logic                            rd_en;
  logic                            rd_buf;
  logic [CH_ADDR_W-1:0]            rd_addr;
  stage_t                          rd_n_log2;
  chase_tag_t                      rd_tag;
  chase_rank_t [1:0]               rank;
  logic [1:0][LANES-1:0][CH_W-1:0] rd_data;
  logic [1:0][LANES-1:0]           changed;
  logic                            tagged_read;

  pcp_chase_props u_props (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .rd_en_i     (rd_en),
    .rd_buf_i    (rd_buf),
    .rd_addr_i   (rd_addr),
    .rd_n_log2_i (rd_n_log2),
    .rd_tag_i    (rd_tag),
    .rank_i      (rank),
    .rd_data_i   (rd_data),
    .changed_o   (changed),
    .tagged_o    (tagged_read)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned reads;
  int unsigned tagged_reads;
  int unsigned changed_lanes;
  int unsigned upper_changed;
  int unsigned six_changed;

  // ranked positions of one buffer: distinct, mostly within N = 32, some in the lanes of N = 64
  function automatic chase_rank_t random_rank();
    chase_rank_t result;
    for (int b = 0; b < CHASE_T_MAX; b++) begin
      logic fresh;
      do begin
        result[b] = ch_pos_t'($urandom_range(0, ($urandom_range(0, 9) == 0) ? 63 : 31));
        fresh = 1'b1;
        for (int c = 0; c < b; c++) begin
          if (result[c] == result[b]) begin
            fresh = 1'b0;
          end
        end
      end while (!fresh);
    end
    return result;
  endfunction

  // drive on the falling edge; the returned data is random whatever was read
  initial begin
    rst_ni    = 1'b0;
    rd_en     = 1'b0;
    rd_buf    = 1'b0;
    rd_addr   = '0;
    rd_n_log2 = stage_t'(N_MIN_LOG2);
    rd_tag    = '0;
    rank[0]   = random_rank();
    rank[1]   = random_rank();
    rd_data   = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rd_en     = ($urandom_range(0, 99) < 70);
      rd_buf    = 1'($urandom);
      rd_tag.en = ($urandom_range(0, 99) < 70);
      rd_tag.t  = CHASE_T_W'($urandom_range(0, 7));
      rd_tag.j  = CHASE_J_W'($urandom);
      // the ranked sets change now and then, as a buffer is loaded
      if ($urandom_range(0, 7) == 0) begin
        rank[0] = random_rank();
      end
      if ($urandom_range(0, 7) == 0) begin
        rank[1] = random_rank();
      end
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < LANES; l++) begin
          unique case ($urandom_range(0, 3))
            0:       rd_data[h][l] = CH_W'(CH_SAT);
            1:       rd_data[h][l] = CH_W'(-CH_SAT);
            default: rd_data[h][l] = CH_W'($urandom);
          endcase
        end
      end
      rst_ni = ($urandom_range(0, 4999) != 0);
      #2;
      if (rst_ni) begin
        reads         += int'(rd_en);
        tagged_reads  += int'(tagged_read);
        changed_lanes += $countones(changed);
        upper_changed += int'(changed[1] != '0);
        six_changed   += int'($countones(changed) == CHASE_T_MAX);
      end
      @(posedge clk);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (tagged_reads < 1000 || upper_changed < 1000 || six_changed < 10) begin
      $error("chase stimulus too weak: %0d tagged reads, %0d with the upper half changed, %0d with six lanes",
             tagged_reads, upper_changed, six_changed);
    end
    $display("chase: %0d reads, %0d tagged, %0d lanes changed, %0d reads with six changed", reads, tagged_reads,
             changed_lanes, six_changed);
    $finish;
  end

endmodule

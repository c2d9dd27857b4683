module pcp_comb_wb_req_props_tb;
  import pcp_pkg::*;
  import pcp_dma_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic                            clk;
  logic                            rst_ni;
  logic                            start;
  logic                            start_buf;
  logic [3:0]                      start_n_log2;
  dma_req_t                        start_req;
  logic [1:0]                      clear;
  logic                            ch_grant;
  logic [1:0][LANES-1:0][CH_W-1:0] ch_rd_data;
  logic                            fetch_grant;
  logic                            entry_valid;
  sg_entry_t                       entry;
  logic                            entry_err;
  logic                            burst_grant;
  logic                            data_ready;
  logic                            resp_valid;
  logic                            resp_err;
  logic                            req_valid;
  logic                            req_ready;
  logic                            idle;
  logic                            done_ready;

  pcp_comb_wb_req_props u_props (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .start_i        (start),
    .start_buf_i    (start_buf),
    .start_n_log2_i (start_n_log2),
    .start_req_i    (start_req),
    .clear_i        (clear),
    .ch_grant_i     (ch_grant),
    .ch_rd_data_i   (ch_rd_data),
    .fetch_grant_i  (fetch_grant),
    .entry_valid_i  (entry_valid),
    .entry_i        (entry),
    .entry_err_i    (entry_err),
    .burst_grant_i  (burst_grant),
    .data_ready_i   (data_ready),
    .resp_valid_i   (resp_valid),
    .resp_err_i     (resp_err),
    .req_valid_o    (req_valid),
    .req_ready_o    (req_ready),
    .idle_o         (idle),
    .done_ready_o   (done_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned requests;
  int unsigned reports;
  int unsigned issued;

  // write-backs of random length, a reset now and then, and a dma side that grants only what is
  // asked for and answers only bursts it has issued, so that transfers complete. The combining
  // buffer is never given as a scatter list here.
  initial begin
    rst_ni     = 1'b0;
    start      = 1'b0;
    start_buf  = 1'b0;
    clear      = '0;
    ch_rd_data = '0;
    entry      = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      start          = ($urandom_range(0, 99) < 30);
      start_buf      = 1'($urandom_range(0, 1));
      start_n_log2   = 4'($urandom_range(N_MIN_LOG2, N_MAX_LOG2 < 8 ? N_MAX_LOG2 : 8));
      start_req.addr = addr_t'({$urandom, $urandom}) & ~addr_t'(15);
      start_req.len  = 32'(1) << start_n_log2;
      start_req.sg   = 1'b0;
      clear          = 2'($urandom_range(0, 3));
      ch_grant       = ($urandom_range(0, 99) < 80);
      for (int b = 0; b < 2; b++) begin
        for (int j = 0; j < int'(LANES); j++) begin
          ch_rd_data[b][j] = CH_W'($urandom);
        end
      end
      fetch_grant = 1'b0;
      entry_valid = 1'b0;
      entry_err   = 1'b0;
      burst_grant = u_props.burst_valid && (issued < WR_OUTSTANDING) && ($urandom_range(0, 1) == 0);
      data_ready  = ($urandom_range(0, 99) < 70);
      resp_valid  = (issued != 0) && ($urandom_range(0, 99) < 30);
      resp_err    = ($urandom_range(0, 19) == 0);
      rst_ni      = ($urandom_range(0, 1999) != 0);
      #1;
      requests += int'(rst_ni && req_valid && req_ready);
      issued = !rst_ni ? 0 :
               issued + int'(burst_grant && !u_props.burst_drop) - int'(resp_valid);
      reports  += int'(rst_ni && done_ready && !idle && u_props.done_valid);
      @(posedge clk);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (requests < 1000 || reports < 1000) begin
      $error("comb_wb_req stimulus too weak: %0d requests, %0d done reports", requests, reports);
    end
    $display("comb_wb_req: %0d requests taken, %0d done reports", requests, reports);
    $finish;
  end

endmodule

module pcp_dma_props_tb;
  import pcp_pkg::*;
  import pcp_dma_pkg::*;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned QUEUE  = 64;

  logic                                 clk;
  logic                                 rst_ni;
  logic         [RD_CLIENTS-1:0]        rd_req_valid;
  dma_req_t     [RD_CLIENTS-1:0]        rd_req;
  logic         [RD_CLIENTS-1:0]        rd_beat_ready;
  logic         [WR_CLIENTS-1:0]        wr_req_valid;
  dma_req_t     [WR_CLIENTS-1:0]        wr_req;
  logic         [WR_CLIENTS-1:0]        wr_beat_valid;
  dma_wr_beat_t [WR_CLIENTS-1:0]        wr_beat;
  logic         [WR_CLIENTS-1:0]        wr_done_ready;
  logic                                 arready;
  logic         [AXI_ID_W-1:0]          rid;
  beat_t                                rdata;
  logic         [1:0]                   rresp;
  logic                                 rlast;
  logic                                 rvalid;
  logic                                 awready;
  logic                                 wready;
  logic         [AXI_ID_W-1:0]          bid;
  logic         [1:0]                   bresp;
  logic                                 bvalid;
  logic         [RD_CLIENTS-1:0]        rd_req_ready;
  logic         [RD_CLIENTS-1:0]        rd_beat_valid;
  dma_rd_beat_t [RD_CLIENTS-1:0]        rd_beat;
  logic         [WR_CLIENTS-1:0]        wr_req_ready;
  logic         [WR_CLIENTS-1:0]        wr_beat_ready;
  logic         [WR_CLIENTS-1:0]        wr_done_valid;
  status_e      [WR_CLIENTS-1:0]        wr_done_status;
  logic         [AXI_ID_W-1:0]          arid;
  logic         [7:0]                   arlen;
  logic                                 arvalid;
  logic         [AXI_ID_W-1:0]          awid;
  logic         [7:0]                   awlen;
  logic                                 awvalid;
  logic                                 wlast;
  logic                                 wvalid;
  logic         [WR_CLIENTS-1:0]        resp_owed;
  logic                                 comb_read;
  logic                                 comb_write;

  pcp_dma_props u_props (
    .clk_i            (clk),
    .rst_ni           (rst_ni),
    .rd_req_valid_i   (rd_req_valid),
    .rd_req_i         (rd_req),
    .rd_cancel_i      ('0),
    .rd_beat_ready_i  (rd_beat_ready),
    .wr_req_valid_i   (wr_req_valid),
    .wr_req_i         (wr_req),
    .wr_beat_valid_i  (wr_beat_valid),
    .wr_beat_i        (wr_beat),
    .wr_done_ready_i  (wr_done_ready),
    .arready_i        (arready),
    .rid_i            (rid),
    .rdata_i          (rdata),
    .rresp_i          (rresp),
    .rlast_i          (rlast),
    .rvalid_i         (rvalid),
    .awready_i        (awready),
    .wready_i         (wready),
    .bid_i            (bid),
    .bresp_i          (bresp),
    .bvalid_i         (bvalid),
    .rd_req_ready_o   (rd_req_ready),
    .rd_beat_valid_o  (rd_beat_valid),
    .rd_beat_o        (rd_beat),
    .wr_req_ready_o   (wr_req_ready),
    .wr_beat_ready_o  (wr_beat_ready),
    .wr_done_valid_o  (wr_done_valid),
    .wr_done_status_o (wr_done_status),
    .arid_o           (arid),
    .arlen_o          (arlen),
    .arvalid_o        (arvalid),
    .awid_o           (awid),
    .awlen_o          (awlen),
    .awvalid_o        (awvalid),
    .wlast_o          (wlast),
    .wvalid_o         (wvalid),
    .resp_owed_o      (resp_owed),
    .comb_read_o      (comb_read),
    .comb_write_o     (comb_write)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the clients in use: completion and combining writes, llr and combining reads
  localparam logic [WR_CLIENTS-1:0] WR_USED = (1 << WR_CPL) | (1 << WR_COMB);
  localparam logic [RD_CLIENTS-1:0] RD_USED = (1 << RD_LLR) | (1 << RD_COMB);

  // percent chance of a new request per cycle and client
  int unsigned wr_rate [WR_CLIENTS];

  int unsigned comb_reads;
  int unsigned comb_held;
  int unsigned comb_writes;
  int unsigned reads;
  int unsigned writes;

  // memory: addresses in order, read beats in address order, responses once a burst's data is in
  logic [AXI_ID_W-1:0] ar_id_q [QUEUE];
  logic [7:0]          ar_len_q [QUEUE];
  int unsigned         ar_head;
  int unsigned         ar_tail;
  int unsigned         r_index;
  logic [AXI_ID_W-1:0] aw_id_q [QUEUE];
  int unsigned         aw_head;
  int unsigned         aw_tail;
  int unsigned         w_done;

  // beats each write client still owes
  int unsigned beats_left [WR_CLIENTS];

  initial begin
    int unsigned slow;
    logic [WR_CLIENTS-1:0] wr_req_fired;
    logic [WR_CLIENTS-1:0] wr_beat_fired;
    logic [RD_CLIENTS-1:0] rd_req_fired;

    rst_ni        = 1'b0;
    rd_req_valid  = '0;
    rd_req        = '0;
    rd_beat_ready = '0;
    wr_req_valid  = '0;
    wr_req        = '0;
    wr_beat_valid = '0;
    wr_beat       = '0;
    wr_done_ready = '0;
    arready       = 1'b0;
    rid           = '0;
    rdata         = '0;
    rresp         = AXI_RESP_OKAY;
    rlast         = 1'b0;
    rvalid        = 1'b0;
    awready       = 1'b0;
    wready        = 1'b0;
    bid           = '0;
    bresp         = AXI_RESP_OKAY;
    bvalid        = 1'b0;
    ar_head       = 0;
    ar_tail       = 0;
    r_index       = 0;
    aw_head       = 0;
    aw_tail       = 0;
    w_done        = 0;
    wr_req_fired  = '0;
    wr_beat_fired = '0;
    rd_req_fired  = '0;
    for (int c = 0; c < int'(WR_CLIENTS); c++) begin
      beats_left[c] = 0;
    end
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      slow = ((cycle / 5000) % 2 == 0) ? 10 : 80;

      // combining writes come in bursts of jobs, so that combining reads also find none open
      for (int c = 0; c < int'(WR_CLIENTS); c++) begin
        wr_rate[c] = 20;
      end
      wr_rate[WR_COMB] = ((cycle / 1500) % 3 == 0) ? 20 : 0;

      // write clients: a request once the last one's beats are in, then its beats
      wr_req_valid  = wr_req_valid & ~wr_req_fired;
      wr_beat_valid = wr_beat_valid & ~wr_beat_fired;
      for (int c = 0; c < int'(WR_CLIENTS); c++) begin
        if (WR_USED[c] && !wr_req_valid[c] && (beats_left[c] == 0) &&
            ($urandom_range(0, 99) < wr_rate[c])) begin
          wr_req_valid[c] = 1'b1;
          wr_req[c].addr  = addr_t'($urandom_range(0, 4095));
          wr_req[c].len   = 32'($urandom_range(1, 200));
          wr_req[c].sg    = 1'b0;
        end
        if (!wr_beat_valid[c] && (beats_left[c] != 0) && ($urandom_range(0, 99) < 70)) begin
          wr_beat_valid[c] = 1'b1;
          wr_beat[c].data  = {$urandom, $urandom, $urandom, $urandom};
          wr_beat[c].last  = (beats_left[c] == 1);
        end
        wr_done_ready[c] = ($urandom_range(0, 99) < 60);
      end

      // read clients
      rd_req_valid = rd_req_valid & ~rd_req_fired;
      for (int c = 0; c < int'(RD_CLIENTS); c++) begin
        if (RD_USED[c] && !rd_req_valid[c] && ($urandom_range(0, 99) < 10)) begin
          rd_req_valid[c] = 1'b1;
          rd_req[c].addr  = addr_t'($urandom_range(0, 4095));
          rd_req[c].len   = 32'($urandom_range(1, 300));
          rd_req[c].sg    = 1'b0;
        end
        rd_beat_ready[c] = ($urandom_range(0, 99) < 80);
      end

      // address channels
      arready = ($urandom_range(0, 99) < 100 - slow);
      awready = ($urandom_range(0, 99) < 100 - slow);
      wready  = ($urandom_range(0, 99) < 100 - slow);

      // read data for the oldest address
      rvalid = (ar_head != ar_tail) && ($urandom_range(0, 99) < 100 - slow);
      rid    = ar_id_q[ar_head % QUEUE];
      rlast  = (r_index == int'(ar_len_q[ar_head % QUEUE]));
      rdata  = {$urandom, $urandom, $urandom, $urandom};
      rresp  = AXI_RESP_OKAY;

      // a response for the oldest address whose data is in
      bvalid = (aw_head != aw_tail) && (w_done != 0) && ($urandom_range(0, 99) < 100 - slow);
      bid    = aw_id_q[aw_head % QUEUE];
      bresp  = ($urandom_range(0, 499) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

      #1;
      wr_req_fired  = wr_req_valid & wr_req_ready;
      wr_beat_fired = wr_beat_valid & wr_beat_ready;
      rd_req_fired  = rd_req_valid & rd_req_ready;
      for (int c = 0; c < int'(WR_CLIENTS); c++) begin
        if (wr_req_fired[c]) begin
          beats_left[c] = (int'(wr_req[c].len) + BEAT_BYTES - 1) / BEAT_BYTES;
          writes++;
        end
        if (wr_beat_fired[c]) begin
          beats_left[c]--;
        end
      end
      reads += $countones(rd_req_fired);
      if (arvalid && arready) begin
        ar_id_q[ar_tail % QUEUE]  = arid;
        ar_len_q[ar_tail % QUEUE] = arlen;
        ar_tail++;
      end
      if (rvalid) begin
        if (rlast) begin
          ar_head++;
          r_index = 0;
        end else begin
          r_index++;
        end
      end
      if (awvalid && awready) begin
        aw_id_q[aw_tail % QUEUE] = awid;
        aw_tail++;
      end
      if (wvalid && wready && wlast) begin
        w_done++;
      end
      if (bvalid) begin
        aw_head++;
        w_done--;
      end
      comb_reads  += int'(comb_read);
      comb_held   += int'(u_props.comb_waiting && resp_owed[WR_COMB]);
      comb_writes += int'(wr_req_fired[WR_COMB]);
      @(posedge clk);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (comb_reads < 100 || comb_held < 100 || comb_writes < 100) begin
      $error("dma stimulus too weak: %0d combining reads, %0d cycles held, %0d combining writes",
             comb_reads, comb_held, comb_writes);
    end
    $display("dma: %0d reads and %0d writes taken, %0d combining read bursts, %0d combining writes, %0d cycles of a combining read held behind a write burst",
             reads, writes, comb_reads, comb_writes, comb_held);
    $finish;
  end

endmodule

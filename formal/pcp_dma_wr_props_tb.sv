module pcp_dma_wr_props_tb;
  import pcp_pkg::*;
  import pcp_dma_pkg::*;

  localparam int unsigned CLIENTS = WR_CLIENTS;
  localparam int unsigned CYCLES  = 100000;

  logic                         clk;
  logic                         rst_ni;
  logic         [CLIENTS-1:0]   req_valid;
  dma_req_t     [CLIENTS-1:0]   req;
  logic         [CLIENTS-1:0]   beat_valid;
  dma_wr_beat_t [CLIENTS-1:0]   beat;
  logic         [CLIENTS-1:0]   done_ready;
  logic         [CLIENTS-1:0]   fetch_grant;
  logic         [CLIENTS-1:0]   entry_valid;
  sg_entry_t                    entry;
  logic                         entry_err;
  logic                         awready;
  logic                         wready;
  logic         [AXI_ID_W-1:0]  bid;
  logic         [1:0]           bresp;
  logic                         bvalid;
  logic         [CLIENTS-1:0]   req_ready;
  logic         [CLIENTS-1:0]   beat_ready;
  logic         [CLIENTS-1:0]   done_valid;
  status_e      [CLIENTS-1:0]   done_status;
  logic         [CLIENTS-1:0]   fetch_valid;
  logic         [CLIENTS-1:0]   fetch_pending;
  logic         [CLIENTS-1:0]   beat_open;
  logic         [CLIENTS-1:0]   beat_last;
  logic         [CLIENTS-1:0]   resp_allowed;
  logic                         awvalid;
  logic                         wvalid;
  logic                         comb_busy;

  pcp_dma_wr_props u_props (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid),
    .req_i           (req),
    .beat_valid_i    (beat_valid),
    .beat_i          (beat),
    .done_ready_i    (done_ready),
    .fetch_grant_i   (fetch_grant),
    .entry_valid_i   (entry_valid),
    .entry_i         (entry),
    .entry_err_i     (entry_err),
    .awready_i       (awready),
    .wready_i        (wready),
    .bid_i           (bid),
    .bresp_i         (bresp),
    .bvalid_i        (bvalid),
    .req_ready_o     (req_ready),
    .beat_ready_o    (beat_ready),
    .done_valid_o    (done_valid),
    .done_status_o   (done_status),
    .fetch_valid_o   (fetch_valid),
    .fetch_pending_o (fetch_pending),
    .beat_open_o     (beat_open),
    .beat_last_o     (beat_last),
    .resp_allowed_o  (resp_allowed),
    .awvalid_o       (awvalid),
    .wvalid_o        (wvalid),
    .comb_busy_o     (comb_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned transfers;
  int unsigned failed;
  int unsigned bursts;
  int unsigned shared_issue;
  int unsigned four_open;
  int unsigned full_limit;
  logic [CLIENTS-1:0] req_fired;
  logic [CLIENTS-1:0] beat_fired;

  // clients that write short buffers, a read engine that returns list entries, and a memory
  // that answers each id in order
  initial begin
    int unsigned pick;
    int unsigned slow;

    rst_ni      = 1'b0;
    req_valid   = '0;
    req         = '0;
    beat_valid  = '0;
    beat        = '0;
    done_ready  = '0;
    fetch_grant = '0;
    entry_valid = '0;
    entry       = '0;
    entry_err   = 1'b0;
    awready     = 1'b0;
    wready      = 1'b0;
    bid         = '0;
    bresp       = AXI_RESP_OKAY;
    bvalid      = 1'b0;
    req_fired   = '0;
    beat_fired  = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      slow = ((cycle / 5000) % 2 == 0) ? 20 : 90;
      rst_ni = ($urandom_range(0, 29999) != 0);

      req_valid  = req_valid & ~req_fired;
      beat_valid = beat_valid & ~beat_fired;

      for (int c = 0; c < int'(CLIENTS); c++) begin
        if (!rst_ni) begin
          req_valid[c]  = 1'b0;
          beat_valid[c] = 1'b0;
        end else begin
          if (!req_valid[c] && !beat_open[c] && ($urandom_range(0, 99) < 30)) begin
            req_valid[c]    = 1'b1;
            req[c].addr     = addr_t'($urandom_range(0, 8191));
            req[c].len      = 32'($urandom_range(0, 7) == 0 ? $urandom_range(1, 1200) :
                                                              $urandom_range(1, 96));
            req[c].sg       = ($urandom_range(0, 3) == 0);
          end
          if (!beat_valid[c] && beat_open[c] && ($urandom_range(0, 99) < 70)) begin
            beat_valid[c]     = 1'b1;
            beat[c].data      = {$urandom, $urandom, $urandom, $urandom};
            beat[c].last      = beat_last[c];
          end
        end
        done_ready[c] = ($urandom_range(0, 99) < 60);
      end

      // one list entry fetch granted and one entry returned at a time
      fetch_grant = '0;
      pick = $urandom_range(0, CLIENTS - 1);
      if (fetch_valid[pick] && !fetch_pending[pick] && ($urandom_range(0, 99) < 60)) begin
        fetch_grant[pick] = 1'b1;
      end
      entry_valid = '0;
      pick = $urandom_range(0, CLIENTS - 1);
      if (fetch_pending[pick] && ($urandom_range(0, 99) < 50)) begin
        entry_valid[pick] = 1'b1;
      end
      entry.addr = addr_t'($urandom_range(0, 65535));
      entry.len  = 32'($urandom_range(0, 999) == 0 ? 0 : $urandom_range(1, 300));
      entry.last = ($urandom_range(0, 2) == 0);
      entry_err  = ($urandom_range(0, 499) == 0);

      awready = ($urandom_range(0, 99) < 100 - slow);
      wready  = ($urandom_range(0, 99) < 100 - slow);
      pick    = $urandom_range(0, CLIENTS - 1);
      for (int c = 0; c < int'(CLIENTS); c++) begin
        if (!resp_allowed[pick]) begin
          pick = (pick + 1) % CLIENTS;
        end
      end
      bvalid  = rst_ni && resp_allowed[pick] && ($urandom_range(0, 99) < 100 - slow);
      bid     = AXI_ID_W'(pick);
      bresp   = ($urandom_range(0, 199) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

      #1;
      req_fired  = req_valid & req_ready;
      beat_fired = beat_valid & beat_ready;
      if (rst_ni) begin
        for (int c = 0; c < int'(CLIENTS); c++) begin
          if (done_valid[c] && done_ready[c]) begin
            transfers++;
            failed += int'(done_status[c] != ST_OK);
          end
        end
        bursts       += int'(u_props.aw_new);
        shared_issue += int'(u_props.aw_new && (u_props.tag_count[WR_CPL] != '0) &&
                             (u_props.tag_count[WR_COMB] != '0));
        four_open    += int'(int'(u_props.open_q[WR_COMB]) == int'(WR_OPEN_MAX));
        full_limit   += int'(int'(u_props.outstanding_q) == int'(WR_OUTSTANDING));
      end
      @(posedge clk);
      @(negedge clk);
    end

    rst_ni = 1'b0;
    @(negedge clk);

    if (transfers < 1000 || shared_issue < 100 || four_open < 100 || full_limit < 100) begin
      $error("write side stimulus too weak: %0d transfers, %0d shared issues, %0d cycles with four open, %0d at the limit",
             transfers, shared_issue, four_open, full_limit);
    end
    $display("dma_wr: %0d transfers (%0d failed), %0d bursts, %0d issued beside another client, %0d cycles with four open, %0d at the burst limit",
             transfers, failed, bursts, shared_issue, four_open, full_limit);
    $finish;
  end

endmodule

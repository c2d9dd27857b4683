`timescale 1ns / 1ps

module pcp_queue_tb;
  import pcp_pkg::*;

  localparam logic [11:0] R_ID            = 12'h000;
  localparam logic [11:0] R_VERSION       = 12'h004;
  localparam logic [11:0] R_CAP           = 12'h008;
  localparam logic [11:0] R_CTRL          = 12'h010;
  localparam logic [11:0] R_CMD           = 12'h014;
  localparam logic [11:0] R_STATUS        = 12'h018;
  localparam logic [11:0] R_DEC_ABORT     = 12'h020;
  localparam logic [11:0] R_ENC_ABORT     = 12'h024;
  localparam logic [11:0] R_IRQ_STATUS    = 12'h030;
  localparam logic [11:0] R_IRQ_ENABLE    = 12'h034;
  localparam logic [11:0] R_COAL_COUNT    = 12'h038;
  localparam logic [11:0] R_COAL_TIMEOUT  = 12'h03C;
  localparam logic [11:0] R_DEC_RING      = 12'h040;
  localparam logic [11:0] R_ENC_RING      = 12'h060;
  localparam logic [11:0] R_CPL_RING      = 12'h080;
  localparam logic [11:0] R_BASE_LO       = 12'h00;
  localparam logic [11:0] R_BASE_HI       = 12'h04;
  localparam logic [11:0] R_SIZE_LOG2     = 12'h08;
  localparam logic [11:0] R_PROD          = 12'h0C;
  localparam logic [11:0] R_CONS          = 12'h10;

  localparam logic [31:0] CTRL_DEC_EN     = 32'h01;
  localparam logic [31:0] CTRL_ENC_EN     = 32'h02;
  localparam logic [31:0] CTRL_CPL_EN     = 32'h04;
  localparam logic [31:0] CTRL_STOP       = 32'h10;
  localparam logic [31:0] CTRL_PACK_EN    = 32'h20;
  localparam logic [31:0] CTRL_ALL        = 32'h07;

  localparam logic [31:0] ST_IDLE_BIT     = 32'h1;
  localparam logic [31:0] ST_DEC_HALT_BIT = 32'h2;
  localparam logic [31:0] ST_ENC_HALT_BIT = 32'h4;
  localparam logic [31:0] ST_CPL_HALT_BIT = 32'h8;

  localparam logic [31:0] IRQ_CPL_BIT     = 32'h1;
  localparam logic [31:0] IRQ_DEC_ERR_BIT = 32'h2;
  localparam logic [31:0] IRQ_ENC_ERR_BIT = 32'h4;
  localparam logic [31:0] IRQ_CPL_ERR_BIT = 32'h8;

  localparam int DEC = 0;
  localparam int ENC = 1;
  localparam int unsigned SCENARIO_CYCLES = 400000;

  // the specification's identity and list limits
  localparam logic [31:0] SPEC_VERSION    = 32'h0001_0002;
  localparam int          SPEC_LIST_MAX   = 32;
  localparam int          SPEC_LIST_N_MAX = 4096;

  // packed jobs: decode in the builds with list decoding, encode in none of this release
  localparam int          SPEC_FRAMES_MAX = 32;
  localparam bit          SPEC_PACK_DEC   = LIST_EN;
  localparam bit          SPEC_PACK_ENC   = 1'b0;

  // clock, reset and random numbers
  logic        clk;
  logic        rst_ni;
  logic        rst_n;
  longint      cycle;
  int unsigned rng_state;
  int          errors;
  int          passed;
  int          failed;
  int          scenario_errors;
  longint      scenario_start;
  longint      scenario_limit;
  string       scenario_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int urange(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic void fail(input string what);
    errors++;
    if (errors < 60) $display("FAIL %0d [%s]: %s", cycle, scenario_name, what);
  endfunction

  function automatic void expect_eq(input longint got, input longint want, input string what);
    if (got != want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  // dut
  logic          awvalid;
  logic          awready;
  logic [11:0]   awaddr;
  logic          wvalid;
  logic          wready;
  logic [31:0]   wdata;
  logic [3:0]    wstrb;
  logic          bvalid;
  logic          bready;
  logic [1:0]    bresp;
  logic          arvalid;
  logic          arready;
  logic [11:0]   araddr;
  logic          rvalid;
  logic          rready;
  logic [31:0]   rdata;
  logic [1:0]    rresp;

  queue_cfg_t    queue_cfg;
  queue_status_t queue_status;
  logic          profile_flush;
  abort_req_t    dec_abort_req;
  abort_req_t    enc_abort_req;
  irq_cause_t    irq_set;
  irq_cause_t    irq_clear;
  irq_cause_t    irq_enable;
  irq_cause_t    irq_status;
  irq_coalesce_t irq_coalesce;
  logic          cpl_full;
  logic          irq;

  logic                 dec_job_valid;
  logic                 dec_job_ready;
  dec_token_t           dec_job;
  logic                 dec_done_valid;
  logic                 dec_done_ready;
  dec_token_t           dec_done;
  logic [JOB_SLOTS-1:0] dec_abort;
  logic                 dec_wb_valid;
  job_id_t              dec_wb_id;
  retire_t              retire;
  logic                 enc_job_valid;
  logic                 enc_job_ready;
  enc_token_t           enc_job;
  logic                 enc_done_valid;
  logic                 enc_done_ready;
  enc_done_t            enc_done;
  logic [JOB_SLOTS-1:0] enc_abort;
  logic                 enc_wb_valid;
  job_id_t              enc_wb_id;

  logic                 rd_req_valid;
  addr_t                req_addr_log [$];
  int                   req_len_log [$];
  logic                 rd_req_ready;
  dma_req_t             rd_req;
  logic                 rd_cancel;
  logic                 rd_beat_valid;
  logic                 rd_beat_ready;
  dma_rd_beat_t         rd_beat;
  logic                 wr_req_valid;
  logic                 wr_req_ready;
  dma_req_t             wr_req;
  logic                 wr_beat_valid;
  logic                 wr_beat_ready;
  dma_wr_beat_t         wr_beat;
  logic                 wr_done_valid;
  logic                 wr_done_ready;
  status_e              wr_done_status;
  logic                 dma_idle;

  pcp_reset_sync u_reset_sync (
    .clk_i  (clk),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  pcp_regs u_regs (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awvalid_i (awvalid),
    .s_axil_awready_o (awready),
    .s_axil_awaddr_i  (awaddr),
    .s_axil_wvalid_i  (wvalid),
    .s_axil_wready_o  (wready),
    .s_axil_wdata_i   (wdata),
    .s_axil_wstrb_i   (wstrb),
    .s_axil_bvalid_o  (bvalid),
    .s_axil_bready_i  (bready),
    .s_axil_bresp_o   (bresp),
    .s_axil_arvalid_i (arvalid),
    .s_axil_arready_o (arready),
    .s_axil_araddr_i  (araddr),
    .s_axil_rvalid_o  (rvalid),
    .s_axil_rready_i  (rready),
    .s_axil_rdata_o   (rdata),
    .s_axil_rresp_o   (rresp),
    .cfg_o            (queue_cfg),
    .status_i         (queue_status),
    .profile_flush_o  (profile_flush),
    .dec_abort_o      (dec_abort_req),
    .enc_abort_o      (enc_abort_req),
    .irq_status_i     (irq_status),
    .irq_enable_o     (irq_enable),
    .irq_clear_o      (irq_clear),
    .irq_coalesce_o   (irq_coalesce)
  );

  pcp_queue u_queue (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cfg_i                (queue_cfg),
    .status_o             (queue_status),
    .dec_abort_req_i      (dec_abort_req),
    .enc_abort_req_i      (enc_abort_req),
    .irq_set_o            (irq_set),
    .cpl_full_o           (cpl_full),
    .dec_job_valid_o      (dec_job_valid),
    .dec_job_ready_i      (dec_job_ready),
    .dec_job_o            (dec_job),
    .dec_done_valid_i     (dec_done_valid),
    .dec_done_ready_o     (dec_done_ready),
    .dec_done_i           (dec_done),
    .dec_abort_o          (dec_abort),
    .dec_wb_start_valid_i (dec_wb_valid),
    .dec_wb_start_id_i    (dec_wb_id),
    .retire_o             (retire),
    .comb_start_valid_i   (1'b0),
    .comb_start_ready_o   (),
    .comb_start_id_i      ('0),
    .comb_pending_i       (2'b00),
    .comb_written_i       (2'b00),
    .comb_status_i        ({ST_OK, ST_OK}),
    .enc_job_valid_o      (enc_job_valid),
    .enc_job_ready_i      (enc_job_ready),
    .enc_job_o            (enc_job),
    .enc_done_valid_i     (enc_done_valid),
    .enc_done_ready_o     (enc_done_ready),
    .enc_done_i           (enc_done),
    .enc_abort_o          (enc_abort),
    .enc_wb_start_valid_i (enc_wb_valid),
    .enc_wb_start_id_i    (enc_wb_id),
    .rd_req_valid_o       (rd_req_valid),
    .rd_req_ready_i       (rd_req_ready),
    .rd_req_o             (rd_req),
    .rd_cancel_o          (rd_cancel),
    .rd_beat_valid_i      (rd_beat_valid),
    .rd_beat_ready_o      (rd_beat_ready),
    .rd_beat_i            (rd_beat),
    .wr_req_valid_o       (wr_req_valid),
    .wr_req_ready_i       (wr_req_ready),
    .wr_req_o             (wr_req),
    .wr_beat_valid_o      (wr_beat_valid),
    .wr_beat_ready_i      (wr_beat_ready),
    .wr_beat_o            (wr_beat),
    .wr_done_valid_i      (wr_done_valid),
    .wr_done_ready_o      (wr_done_ready),
    .wr_done_status_i     (wr_done_status),
    .dma_idle_i           (dma_idle)
  );

  pcp_irq u_irq (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .set_i      (irq_set),
    .clear_i    (irq_clear),
    .enable_i   (irq_enable),
    .coalesce_i (irq_coalesce),
    .cpl_full_i (cpl_full),
    .status_o   (irq_status),
    .irq_o      (irq)
  );

  // ---------------------------------------------------------------------------------------
  // register port master

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int order = -1);
    bit aw_done;
    bit w_done;
    int gap;
    if (order < 0) order = urange(0, 2);
    gap = urange(0, 3);
    aw_done = 0;
    w_done  = 0;
    awaddr  <= addr;
    wdata   <= data;
    wstrb   <= strb;
    if (order != 2) awvalid <= 1'b1;
    if (order != 1) wvalid <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (order == 1 && aw_done && !w_done && !wvalid) begin
        repeat (gap) @(posedge clk);
        wvalid <= 1'b1;
      end
      if (order == 2 && w_done && !aw_done && !awvalid) begin
        repeat (gap) @(posedge clk);
        awvalid <= 1'b1;
      end
    end
    repeat (urange(0, 2)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!(bvalid && bready));
    bready <= 1'b0;
    expect_eq(bresp, 0, $sformatf("bresp at %03h", addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    repeat (urange(0, 2)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    rready <= 1'b0;
    data = rdata;
    expect_eq(rresp, 0, $sformatf("rresp at %03h", addr));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    reg_read(addr, value);
    expect_eq(value, want, what);
  endtask

  // ---------------------------------------------------------------------------------------
  // memory, rings and expected jobs

  typedef struct {
    desc_t     desc;
    ring_idx_t index;
    status_e   status;
  } exp_job_t;

  typedef struct {
    longint  cycle;
    cpl_t    record;
    retire_t retire;
    int      ring;
    job_id_t id;
  } done_event_t;

  logic [7:0]  mem [addr_t];
  bit          rd_error_at [addr_t];
  addr_t       ring_base [3];
  int          ring_log2 [3];
  ring_idx_t   sw_prod [2];
  ring_idx_t   sw_cpl_cons;
  ring_idx_t   exp_cpl_prod;
  exp_job_t    exp_jobs [2][$];
  done_event_t done_log [2][$];
  retire_t     exp_retire [$];
  int          submitted;
  int          records;
  int          records_of [2];
  int          retires;
  int          seq;
  int          ties;
  bit          sw_pack_en;

  function automatic status_e spec_status(input desc_t d, input int ring);
    int  n_log2 = int'(d.n_log2);
    int  n;
    int  k = int'(d.k_len);
    int  e = int'(d.e_len);
    int  c = int'(d.crc_len);
    int  l = int'(d.list_size);
    int  t = int'(d.flags.chase_t);
    int  p = int'(d.flags.chase_p) + 1;
    int  frames = int'(d.frames) + 1;
    int  frames_pow2 = 1;
    bit  bad = 0;
    bit  refused = 0;
    logic [15:0] flags = d.flags;
    n = (n_log2 <= 16) ? (1 << n_log2) : 0;
    if (n_log2 < 5 || n_log2 > int'(N_MAX_LOG2)) bad = 1;
    if (k == 0 || k > n) bad = 1;
    if (e < k || e > n) bad = 1;
    if (c > 24 || c >= k) bad = 1;
    if (ring == DEC) begin
      if (!(l inside {1, 2, 4, 8, 16, 32})) bad = 1;
      if (l > 1 && n > SPEC_LIST_N_MAX) bad = 1;
      if (l > 1 && l * n > int'(N_MAX)) bad = 1;
      if (flags[0] && (c == 0 || l == 1)) bad = 1;
      if (t > 0 && (t > 6 || c == 0 || p > (1 << t) || t > e)) bad = 1;
      // features the build leaves out, as CAP reports them
      if ((l > 1 || flags[0]) && !LIST_EN) refused = 1;
      if (flags[2] && !COMBINE_EN) refused = 1;
    end else begin
      if ((flags & 16'hFFC7) != 0) bad = 1;
    end
    // packed checks, read only while PACK_EN is set
    while (frames_pow2 < frames) frames_pow2 *= 2;
    if (sw_pack_en) begin
      if (frames > SPEC_FRAMES_MAX) bad = 1;
      if (frames > 1 && ring == DEC) begin
        if (l != 1 || flags[0] || flags[2] || t > 0) bad = 1;
        if (n > SPEC_LIST_N_MAX || frames_pow2 * n > int'(N_MAX)) bad = 1;
        if (!SPEC_PACK_DEC) refused = 1;
      end
      if (frames > 1 && ring == ENC && !SPEC_PACK_ENC) refused = 1;
    end
    if (bad) return ST_INVALID;
    if (refused) return ST_UNSUPPORTED;
    return ST_OK;
  endfunction

  function automatic desc_t random_desc(input int ring, input int invalid_percent);
    desc_t d;
    int    n_log2;
    int    n;
    int    k;
    d               = '0;
    seq++;
    d.tag           = {ring[0], 7'(rnd()), 24'(seq)};
    n_log2          = urange(5, int'(N_MAX_LOG2));
    n               = 1 << n_log2;
    k               = urange(1, n);
    d.n_log2        = 8'(n_log2);
    d.k_len         = 16'(k);
    d.e_len         = 16'(urange(k, n));
    d.crc_len       = 8'(urange(0, (k - 1 < 24) ? k - 1 : 24));
    d.list_size     = 8'd1;
    d.flags         = (ring == DEC) ? desc_flags_t'(16'(rnd()) & 16'h007A)
                                    : desc_flags_t'(16'(rnd()) & 16'h0038);
    d.profile_id    = 16'(rnd());
    d.crc_poly      = rnd();
    d.crc_init      = rnd();
    d.mask_addr     = {rnd(), rnd()};
    d.in_addr       = {rnd(), rnd()};
    d.out_addr      = {rnd(), rnd()};
    d.comb_addr     = {rnd(), rnd()};
    d.frames        = 8'(rnd());
    d.reserved_38   = {rnd(), rnd()};
    if (urange(1, 100) <= invalid_percent) begin
      unique case (urange(0, 8))
        0: d.n_log2 = 8'(urange(0, 4));
        1: d.n_log2 = 8'(urange(int'(N_MAX_LOG2) + 1, 255));
        2: d.k_len = '0;
        3: d.e_len = d.k_len - 1'b1;
        4: d.crc_len = 8'(urange(25, 255));
        5: d.flags = desc_flags_t'(16'(d.flags) | (16'h0080 << urange(0, 8)));
        6: d.list_size = 8'(urange(2, 40));
        7: d.flags.adaptive = 1'b1;
        default: d.flags.combine = 1'b1;
      endcase
    end
    return d;
  endfunction

  function automatic job_t desc_job(input desc_t d);
    job_t j;
    j            = '0;
    j.tag        = d.tag;
    j.n_log2     = d.n_log2[3:0];
    j.k_len      = d.k_len;
    j.e_len      = d.e_len;
    j.crc_len    = d.crc_len[4:0];
    j.crc_poly   = d.crc_poly[23:0];
    j.crc_init   = d.crc_init[23:0];
    j.flags      = d.flags;
    j.list_size  = d.list_size[LIST_W-1:0];
    j.profile_id = d.profile_id;
    j.mask_addr  = d.mask_addr;
    j.in_addr    = d.in_addr;
    j.out_addr   = d.out_addr;
    j.comb_addr  = d.comb_addr;
    j.frames     = sw_pack_en ? frames_t'(d.frames) : '0;
    return j;
  endfunction

  function automatic addr_t ring_slot_addr(input int ring, input ring_idx_t index, input int bytes);
    int unsigned mask = (1 << ring_log2[ring]) - 1;
    return ring_base[ring] + addr_t'((int'(index) & mask) * bytes);
  endfunction

  // ---------------------------------------------------------------------------------------
  // descriptor read client

  bit desc_busy;
  bit rd_hold;
  bit rd_beat_hold;
  int rd_req_delay_max;
  int rd_beat_gap_max;
  int rd_requests;
  int rd_multi_desc;
  int rd_four_desc;
  int rd_error_beat [addr_t];
  bit rd_after_burst_error;
  int rd_retries_ok;
  int rd_error_drop;
  bit rd_error_once;
  int rd_delivered [2];

  // a request carries one to four whole descriptors of one ring and stops at the ring's end
  function automatic void check_fetch(input dma_req_t req);
    int n = int'(req.len) / DESC_BYTES;
    bit in_ring = 0;
    if (req.sg || req.addr[5:0] != 0 || req.len[5:0] != 0 || n < 1 || n > 4) begin
      fail($sformatf("descriptor request addr %0h len %0d sg %0d", req.addr, req.len, req.sg));
    end
    for (int r = DEC; r <= ENC; r++) begin
      addr_t offset = req.addr - ring_base[r];
      if (req.addr >= ring_base[r] && offset < addr_t'(DESC_BYTES << ring_log2[r])) begin
        in_ring = 1;
        if (offset + addr_t'(req.len) > addr_t'(DESC_BYTES << ring_log2[r])) begin
          fail($sformatf("descriptor request addr %0h len %0d past the ring's end", req.addr, req.len));
        end
      end
    end
    if (!in_ring) fail($sformatf("descriptor request addr %0h outside both rings", req.addr));
  endfunction

  initial begin : desc_dma
    dma_req_t req;
    addr_t    beat_addr;
    addr_t    desc_addr;
    bit       error_seen;
    int       error_beat;
    int       gap;
    int       ring;
    rd_req_ready  = 1'b0;
    rd_beat_valid = 1'b0;
    rd_beat       = '0;
    desc_busy     = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || !rd_req_valid || rd_hold) continue;
      repeat (urange(0, rd_req_delay_max)) @(posedge clk);
      rd_req_ready <= 1'b1;
      do @(posedge clk); while (!(rd_req_valid && rd_req_ready));
      rd_req_ready <= 1'b0;
      req = rd_req;
      desc_busy = 1;
      rd_requests++;
      req_addr_log.push_back(req.addr);
      req_len_log.push_back(int'(req.len));
      if (req.len > 32'(DESC_BYTES)) rd_multi_desc++;
      if (req.len == 32'(4 * DESC_BYTES)) rd_four_desc++;
      check_fetch(req);
      ring = (req.addr >= ring_base[DEC] &&
              req.addr - ring_base[DEC] < addr_t'(DESC_BYTES << ring_log2[DEC])) ? DEC : ENC;
      // the dma may drop up to two good beats still buffered ahead of a failed one, or as many
      // as a scenario asks for
      error_beat = -1;
      for (int b = 0; b < int'(req.len) / 16 && error_beat < 0; b++) begin
        beat_addr = req.addr + addr_t'(16 * b);
        desc_addr = {beat_addr[63:6], 6'b0};
        if (rd_error_at.exists(desc_addr) &&
            (!rd_error_beat.exists(desc_addr) || rd_error_beat[desc_addr] == int'(beat_addr[5:4]))) begin
          error_beat = b - ((rd_error_drop >= 0) ? rd_error_drop : urange(0, 2));
          if (error_beat < 0) error_beat = 0;
          if (rd_error_once) begin
            rd_error_at.delete(desc_addr);
            rd_error_beat.delete(desc_addr);
          end
        end
      end
      error_seen = 0;
      for (int b = 0; b < int'(req.len) / 16 && !error_seen; b++) begin
        beat_addr = req.addr + addr_t'(16 * b);
        desc_addr = {beat_addr[63:6], 6'b0};
        // valid drops only for a gap, so no beat sees two assignments in one step
        gap = urange(0, rd_beat_gap_max);
        if (gap > 0 || rd_beat_hold) begin
          rd_beat_valid <= 1'b0;
          repeat (gap) @(posedge clk);
          while (rd_beat_hold) @(posedge clk);
        end
        rd_beat_valid <= 1'b1;
        if (b == error_beat) begin
          error_seen = 1;
          rd_beat <= '{data: '0, bytes: 5'd0, last: 1'b1, status: ST_DMA_ERROR};
        end else begin
          beat_t data;
          for (int i = 0; i < 16; i++) begin
            data[8*i+:8] = mem.exists(beat_addr + addr_t'(i)) ? mem[beat_addr + addr_t'(i)] : 8'hA5;
          end
          rd_beat <= '{data: data, bytes: 5'd16, last: (b == int'(req.len) / 16 - 1),
                       status: ST_OK};
        end
        do @(posedge clk); while (!(rd_beat_valid && rd_beat_ready));
        if (!error_seen && beat_addr[5:4] == 2'd3) rd_delivered[ring]++;
      end
      rd_beat_valid <= 1'b0;
      desc_busy = 0;
      if (rd_after_burst_error && req.len == 32'(DESC_BYTES) && !error_seen) rd_retries_ok++;
      rd_after_burst_error = error_seen && req.len > 32'(DESC_BYTES);
    end
  end

  // ---------------------------------------------------------------------------------------
  // completion record client, under the write client rule: the next request after the last
  // beat of the previous one, at most CPL_OPEN_MAX transfers open, responses in request order

  localparam int unsigned CPL_OPEN_MAX = 4;

  typedef struct {
    dma_req_t req;
    cpl_t     record;
    status_e  status;
    longint   due;
  } cpl_write_t;

  // records in completion order from CPL_PROD on, each with the ring index it belongs at
  typedef struct {
    done_event_t ev;
    ring_idx_t   index;
  } cpl_seq_t;

  bit [JOB_SLOTS-1:0]   ids_in_use [2];
  ring_idx_t            id_index [2][JOB_SLOTS];
  logic [JOB_SLOTS-1:0] abort_barred [2];
  bit         cpl_busy;
  bit         cpl_hold_response;
  int         cpl_release_left;
  int         wr_delay_max;
  int         wr_latency;
  int         cpl_fail_at;
  bit         cpl_fail_set [int];
  int         cpl_writes;
  int         cpl_requests;
  int         cpl_open_peak;
  int         cpl_failures;
  int         cpl_drops;
  int         cpl_cause_pulses;
  cpl_write_t cpl_open [$];
  cpl_write_t cpl_cur;
  bit         cpl_in_data;
  int         cpl_beat;
  cpl_seq_t   cpl_seq [$];
  int         cpl_next;
  int         cpl_drop_left;
  int         cpl_stale_left;
  int         cpl_rewind_to;
  addr_t      cpl_addr_log [$];

  initial begin
    wr_req_ready   = 1'b0;
    wr_beat_ready  = 1'b0;
    wr_done_valid  = 1'b0;
    wr_done_status = ST_OK;
  end

  function automatic bit cpl_fails(input int write);
    return (write == cpl_fail_at) || cpl_fail_set.exists(write);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // the response valid is left to the reset test, which offers it in reset
      wr_req_ready  <= 1'b0;
      wr_beat_ready <= 1'b0;
      cpl_open.delete();
      cpl_seq.delete();
      cpl_in_data    = 0;
      cpl_next       = 0;
      cpl_drop_left  = 0;
      cpl_stale_left = 0;
      cpl_busy       = 0;
    end else begin
      bit       resp_taken;
      bit       commit;
      bit       error;
      int       open;

      // requests
      if (wr_req_valid && cpl_in_data) fail("record request raised before the previous last beat");
      if (wr_beat_valid && !cpl_in_data) fail("record beat offered before its request was taken");
      if (wr_req_valid && wr_req_ready) begin
        open = cpl_open.size() + 1;
        if (open > int'(CPL_OPEN_MAX)) fail($sformatf("%0d record writes open", open));
        if (open > cpl_open_peak) cpl_open_peak = open;
        if (wr_req.len != 32 || wr_req.sg) begin
          fail($sformatf("record request len %0d sg %0d", wr_req.len, wr_req.sg));
        end
        cpl_cur     = '{req: wr_req, record: '0, status: ST_OK, due: 0};
        cpl_in_data = 1;
        cpl_beat    = 0;
        cpl_requests++;
        cpl_addr_log.push_back(wr_req.addr);
      end else if (wr_beat_valid && wr_beat_ready) begin
        cpl_cur.record[128*cpl_beat+:128] = wr_beat.data;
        expect_eq(wr_beat.last, cpl_beat, "record beat last flag");
        cpl_beat++;
        if (wr_beat.last) begin
          cpl_writes++;
          cpl_cur.status = cpl_fails(cpl_writes) ? ST_DMA_ERROR : ST_OK;
          cpl_cur.due    = cycle + longint'(wr_latency + urange(0, wr_delay_max));
          cpl_open.push_back(cpl_cur);
          cpl_in_data = 0;
          check_record(cpl_cur);
        end
      end

      // responses in request order
      resp_taken = wr_done_valid && wr_done_ready;
      commit     = 0;
      error      = 0;
      if (resp_taken) begin
        cpl_write_t w;
        w = cpl_open.pop_front();
        if (cpl_drop_left > 0) begin
          cpl_drop_left--;
          cpl_drops++;
        end else if (w.status == ST_OK) begin
          commit = 1;
          commit_record(w);
        end else begin
          error = 1;
          cpl_failures++;
          // every write raised before this response is answered without effect, and the
          // records from the failed one on are written again in order
          cpl_stale_left = int'(cpl_in_data) + int'(wr_req_valid && !wr_req_ready);
          cpl_drop_left  = cpl_open.size() + cpl_stale_left;
          if (cpl_stale_left == 0) cpl_next = 0;
        end
      end
      expect_eq(irq_set.cpl, commit, "CPL cause with a record's own OKAY response");
      cpl_cause_pulses += int'(irq_set.cpl);
      expect_eq(irq_set.cpl_ring_err, error, "CPL_RING_ERR cause with a failed record response");
      if (!wr_done_valid || resp_taken) begin
        // a held response may still be let through one at a time
        if (cpl_open.size() > 0 && cycle >= cpl_open[0].due &&
            (!cpl_hold_response || cpl_release_left > 0)) begin
          if (cpl_hold_response) cpl_release_left--;
          wr_done_valid  <= 1'b1;
          wr_done_status <= cpl_open[0].status;
        end else begin
          wr_done_valid <= 1'b0;
        end
      end

      wr_req_ready  <= (wr_delay_max == 0) || (urange(0, wr_delay_max) == 0);
      wr_beat_ready <= (wr_delay_max == 0) || (urange(0, wr_delay_max / 2) == 0);
      cpl_busy = cpl_in_data || cpl_open.size() > 0;
    end
  end

  // record data: a new record in completion order, or one written again after a failure
  function automatic void check_record(input cpl_write_t w);
    int unsigned size = 1 << ring_log2[2];
    int          ring;
    cpl_seq_t    s;
    if (cpl_next == cpl_seq.size()) begin
      if (done_log[DEC].size() == 0 && done_log[ENC].size() == 0) begin
        fail("record written with no finished job");
        return;
      end
      if (done_log[ENC].size() == 0) ring = DEC;
      else if (done_log[DEC].size() == 0) ring = ENC;
      else ring = (done_log[ENC][0].cycle < done_log[DEC][0].cycle) ? ENC : DEC;
      if (done_log[DEC].size() != 0 && done_log[ENC].size() != 0 &&
          done_log[ENC][0].cycle == done_log[DEC][0].cycle) begin
        ties++;
      end
      s.ev    = done_log[ring].pop_front();
      s.index = exp_cpl_prod + ring_idx_t'(cpl_seq.size());
      cpl_seq.push_back(s);
    end
    if (cpl_next >= cpl_seq.size()) begin
      fail("record written ahead of its order");
      return;
    end
    s = cpl_seq[cpl_next];
    cpl_next++;
    if (cpl_stale_left > 0) begin
      cpl_stale_left--;
      if (cpl_stale_left == 0) cpl_next = 0;
    end
    expect_eq(w.req.addr, ring_slot_addr(2, s.index, 32), $sformatf("record %0d address", s.index));
    if (int'(ring_idx_t'(s.index - sw_cpl_cons)) >= int'(size)) begin
      fail($sformatf("record %0d written into a full ring (cons %0d)", s.index, sw_cpl_cons));
    end
    if (w.record != s.ev.record) begin
      fail($sformatf("record %0d: got %064h, expected %064h", s.index, w.record, s.ev.record));
    end
  endfunction

  // a record's own OKAY response: the oldest record not yet written counts
  function automatic void commit_record(input cpl_write_t w);
    cpl_seq_t s;
    if (cpl_seq.size() == 0 || cpl_next == 0) begin
      fail("record response with no record written");
      return;
    end
    s = cpl_seq.pop_front();
    cpl_next--;
    expect_eq(w.req.addr, ring_slot_addr(2, exp_cpl_prod, 32), "committed record address");
    ids_in_use[s.ev.ring][s.ev.id] = 1'b0;
    exp_cpl_prod++;
    records++;
    records_of[s.ev.ring]++;
    if (s.ev.ring == DEC) exp_retire.push_back(s.ev.retire);
  endfunction

  bit dma_hold_busy;
  assign dma_idle = !desc_busy && !cpl_busy && !rd_req_valid && !wr_req_valid && !dma_hold_busy;

  // ---------------------------------------------------------------------------------------
  // engines

  typedef struct {
    job_t    job;
    status_e status;
  } engine_token_t;

  engine_token_t engine_in [2][$];
  bit            engine_hold [2];
  bit            engine_wb_now [2];
  int            engine_delay_max [2];
  int            engine_aborted [2];
  ring_idx_t     last_aborted [2];
  int            engine_wb_count [2];
  bit            engine_busy [2];

  function automatic void accept_token(input int ring, input job_t job, input status_e status);
    exp_job_t exp;
    if (exp_jobs[ring].size() == 0) begin
      fail($sformatf("ring %0d: unexpected token %0h", ring, job.tag));
      return;
    end
    exp = exp_jobs[ring].pop_front();
    if (job.ring_index != exp.index) begin
      fail($sformatf("ring %0d: token ring index %0d, expected %0d", ring, job.ring_index, exp.index));
    end
    begin
      job_t want = desc_job(exp.desc);
      job_t got  = job;
      want.id         = '0;
      want.ring_index = '0;
      got.id          = '0;
      got.ring_index  = '0;
      if (got != want) fail($sformatf("ring %0d: token %0h fields differ", ring, exp.desc.tag));
    end
    expect_eq(status, exp.status, $sformatf("ring %0d token %0h status", ring, exp.desc.tag));
    if (ids_in_use[ring][job.id]) fail($sformatf("ring %0d: job id %0d reused in flight", ring, job.id));
    ids_in_use[ring][job.id] = 1'b1;
    id_index[ring][job.id]   = job.ring_index;
    abort_barred[ring][job.id] = 1'b0;
    engine_in[ring].push_back('{job: job, status: status});
  endfunction

  always @(posedge clk) begin
    if (rst_n && dec_job_valid && dec_job_ready) accept_token(DEC, dec_job.job, dec_job.status);
    if (rst_n && enc_job_valid && enc_job_ready) accept_token(ENC, enc_job.job, enc_job.status);
    dec_job_ready <= (engine_in[DEC].size() < 2) && (urange(0, 3) != 0);
    enc_job_ready <= (engine_in[ENC].size() < 2) && (urange(0, 3) != 0);
  end

  function automatic logic abort_bit(input int ring, input job_id_t id);
    return (ring == DEC) ? dec_abort[id] : enc_abort[id];
  endfunction

  task automatic engine_run(input int ring);
    engine_token_t tok;
    status_e       status;
    bit            aborted;
    bit            wb;
    int            delay;
    int            wb_at;
    int            c;
    done_event_t   ev;
    dec_token_t    dec_out;
    enc_done_t     enc_out;
    forever begin
      @(posedge clk);
      if (engine_in[ring].size() == 0) continue;
      tok = engine_in[ring].pop_front();
      engine_busy[ring] = 1;
      aborted = 0;
      wb      = 0;
      delay   = urange(0, engine_delay_max[ring]);
      wb_at   = urange(0, delay);
      c       = 0;
      while (1) begin
        if (abort_bit(ring, tok.job.id) && !wb) begin
          aborted = 1;
          break;
        end
        if (!wb && tok.status == ST_OK && ((!engine_hold[ring] && c >= wb_at) || engine_wb_now[ring])) begin
          engine_wb_now[ring] = 0;
          wb = 1;
          engine_wb_count[ring]++;
          if (ring == DEC) begin
            dec_wb_valid <= 1'b1;
            dec_wb_id    <= tok.job.id;
          end else begin
            enc_wb_valid <= 1'b1;
            enc_wb_id    <= tok.job.id;
          end
          @(posedge clk);
          if (ring == DEC) dec_wb_valid <= 1'b0;
          else enc_wb_valid <= 1'b0;
        end
        if (!engine_hold[ring] && c >= delay) break;
        c++;
        @(posedge clk);
      end
      status = (tok.status != ST_OK) ? tok.status : aborted ? ST_ABORTED : ST_OK;
      if (status == ST_ABORTED) begin
        engine_aborted[ring]++;
        last_aborted[ring] = tok.job.ring_index;
      end

      ev.cycle  = cycle;
      ev.ring   = ring;
      ev.id     = tok.job.id;
      ev.record = '0;
      ev.retire = '0;
      ev.record.tag        = tok.job.tag;
      ev.record.status     = status;
      ev.record.ring_index = tok.job.ring_index;
      if (ring == DEC) begin
        dec_out                = '0;
        dec_out.job            = tok.job;
        dec_out.status         = status;
        dec_out.prof.pinned    = 4'(rnd());
        dec_out.buf_valid      = 1'(rnd());
        dec_out.buf_id         = 1'(rnd());
        dec_out.crc_ok         = 1'(rnd());
        dec_out.comb_undefined = 1'(rnd());
        dec_out.list_used      = (urange(0, 6) == 0) ? '0 : LIST_W'(1 << urange(0, 5));
        dec_out.attempts       = 4'(urange(0, 2));
        dec_out.decode_cycles  = rnd();
        dec_out.select_cycles  = rnd();
        ev.record.job_type       = JOB_DECODE;
        ev.record.crc_ok         = dec_out.crc_ok && status == ST_OK && tok.job.crc_len != 0;
        ev.record.comb_undefined = dec_out.comb_undefined;
        ev.record.list_used      = 8'(dec_out.list_used);
        ev.record.attempts       = 8'(dec_out.attempts);
        ev.record.cycles         = dec_out.decode_cycles;
        ev.record.select_cycles  = dec_out.select_cycles;
        ev.retire.valid          = 1'b1;
        ev.retire.slots          = dec_out.prof.pinned;
        ev.retire.buf_valid      = dec_out.buf_valid;
        ev.retire.buf_id         = dec_out.buf_id;
        done_log[DEC].push_back(ev);
        dec_done       <= dec_out;
        dec_done_valid <= 1'b1;
        do @(posedge clk); while (!(dec_done_valid && dec_done_ready));
        dec_done_valid <= 1'b0;
      end else begin
        enc_out        = '0;
        enc_out.job    = tok.job;
        enc_out.status = status;
        enc_out.cycles = rnd();
        ev.record.job_type = JOB_ENCODE;
        ev.record.cycles   = enc_out.cycles;
        done_log[ENC].push_back(ev);
        enc_done       <= enc_out;
        enc_done_valid <= 1'b1;
        do @(posedge clk); while (!(enc_done_valid && enc_done_ready));
        enc_done_valid <= 1'b0;
      end
      engine_busy[ring] = 0;
    end
  endtask

  initial begin
    dec_done_valid = 1'b0;
    dec_done       = '0;
    dec_wb_valid   = 1'b0;
    dec_wb_id      = '0;
    enc_done_valid = 1'b0;
    enc_done       = '0;
    enc_wb_valid   = 1'b0;
    enc_wb_id      = '0;
    fork
      engine_run(DEC);
      engine_run(ENC);
    join_none
  end

  // ---------------------------------------------------------------------------------------
  // monitors

  int         flush_pulses;
  int         set_clear_meets;
  irq_cause_t irq_model;
  longint     retire_due [$];

  // completion cause after coalescing: records not yet signalled and the cycle of the first
  int         coal_waiting;
  longint     coal_first;
  int         coal_count_fires;
  int         coal_timeout_fires;
  int         coal_clear_meets;
  int         coal_full_fires;
  int         coal_full_cons_meets;
  ring_idx_t  coal_prod;
  irq_cause_t coal_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_model    = '0;
      coal_waiting = 0;
      coal_prod    = '0;
    end else begin
      int  next;
      bit  by_count;
      bit  by_time;
      bit  by_full;
      if (profile_flush) flush_pulses++;
      if (irq_status != irq_model) fail($sformatf("irq status %0h, model %0h", irq_status, irq_model));
      next     = coal_waiting + int'(irq_set.cpl);
      by_count = (next > 0) && (next >= int'(irq_coalesce.count));
      by_time  = (coal_waiting > 0) && (irq_coalesce.timeout != 0) &&
                 (cycle - coal_first >= longint'(irq_coalesce.timeout));
      // the records counted in this cycle fill the ring, against CPL_CONS before any write
      coal_prod    = coal_prod + ring_idx_t'(irq_set.cpl);
      by_full      = (next > 0) &&
                     (int'(ring_idx_t'(coal_prod - queue_cfg.cpl_cons)) == (1 << ring_log2[2]));
      coal_set     = irq_set;
      coal_set.cpl = by_count || by_time || by_full;
      if (by_count && irq_coalesce.count > 1) coal_count_fires++;
      if (by_time && !by_count) coal_timeout_fires++;
      if (by_full && !by_count && !by_time) coal_full_fires++;
      if (by_full && u_regs.write_en && u_regs.waddr_q == 10'((R_CPL_RING + R_CONS) >> 2)) begin
        coal_full_cons_meets++;
      end
      if (irq_clear.cpl && irq_set.cpl && !coal_set.cpl) coal_clear_meets++;
      if (coal_set.cpl) begin
        coal_waiting = 0;
      end else if (next > 0) begin
        if (coal_waiting == 0) coal_first = cycle;
        coal_waiting = next;
      end
      if (|(coal_set & irq_clear)) set_clear_meets++;
      irq_model = (irq_model & ~irq_clear) | coal_set;

      // one retire per decode record, right after it
      if (retire.valid) begin
        retires++;
        if (exp_retire.size() == 0) begin
          fail("retire without a decode record");
        end else begin
          retire_t want;
          want = exp_retire.pop_front();
          if (retire != want) fail($sformatf("retire %0h, expected %0h", retire, want));
          void'(retire_due.pop_front());
        end
      end
      while (retire_due.size() < exp_retire.size()) retire_due.push_back(cycle + 3);
      if (retire_due.size() > 0 && cycle > retire_due[0]) begin
        fail("retire missing after a decode record");
        void'(retire_due.pop_front());
        void'(exp_retire.pop_front());
      end
    end
  end

  // an abort meeting the named job's write-back start leaves the job alone
  int                   abort_wb_meets;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_abort_req.valid && dec_wb_valid && id_index[DEC][dec_wb_id] == dec_abort_req.ring_index) begin
        abort_wb_meets++;
        abort_barred[DEC][dec_wb_id] = 1'b1;
      end
      if (enc_abort_req.valid && enc_wb_valid && id_index[ENC][enc_wb_id] == enc_abort_req.ring_index) begin
        abort_wb_meets++;
        abort_barred[ENC][enc_wb_id] = 1'b1;
      end
      if (|(dec_abort & abort_barred[DEC]) || |(enc_abort & abort_barred[ENC])) begin
        fail("abort set for a job whose write-back began in the same cycle");
      end
    end
  end

  // progress trace
  always @(posedge clk) begin
    if ($test$plusargs("trace") && cycle % 2000 == 0) begin
      $display("trace %0d: rst %b fetch %b/%b rdreq %b wrreq %b dec %0d/%b enc %0d/%b records %0d/%0d cfg %h st %h",
               cycle, rst_n, desc_busy, rd_beat_valid, rd_req_valid, wr_req_valid, engine_in[DEC].size(),
               engine_busy[DEC], engine_in[ENC].size(), engine_busy[ENC], records, submitted,
               queue_cfg, queue_status);
    end
  end

  // index writes that meet a transfer in progress
  int        prod_during_fetch;
  int        cons_during_record;
  ring_idx_t prod_seen_q [2];
  ring_idx_t cons_seen_q;
  always @(posedge clk) begin
    if (desc_busy && (queue_cfg.dec_prod != prod_seen_q[DEC] || queue_cfg.enc_prod != prod_seen_q[ENC])) begin
      prod_during_fetch++;
    end
    if (cpl_busy && queue_cfg.cpl_cons != cons_seen_q) cons_during_record++;
    prod_seen_q[DEC] <= queue_cfg.dec_prod;
    prod_seen_q[ENC] <= queue_cfg.enc_prod;
    cons_seen_q      <= queue_cfg.cpl_cons;
  end

  // CPL_HALT seen since the last clear
  bit cpl_halt_seen;
  always @(posedge clk) begin
    if (rst_n && queue_status.cpl_halt) cpl_halt_seen = 1;
  end

  // each consumer index counts only the descriptors that reached the queue whole, and moves
  // in the cycle after the descriptor's last beat was taken there
  int cons_late [2];
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_delivered = '{0, 0};
      cons_late    = '{0, 0};
    end else begin
      for (int r = DEC; r <= ENC; r++) begin
        ring_idx_t cons;
        ring_idx_t lag;
        cons = (r == DEC) ? queue_status.dec_cons : queue_status.enc_cons;
        lag  = ring_idx_t'(rd_delivered[r]) - cons;
        if (lag > 16'd1) begin
          fail($sformatf("ring %0d: consumer index %0d against %0d descriptors delivered", r, cons,
                         ring_idx_t'(rd_delivered[r])));
        end
        cons_late[r] = (lag != 0) ? cons_late[r] + 1 : 0;
        if (cons_late[r] > 2) fail($sformatf("ring %0d: consumer index %0d late", r, cons));
      end
    end
  end

  // IDLE sampled in every cycle of a window
  bit idle_watch;
  int idle_watch_hits;
  always @(posedge clk) begin
    if (rst_n && idle_watch && queue_status.idle) idle_watch_hits++;
  end

  // software that writes a new descriptor into a decode slot in the cycle in which the
  // consumer index passes it
  bit        refill_on;
  ring_idx_t refill_next;
  ring_idx_t refill_end;
  always @(posedge clk) begin
    if (rst_n && refill_on) begin
      int    size;
      int    passed_by;
      desc_t d;
      addr_t a;
      size      = 1 << ring_log2[DEC];
      passed_by = int'(ring_idx_t'(queue_status.dec_cons - (refill_next - ring_idx_t'(size))));
      while (refill_next != refill_end && passed_by >= 1 && passed_by <= size) begin
        d = random_desc(DEC, 0);
        a = ring_slot_addr(DEC, refill_next, DESC_BYTES);
        for (int b = 0; b < DESC_BYTES; b++) mem[a + addr_t'(b)] = d[8*b+:8];
        exp_jobs[DEC].push_back('{desc: d, index: refill_next, status: spec_status(d, DEC)});
        submitted++;
        refill_next++;
        passed_by--;
      end
    end
  end

  // abort bits seen since the last clear
  logic [JOB_SLOTS-1:0] abort_seen [2];
  always @(posedge clk) begin
    abort_seen[DEC] = abort_seen[DEC] | dec_abort;
    abort_seen[ENC] = abort_seen[ENC] | enc_abort;
  end

  // irq_o follows status and enable
  irq_cause_t status_seen_q;
  irq_cause_t enable_seen_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      if (irq) fail("irq_o high in reset");
    end else begin
      if ((irq_status == status_seen_q) && (irq_enable == enable_seen_q) &&
          (irq != |(irq_status & irq_enable))) begin
        fail("irq_o does not match status and enable");
      end
    end
    status_seen_q <= irq_status;
    enable_seen_q <= irq_enable;
  end

  // no handshake output active in reset, whatever the other side drives
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || rd_req_valid || wr_req_valid ||
          wr_beat_valid || dec_job_valid || enc_job_valid) begin
        fail("handshake output active in reset");
      end
      if (dec_done_ready || enc_done_ready || rd_beat_ready || wr_done_ready) begin
        fail($sformatf("ready in reset: done %b/%b, beat %b, response %b", dec_done_ready,
                       enc_done_ready, rd_beat_ready, wr_done_ready));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // software

  task automatic set_ring(input int ring, input int log2, input addr_t base);
    logic [11:0] block = (ring == DEC) ? R_DEC_RING : (ring == ENC) ? R_ENC_RING : R_CPL_RING;
    ring_base[ring] = base;
    ring_log2[ring] = log2;
    reg_write(block + R_BASE_LO, base[31:0]);
    reg_write(block + R_BASE_HI, base[63:32]);
    reg_write(block + R_SIZE_LOG2, 32'(log2));
  endtask

  task automatic setup_rings(input int dec_log2, input int enc_log2, input int cpl_log2);
    logic [31:0] value;
    reg_write(R_CTRL, 32'h0);
    set_ring(DEC, dec_log2, {32'(urange(0, 3)), rnd() & 32'hFFFF_FFC0});
    set_ring(ENC, enc_log2, {32'(urange(0, 3)), rnd() & 32'hFFFF_FFC0});
    set_ring(2, cpl_log2, {32'(urange(0, 3)), rnd() & 32'hFFFF_FFE0});
    reg_read(R_DEC_RING + R_CONS, value);
    sw_prod[DEC] = value[15:0];
    reg_write(R_DEC_RING + R_PROD, value);
    reg_read(R_ENC_RING + R_CONS, value);
    sw_prod[ENC] = value[15:0];
    reg_write(R_ENC_RING + R_PROD, value);
    reg_read(R_CPL_RING + R_PROD, value);
    exp_cpl_prod = value[15:0];
    sw_cpl_cons  = value[15:0];
    reg_write(R_CPL_RING + R_CONS, value);
    reg_write(R_CTRL, CTRL_ALL | (sw_pack_en ? CTRL_PACK_EN : 32'h0));
  endtask

  // PACK_EN changes only while no published descriptor is waiting for its record
  task automatic set_pack_en(input bit value);
    drain(0);
    wait_idle();
    sw_pack_en = value;
    reg_write(R_CTRL, CTRL_ALL | (value ? CTRL_PACK_EN : 32'h0));
    expect_eq(queue_cfg.pack_en, value, "PACK_EN to the queue");
  endtask

  task automatic consume();
    logic [31:0] value;
    reg_read(R_CPL_RING + R_PROD, value);
    sw_cpl_cons = value[15:0];
    reg_write(R_CPL_RING + R_CONS, value);
  endtask

  // place descriptors and publish them with one producer write
  task automatic submit(input int ring, input desc_t descs [$], input bit lazy = 0);
    logic [31:0] value;
    logic [11:0] block = (ring == DEC) ? R_DEC_RING : R_ENC_RING;
    int unsigned size = 1 << ring_log2[ring];
    forever begin
      reg_read(block + R_CONS, value);
      if (int'(ring_idx_t'(sw_prod[ring] - value[15:0])) + descs.size() <= int'(size)) break;
      if (!lazy || urange(0, 3) == 0) consume();
      repeat (urange(1, 20)) @(posedge clk);
    end
    foreach (descs[i]) begin
      addr_t a = ring_slot_addr(ring, sw_prod[ring], DESC_BYTES);
      for (int b = 0; b < DESC_BYTES; b++) mem[a + addr_t'(b)] = descs[i][8*b+:8];
      exp_jobs[ring].push_back('{desc: descs[i], index: sw_prod[ring],
                                 status: spec_status(descs[i], ring)});
      sw_prod[ring]++;
      submitted++;
    end
    reg_write(block + R_PROD, 32'(sw_prod[ring]));
  endtask

  task automatic submit_one(input int ring, input desc_t d, input bit lazy = 0);
    desc_t descs [$];
    descs.push_back(d);
    submit(ring, descs, lazy);
  endtask

  task automatic drain(input bit lazy = 0);
    longint limit = cycle + 200000;
    while (records < submitted && cycle < limit) begin
      if (!lazy || urange(0, 7) == 0) consume();
      repeat (urange(1, 10)) @(posedge clk);
    end
    if (records < submitted) fail($sformatf("%0d of %0d records written", records, submitted));
    consume();
  endtask

  task automatic wait_idle(input int limit = 5000);
    logic [31:0] value;
    longint stop_at = cycle + limit;
    do begin
      reg_read(R_STATUS, value);
    end while (!value[0] && cycle < stop_at);
    if (!value[0]) fail("IDLE never set");
  endtask

  task automatic scenario_begin(input string name, input longint limit = SCENARIO_CYCLES);
    scenario_limit  = limit;
    scenario_name   = name;
    scenario_errors = errors;
    scenario_start  = cycle;
    $display("-- %s", name);
  endtask

  task automatic scenario_end();
    if (cycle - scenario_start > scenario_limit) fail("scenario watchdog");
    if (exp_jobs[DEC].size() != 0 || exp_jobs[ENC].size() != 0) fail("jobs never dispatched");
    if (errors == scenario_errors) passed++;
    else failed++;
  endtask

  task automatic set_traffic(input int engine_max, input int dma_max);
    engine_delay_max[DEC] = engine_max;
    engine_delay_max[ENC] = engine_max;
    rd_req_delay_max      = dma_max;
    rd_beat_gap_max       = dma_max / 4;
    wr_delay_max          = dma_max;
    wr_latency            = 3 * dma_max;
  endtask

  task automatic do_reset();
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk);
    exp_cpl_prod = '0;
    sw_cpl_cons  = '0;
    sw_prod[DEC] = '0;
    sw_prod[ENC] = '0;
    sw_pack_en   = 0;
  endtask

  // ---------------------------------------------------------------------------------------
  // scenarios

  task automatic test_reset_values();
    logic [31:0] cap;
    bit          ready_seen [4];
    scenario_begin("reset values and first access");
    rst_ni  <= 1'b0;
    arvalid <= 1'b0;

    // offer every internal input handshake in reset, where none may be taken; the decode
    // token joins later, because it would hide the encode ready on a tie
    enc_done_valid <= 1'b1;
    rd_beat_valid  <= 1'b1;
    wr_done_valid  <= 1'b1;
    repeat (2) @(posedge clk);
    dec_done_valid <= 1'b1;
    repeat (2) @(posedge clk);
    dec_done_valid <= 1'b0;
    enc_done_valid <= 1'b0;
    rd_beat_valid  <= 1'b0;
    wr_done_valid  <= 1'b0;

    // rst_ni rises after this edge; the access must be taken at the third edge after it
    rst_ni  <= 1'b1;
    araddr  <= R_ID;
    arvalid <= 1'b1;
    for (int e = 1; e <= 3; e++) begin
      @(posedge clk);
      ready_seen[e] = arready;
    end
    arvalid <= 1'b0;
    expect_eq({ready_seen[1], ready_seen[2], ready_seen[3]}, 3'b001, "arready at edges 1..3 after reset");
    rready <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    rready <= 1'b0;
    expect_eq(rdata, 32'h5043_5031, "first read after reset");

    cap = 32'(LANES) | (32'(N_MAX_LOG2) << 8) | (LIST_EN ? 32'($clog2(SPEC_LIST_MAX)) << 12 : 0) |
          (32'(LIST_EN) << 16) | (32'(COMBINE_EN) << 17) | (32'h1 << 18) |
          (32'(SPEC_PACK_DEC) << 19) | (32'(SPEC_PACK_ENC) << 20);
    reg_expect(R_ID, 32'h5043_5031, "ID");
    reg_expect(R_VERSION, SPEC_VERSION, "VERSION");
    reg_expect(R_CAP, cap, "CAP");
    reg_expect(R_CTRL, 0, "CTRL");
    reg_expect(R_CMD, 0, "CMD");
    reg_expect(R_STATUS, ST_IDLE_BIT, "STATUS");
    reg_expect(R_DEC_ABORT, 0, "DEC_ABORT");
    reg_expect(R_ENC_ABORT, 0, "ENC_ABORT");
    reg_expect(R_IRQ_STATUS, 0, "IRQ_STATUS");
    reg_expect(R_IRQ_ENABLE, 0, "IRQ_ENABLE");
    reg_expect(R_COAL_COUNT, 0, "COALESCE_COUNT");
    reg_expect(R_COAL_TIMEOUT, 0, "COALESCE_TIMEOUT");
    for (int r = 0; r < 3; r++) begin
      logic [11:0] block = (r == 0) ? R_DEC_RING : (r == 1) ? R_ENC_RING : R_CPL_RING;
      for (int o = 0; o <= 'h10; o += 4) reg_expect(block + 12'(o), 0, $sformatf("ring reg %03h", block + o));
    end
    scenario_end();
  endtask

  task automatic test_access_types();
    logic [11:0] unmapped [$] = '{12'h00C, 12'h01C, 12'h028, 12'h02C, 12'h054,
                                   12'h05C, 12'h074, 12'h07C, 12'h094, 12'h0A0, 12'h400, 12'hFFC};
    logic [31:0] value;
    int          pulses;
    scenario_begin("access types, strobes and unmapped offsets");

    // read-write registers and their masks
    reg_write(R_CTRL, 32'hFFFF_FFE8);
    reg_expect(R_CTRL, 32'hFFFF_FFE8 & 32'h37, "CTRL unused bits");
    expect_eq(queue_cfg.pack_en, 1, "PACK_EN to the queue");
    reg_write(R_CTRL, CTRL_STOP);
    reg_expect(R_CTRL, CTRL_STOP, "CTRL STOP");
    expect_eq(queue_cfg.pack_en, 0, "PACK_EN cleared to the queue");
    reg_write(R_CTRL, CTRL_PACK_EN);
    reg_expect(R_CTRL, CTRL_PACK_EN, "CTRL PACK_EN alone");
    reg_write(R_CTRL, 32'h0, 4'b1110);
    reg_expect(R_CTRL, CTRL_PACK_EN, "CTRL PACK_EN without its strobe");
    reg_write(R_CTRL, 32'hFFFF_FF00, 4'b0001);
    reg_expect(R_CTRL, 0, "CTRL PACK_EN cleared by its strobe");
    expect_eq(queue_cfg.pack_en, 0, "PACK_EN cleared by its strobe to the queue");
    reg_write(R_CTRL, 0);
    reg_write(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    reg_expect(R_IRQ_ENABLE, 32'hF, "IRQ_ENABLE mask");
    reg_write(R_IRQ_ENABLE, 0);
    reg_write(R_COAL_COUNT, 32'hDEAD_BEEF);
    reg_expect(R_COAL_COUNT, 32'h0000_BEEF, "COALESCE_COUNT mask");
    reg_write(R_COAL_COUNT, 32'h0000_1200, 4'b0010);
    reg_expect(R_COAL_COUNT, 32'h0000_12EF, "COALESCE_COUNT byte strobe");
    reg_write(R_COAL_COUNT, 0);
    reg_write(R_COAL_TIMEOUT, 32'hDEAD_BEEF);
    reg_expect(R_COAL_TIMEOUT, 32'hDEAD_BEEF, "COALESCE_TIMEOUT");
    reg_write(R_COAL_TIMEOUT, 32'h0055_0000, 4'b0100);
    reg_expect(R_COAL_TIMEOUT, 32'hDE55_BEEF, "COALESCE_TIMEOUT byte strobe");
    reg_write(R_COAL_TIMEOUT, 0);
    for (int r = 0; r < 3; r++) begin
      logic [11:0] block = (r == 0) ? R_DEC_RING : (r == 1) ? R_ENC_RING : R_CPL_RING;
      logic [31:0] lo_mask = (r == 2) ? 32'hFFFF_FFE0 : 32'hFFFF_FFC0;
      logic [11:0] index_reg = (r == 2) ? R_CONS : R_PROD;
      reg_write(block + R_BASE_LO, 32'hDEAD_BEEF);
      reg_expect(block + R_BASE_LO, 32'hDEAD_BEEF & lo_mask, "BASE_LO low bits");
      reg_write(block + R_BASE_HI, 32'h1234_5678);
      reg_expect(block + R_BASE_HI, 32'h1234_5678, "BASE_HI");
      reg_write(block + R_SIZE_LOG2, 32'd9);
      reg_expect(block + R_SIZE_LOG2, 32'd9, "SIZE_LOG2");
      reg_write(block + R_SIZE_LOG2, 32'd16);
      reg_expect(block + R_SIZE_LOG2, 32'd15, "SIZE_LOG2 above 15");
      reg_write(block + R_SIZE_LOG2, 32'h0100_0003);
      reg_expect(block + R_SIZE_LOG2, 32'd15, "SIZE_LOG2 large value");
      reg_write(block + index_reg, 32'hABCD_1234);
      reg_expect(block + index_reg, 32'h0000_1234, "index register mask");

      // byte strobes
      reg_write(block + R_BASE_HI, 32'h0000_0000);
      for (int b = 0; b < 4; b++) reg_write(block + R_BASE_HI, 32'h1111_1111 * (b + 1), 4'(1 << b));
      reg_expect(block + R_BASE_HI, 32'h4433_2211, "BASE_HI byte strobes");
      reg_write(block + R_BASE_HI, 32'hFFFF_FFFF, 4'b0000);
      reg_expect(block + R_BASE_HI, 32'h4433_2211, "BASE_HI no strobes");
      reg_write(block + index_reg, 32'h0000_5600, 4'b0010);
      reg_expect(block + index_reg, 32'h0000_5634, "index byte strobe");
      reg_write(block + index_reg, 32'h0000_0000);
      reg_write(block + R_BASE_LO, 0);
      reg_write(block + R_BASE_HI, 0);
      reg_write(block + R_SIZE_LOG2, 0);
    end

    // read-only registers ignore writes
    reg_write(R_ID, 32'h0);
    reg_write(R_VERSION, 32'h0);
    reg_write(R_CAP, 32'h0);
    reg_write(R_STATUS, 32'hF);
    reg_write(R_DEC_RING + R_CONS, 32'h55);
    reg_write(R_ENC_RING + R_CONS, 32'h55);
    reg_write(R_CPL_RING + R_PROD, 32'h55);
    reg_expect(R_ID, 32'h5043_5031, "ID after write");
    reg_expect(R_VERSION, SPEC_VERSION, "VERSION after write");
    reg_expect(R_STATUS, ST_IDLE_BIT, "STATUS after write");
    reg_expect(R_DEC_RING + R_CONS, 0, "DEC_CONS after write");
    reg_expect(R_ENC_RING + R_CONS, 0, "ENC_CONS after write");
    reg_expect(R_CPL_RING + R_PROD, 0, "CPL_PROD after write");

    // write-only registers read as zero; CMD makes one flush pulse
    pulses = flush_pulses;
    reg_write(R_CMD, 32'h1);
    reg_expect(R_CMD, 0, "CMD reads zero");
    expect_eq(flush_pulses - pulses, 1, "PROFILE_FLUSH pulses");
    reg_write(R_CMD, 32'h1, 4'b0000);
    reg_write(R_CMD, 32'hFFFF_FFFE);
    expect_eq(flush_pulses - pulses, 1, "PROFILE_FLUSH without bit 0");
    reg_write(R_DEC_ABORT, 32'h77);
    reg_write(R_ENC_ABORT, 32'h77);
    reg_expect(R_DEC_ABORT, 0, "DEC_ABORT reads zero");
    reg_expect(R_ENC_ABORT, 0, "ENC_ABORT reads zero");
    expect_eq(dec_abort | enc_abort, 0, "abort of no job");

    // unmapped offsets
    foreach (unmapped[i]) begin
      reg_write(unmapped[i], 32'hFFFF_FFFF);
      reg_expect(unmapped[i], 0, $sformatf("unmapped %03h", unmapped[i]));
    end
    reg_expect(R_CTRL, 0, "CTRL after unmapped writes");
    reg_expect(R_IRQ_ENABLE, 0, "IRQ_ENABLE after unmapped writes");
    reg_expect(R_IRQ_STATUS, 0, "IRQ_STATUS after unmapped writes");

    // base and size are frozen while the ring is enabled
    reg_write(R_CTRL, CTRL_ALL);
    for (int r = 0; r < 3; r++) begin
      logic [11:0] block = (r == 0) ? R_DEC_RING : (r == 1) ? R_ENC_RING : R_CPL_RING;
      reg_write(block + R_BASE_LO, 32'hFFFF_FFFF);
      reg_write(block + R_BASE_HI, 32'hFFFF_FFFF);
      reg_write(block + R_SIZE_LOG2, 32'h5);
      reg_expect(block + R_BASE_LO, 0, "BASE_LO while enabled");
      reg_expect(block + R_BASE_HI, 0, "BASE_HI while enabled");
      reg_expect(block + R_SIZE_LOG2, 0, "SIZE_LOG2 while enabled");
    end
    reg_write(R_CPL_RING + R_CONS, 32'h7);
    reg_expect(R_CPL_RING + R_CONS, 32'h7, "CPL_CONS while enabled");
    reg_write(R_CPL_RING + R_CONS, 32'h0);
    reg_write(R_CTRL, 0);

    // address and data in either order, one at a time
    for (int order = 0; order < 3; order++) begin
      reg_write(R_IRQ_ENABLE, 32'(order + 1), 4'hF, order);
      reg_expect(R_IRQ_ENABLE, 32'(order + 1), $sformatf("write order %0d", order));
    end
    reg_write(R_IRQ_ENABLE, 0);
    reg_read(R_STATUS, value);
    scenario_end();
  endtask

  task automatic run_traffic(input int dec_log2, input int enc_log2, input int cpl_log2,
                             input int dec_jobs, input int enc_jobs, input int invalid_percent,
                             input bit lazy);
    int dec_left = dec_jobs;
    int enc_left = enc_jobs;
    setup_rings(dec_log2, enc_log2, cpl_log2);
    while (dec_left > 0 || enc_left > 0) begin
      int    ring = (enc_left == 0) ? DEC : (dec_left == 0) ? ENC : urange(0, 1);
      int    count = urange(1, 3);
      desc_t descs [$];
      if (ring == DEC && count > dec_left) count = dec_left;
      if (ring == ENC && count > enc_left) count = enc_left;
      if (count > (1 << ring_log2[ring])) count = 1 << ring_log2[ring];
      for (int i = 0; i < count; i++) descs.push_back(random_desc(ring, invalid_percent));
      submit(ring, descs, lazy);
      if (ring == DEC) dec_left -= count;
      else enc_left -= count;
      if (!lazy || urange(0, 5) == 0) consume();
    end
    drain(lazy);
  endtask

  task automatic test_ring_sizes();
    int sizes [5][3] = '{'{0, 0, 0}, '{1, 2, 1}, '{2, 1, 3}, '{3, 3, 2}, '{5, 4, 6}};
    for (int s = 0; s < 5; s++) begin
      scenario_begin($sformatf("rings of 2^%0d, 2^%0d, 2^%0d entries wrapping",
                               sizes[s][0], sizes[s][1], sizes[s][2]));
      set_traffic(urange(0, 40), urange(0, 12));
      run_traffic(sizes[s][0], sizes[s][1], sizes[s][2],
                  3 * (1 << sizes[s][0]) + 5, 3 * (1 << sizes[s][1]) + 5, 10, s[0]);
      scenario_end();
    end
  endtask

  task automatic test_cpl_full();
    logic [31:0] value;
    logic [31:0] cons;
    int          earlier;
    scenario_begin("completion ring full stall and resume");
    set_traffic(5, 4);
    setup_rings(3, 3, 2);
    for (int i = 0; i < 6; i++) submit_one(i % 2, random_desc(i % 2, 0), 1);
    repeat (600) @(posedge clk);
    reg_read(R_CPL_RING + R_PROD, value);
    reg_read(R_CPL_RING + R_CONS, cons);
    expect_eq(value[15:0] - cons[15:0], 4, "records in a full ring");
    earlier = records;
    repeat (300) @(posedge clk);
    expect_eq(records, earlier, "records while full");
    if (!(dec_done_valid || enc_done_valid)) fail("no engine stalled on the full ring");
    drain(0);
    scenario_end();
  endtask

  task automatic test_validation();
    desc_t cases [$];
    desc_t d;
    int    n_max = 1 << N_MAX_LOG2;
    int    ks [6] = '{0, 1, 63, 64, 65, 16'hFFFF};
    int    es [6] = '{9, 10, 11, 64, 65, 16'hFFFF};
    int    cs [6] = '{0, 23, 24, 25, 26, 255};
    int    ls [14] = '{0, 1, 2, 3, 4, 5, 8, 16, 24, 32, 33, 64, 128, 255};
    int    adaptive_lists [4] = '{1, 4, 16, 32};
    int    adaptive_n [5] = '{5, 7, 8, 10, 11};
    int    largest [6];
    scenario_begin("descriptor validation");

    // the largest N at L = 1 to 32 in the default and layout builds, as the specification
    // states them, against the rule that the expectations below follow
    if (N_MAX_LOG2 == 15) largest = '{32768, 4096, 4096, 4096, 2048, 1024};
    else if (N_MAX_LOG2 == 12) largest = '{4096, 2048, 1024, 512, 256, 128};
    else fail($sformatf("no list limits stated for N_MAX_LOG2 of %0d", N_MAX_LOG2));
    for (int i = 0; i < 6 && (N_MAX_LOG2 == 15 || N_MAX_LOG2 == 12); i++) begin
      for (int above = 0; above < 2; above++) begin
        status_e want;
        d = random_desc(DEC, 0);
        d.n_log2 = 8'($clog2(largest[i]) + above);
        d.k_len = 16'd20;
        d.e_len = 16'(largest[i]);
        d.crc_len = 8'd8;
        d.flags = '0;
        d.list_size = 8'(1 << i);
        want = above ? ST_INVALID : (i == 0 || LIST_EN) ? ST_OK : ST_UNSUPPORTED;
        expect_eq(spec_status(d, DEC), want, $sformatf("rule at L = %0d, N = %0d", 1 << i,
                                                        largest[i] << above));
      end
    end

    set_traffic(3, 3);
    setup_rings(4, 4, 5);
    for (int ring = 0; ring < 2; ring++) begin
      cases.delete();
      // n_log2 edges
      for (int n = 0; n <= 17; n++) begin
        d = random_desc(ring, 0);
        d.n_log2 = 8'(n);
        d.k_len = 16'd8;
        d.e_len = 16'd32;
        d.crc_len = 8'd0;
        cases.push_back(d);
      end
      d = random_desc(ring, 0);
      d.n_log2 = 8'd255;
      cases.push_back(d);
      // k, e and crc edges at N = 64
      for (int i = 0; i < 6; i++) begin
        d = random_desc(ring, 0);
        d.n_log2 = 8'd6;
        d.k_len = 16'(ks[i]);
        d.e_len = 16'd64;
        d.crc_len = 8'd0;
        cases.push_back(d);
      end
      for (int i = 0; i < 6; i++) begin
        d = random_desc(ring, 0);
        d.n_log2 = 8'd6;
        d.k_len = 16'd10;
        d.e_len = 16'(es[i]);
        d.crc_len = 8'd0;
        cases.push_back(d);
      end
      for (int i = 0; i < 6; i++) begin
        d = random_desc(ring, 0);
        d.n_log2 = 8'd7;
        d.k_len = 16'd25;
        d.e_len = 16'd100;
        d.crc_len = 8'(cs[i]);
        cases.push_back(d);
      end
      for (int c = 9; c <= 11; c++) begin
        d = random_desc(ring, 0);
        d.n_log2 = 8'd5;
        d.k_len = 16'd10;
        d.e_len = 16'd32;
        d.crc_len = 8'(c);
        cases.push_back(d);
      end
      // largest code and n_max
      d = random_desc(ring, 0);
      d.n_log2 = 8'(N_MAX_LOG2);
      d.k_len = 16'(n_max);
      d.e_len = 16'(n_max);
      d.crc_len = 8'd24;
      cases.push_back(d);
      // list sizes at every code length from 32 to 8192
      foreach (ls[i]) begin
        for (int n = 5; n <= 13; n++) begin
          d = random_desc(ring, 0);
          d.n_log2 = 8'(n);
          d.k_len = 16'd20;
          d.e_len = 16'(1 << n);
          d.crc_len = 8'd8;
          d.flags.adaptive = 1'b0;
          d.list_size = 8'(ls[i]);
          cases.push_back(d);
        end
      end
      // adaptive with and without crc, at list sizes up to 32 and around their largest N
      for (int c = 0; c < 2; c++) begin
        foreach (adaptive_lists[l]) begin
          foreach (adaptive_n[n]) begin
            d = random_desc(ring, 0);
            d.n_log2 = 8'(adaptive_n[n]);
            d.k_len = 16'd20;
            d.e_len = 16'(1 << adaptive_n[n]);
            d.crc_len = c ? 8'd16 : 8'd0;
            d.list_size = 8'(adaptive_lists[l]);
            d.flags.adaptive = 1'b1;
            cases.push_back(d);
          end
        end
      end
      // chase limits, P at 1, 2^T and 2^T + 1, and chase_p ignored with T of zero
      for (int t = 0; t <= 7; t++) begin
        for (int p = 0; p < 3; p++) begin
          d = random_desc(ring, 0);
          d.crc_len = (d.k_len > 1) ? 8'd1 : 8'd0;
          d.flags.chase_t = 3'(t);
          d.flags.chase_p = (p == 0) ? 6'd0 : (p == 1) ? 6'((1 << t) - 1) : 6'(1 << t);
          if (t == 0) d.flags.chase_p = 6'(rnd());
          cases.push_back(d);
        end
      end
      for (int t = 2; t <= 4; t++) begin
        d = random_desc(ring, 0);
        d.n_log2 = 8'd5;
        d.k_len = 16'd2;
        d.e_len = 16'd3;
        d.crc_len = 8'd1;
        d.flags.chase_t = 3'(t);
        cases.push_back(d);
      end
      d = random_desc(ring, 0);
      d.crc_len = 8'd0;
      d.flags.chase_t = 3'd2;
      cases.push_back(d);
      // every flag bit alone, and combine with an invalid field
      for (int f = 0; f < 16; f++) begin
        d = random_desc(ring, 0);
        d.flags = desc_flags_t'(16'(1 << f));
        if (f == 0) begin
          d.crc_len = (d.k_len > 1) ? 8'd1 : 8'd0;
          d.list_size = 8'd2;
          d.n_log2 = 8'd6;
          d.k_len = 16'd20;
          d.e_len = 16'd40;
        end
        cases.push_back(d);
      end
      d = random_desc(ring, 0);
      d.flags.combine = 1'b1;
      d.k_len = 16'd0;
      cases.push_back(d);
      d = random_desc(ring, 0);
      d.list_size = 8'd2;
      d.flags = desc_flags_t'(16'h0100);
      cases.push_back(d);
      // random mixes
      for (int i = 0; i < 40; i++) cases.push_back(random_desc(ring, 60));
      foreach (cases[i]) submit_one(ring, cases[i]);
    end
    drain(0);
    scenario_end();
  endtask

  task automatic test_fetch_error(input int ring, input int position, input int beat = 0);
    logic [31:0] value;
    logic [11:0] block = (ring == DEC) ? R_DEC_RING : R_ENC_RING;
    logic [31:0] halt_bit = (ring == DEC) ? ST_DEC_HALT_BIT : ST_ENC_HALT_BIT;
    logic [31:0] err_bit = (ring == DEC) ? IRQ_DEC_ERR_BIT : IRQ_ENC_ERR_BIT;
    desc_t       descs [$];
    addr_t       bad;
    ring_idx_t   bad_index;
    int          earlier;
    scenario_begin($sformatf("%s ring fetch error on descriptor %0d of a burst, beat %0d, halt and recovery",
                             ring == DEC ? "decode" : "encode", position, beat));
    set_traffic(4, 4);
    setup_rings(3, 3, 4);
    reg_write(R_IRQ_STATUS, 32'hF);
    reg_write(R_IRQ_ENABLE, err_bit);
    // the four descriptors must not reach the ring's end, so that one read carries them
    do begin
      submit_one(ring, random_desc(ring, 0));
      drain(0);
    end while ((int'(sw_prod[ring]) & 7) > 4);
    bad_index = sw_prod[ring] + ring_idx_t'(position);
    bad = ring_slot_addr(ring, bad_index, DESC_BYTES);
    rd_error_at[bad] = 1;
    rd_error_beat[bad] = beat;
    earlier = records;
    for (int i = 0; i < 4; i++) descs.push_back(random_desc(ring, 0));
    req_addr_log.delete();
    req_len_log.delete();
    submit(ring, descs);
    repeat (400) @(posedge clk);
    // the burst fails, and the halt follows a failed read of the bad entry alone
    if (req_addr_log.size() < 2) begin
      fail($sformatf("%0d descriptor reads before the halt", req_addr_log.size()));
    end else begin
      expect_eq(req_addr_log[0], ring_slot_addr(ring, bad_index - ring_idx_t'(position), DESC_BYTES),
                "address of the failing burst");
      expect_eq(req_len_log[0], 4 * DESC_BYTES, "length of the failing burst");
      expect_eq(req_addr_log[$], bad, "address of the read that halts the ring");
      expect_eq(req_len_log[$], DESC_BYTES, "length of the read that halts the ring");
    end
    reg_read(R_STATUS, value);
    expect_eq(value & halt_bit, halt_bit, "HALT after fetch error");
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & err_bit, err_bit, "ring error cause");
    if (!irq) fail("irq_o low with the error cause enabled");
    reg_read(block + R_CONS, value);
    expect_eq(value, bad_index, "consumer index stays on the failed entry");
    expect_eq(records - earlier, position, "records of the jobs earlier the failed entry");

    rd_error_at.delete(bad);
    rd_error_beat.delete(bad);
    reg_write(R_IRQ_STATUS, err_bit, 4'b1110);
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & err_bit, err_bit, "cause kept by a write without strobe 0");
    reg_write(R_IRQ_STATUS, err_bit);
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & err_bit, 0, "error cause cleared");
    reg_write(R_CTRL, CTRL_ALL & ~((ring == DEC) ? CTRL_DEC_EN : CTRL_ENC_EN));
    reg_read(R_STATUS, value);
    expect_eq(value & halt_bit, 0, "HALT cleared with the enable");
    req_addr_log.delete();
    reg_write(R_CTRL, CTRL_ALL);
    drain(0);
    if (req_addr_log.size() == 0) fail("no read after the ring was enabled again");
    else expect_eq(req_addr_log[0], bad, "the fetch resumes at the failed entry");
    reg_write(R_IRQ_ENABLE, 0);
    scenario_end();
  endtask

  task automatic test_cpl_error();
    logic [31:0] value;
    logic [31:0] prod;
    int          earlier;
    scenario_begin("completion write error, halt and recovery");
    set_traffic(3, 3);
    setup_rings(3, 3, 3);
    reg_write(R_IRQ_STATUS, 32'hF);
    cpl_fail_at = cpl_writes + 3;
    earlier = records;
    for (int i = 0; i < 6; i++) submit_one(i % 2, random_desc(i % 2, 0));
    repeat (500) @(posedge clk);
    expect_eq(records - earlier, 2, "records before the failed write");
    earlier = records;
    reg_read(R_STATUS, value);
    expect_eq(value & ST_CPL_HALT_BIT, ST_CPL_HALT_BIT, "CPL_HALT after write error");
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & IRQ_CPL_ERR_BIT, IRQ_CPL_ERR_BIT, "CPL_RING_ERR cause");
    reg_read(R_CPL_RING + R_PROD, prod);
    expect_eq(prod[15:0], exp_cpl_prod, "CPL_PROD stays");
    repeat (200) @(posedge clk);
    expect_eq(records, earlier, "no record while halted");
    reg_write(R_CTRL, CTRL_DEC_EN | CTRL_ENC_EN);
    reg_read(R_STATUS, value);
    expect_eq(value & ST_CPL_HALT_BIT, 0, "CPL_HALT cleared with CPL_EN");
    reg_write(R_CTRL, CTRL_ALL);
    drain(0);
    if (cpl_seq.size() != 0) fail("failed record never written again");
    scenario_end();
  endtask

  task automatic test_cpl_error_disabled();
    logic [31:0] value;
    int          earlier;
    int          writes;
    scenario_begin("completion write error after CPL_EN was cleared");
    set_traffic(3, 3);
    setup_rings(3, 3, 3);
    reg_write(R_IRQ_STATUS, 32'hF);
    writes = cpl_writes;
    cpl_fail_at = writes + 1;
    cpl_hold_response = 1;
    earlier = records;
    submit_one(DEC, random_desc(DEC, 0));
    while (cpl_writes == writes) @(posedge clk);
    reg_write(R_CTRL, CTRL_DEC_EN | CTRL_ENC_EN);
    cpl_halt_seen = 0;
    cpl_hold_response = 0;
    repeat (50) @(posedge clk);
    expect_eq(records, earlier, "records after the failed write");
    expect_eq(cpl_halt_seen, 0, "CPL_HALT after an error with CPL_EN clear");
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & IRQ_CPL_ERR_BIT, IRQ_CPL_ERR_BIT, "CPL_RING_ERR cause");
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value[15:0], exp_cpl_prod, "CPL_PROD stays");
    expect_eq(cpl_writes, writes + 1, "record writes while CPL_EN is clear");
    reg_write(R_CTRL, CTRL_ALL);
    drain(0);
    if (cpl_seq.size() != 0) fail("failed record never written again");
    reg_write(R_IRQ_STATUS, 32'hF);
    scenario_end();
  endtask

  task automatic test_stop_idle();
    logic [31:0] value;
    logic [31:0] cons;
    int          requests;
    scenario_begin("STOP, IDLE and reset while idle");
    set_traffic(30, 6);
    setup_rings(4, 4, 5);
    // more jobs than the prefetch queues and the engines hold, so that STOP leaves some unread
    for (int i = 0; i < 24; i++) submit_one(i % 2, random_desc(i % 2, 0));
    reg_read(R_STATUS, value);
    expect_eq(value & ST_IDLE_BIT, 0, "IDLE with jobs queued");
    reg_write(R_CTRL, CTRL_ALL | CTRL_STOP);
    requests = rd_requests + (rd_req_valid && !desc_busy);
    repeat (2000) @(posedge clk);
    consume();
    expect_eq(rd_requests, requests, "descriptor reads after STOP");
    wait_idle();
    reg_read(R_DEC_RING + R_CONS, cons);
    reg_read(R_ENC_RING + R_CONS, value);
    if (cons[15:0] == sw_prod[DEC] && value[15:0] == sw_prod[ENC]) begin
      fail("STOP came too late to leave work queued");
    end
    expect_eq(records, submitted - (int'(ring_idx_t'(sw_prod[DEC] - cons[15:0])) +
                                    int'(ring_idx_t'(sw_prod[ENC] - value[15:0]))),
              "records of every fetched job");
    reg_write(R_CTRL, CTRL_ALL);
    drain(0);
    wait_idle();

    // an outstanding burst alone keeps IDLE clear
    dma_hold_busy = 1;
    repeat (2) @(posedge clk);
    reg_read(R_STATUS, value);
    expect_eq(value & ST_IDLE_BIT, 0, "IDLE with a burst outstanding");
    dma_hold_busy = 0;
    wait_idle(100);

    // reset while idle, then an access at once
    do_reset();
    reg_expect(R_CTRL, 0, "CTRL after reset");
    reg_expect(R_DEC_RING + R_CONS, 0, "DEC_CONS after reset");
    reg_expect(R_STATUS, ST_IDLE_BIT, "STATUS after reset");
    scenario_end();
  endtask

  task automatic test_disable_during_read();
    logic [31:0] cons;
    int          requests;
    int          earlier;
    scenario_begin("enable cleared while the ring is being read");
    set_traffic(3, 3);
    setup_rings(3, 3, 4);
    rd_req_delay_max = 40;
    for (int ring = 0; ring < 2; ring++) begin
      desc_t       descs [$];
      logic [11:0] block = (ring == DEC) ? R_DEC_RING : R_ENC_RING;
      for (int i = 0; i < 4; i++) descs.push_back(random_desc(ring, 0));
      earlier = records;
      submit(ring, descs);
      while (!desc_busy) @(posedge clk);
      reg_write(R_CTRL, CTRL_ALL & ~((ring == DEC) ? CTRL_DEC_EN : CTRL_ENC_EN));
      // a request raised before the write took effect is still in progress
      requests = rd_requests + (rd_req_valid && !desc_busy);
      repeat (300) @(posedge clk);
      expect_eq(rd_requests, requests, "descriptor reads after the enable was cleared");
      reg_read(block + R_CONS, cons);
      expect_eq(records - earlier, 4 - int'(ring_idx_t'(sw_prod[ring] - cons[15:0])),
                "records of the jobs read before the enable was cleared");
      if (records == earlier) fail("the read in progress produced no job");
      reg_write(R_CTRL, CTRL_ALL);
      drain(0);
    end
    scenario_end();
  endtask

  task automatic test_index_wrap();
    logic [31:0] value;
    int          jobs = 0;
    scenario_begin("16-bit ring indices wrapping past 65,535", 1500000);
    set_traffic(0, 0);
    setup_rings(4, 4, 5);
    while (jobs < 65536 + 48) begin
      desc_t descs [$];
      int    ring = (jobs % 1024 == 0) ? ENC : DEC;
      for (int i = 0; i < 16; i++) descs.push_back(random_desc(ring, 2));
      submit(ring, descs);
      consume();
      jobs += 16;
    end
    drain(0);
    reg_read(R_DEC_RING + R_CONS, value);
    expect_eq(value, 32'(sw_prod[DEC]), "DEC_CONS after the wrap");
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value, 32'(exp_cpl_prod), "CPL_PROD after the wrap");
    scenario_end();
  endtask

  task automatic wait_engine(input int ring, input int limit = 2000);
    longint stop_at = cycle + limit;
    while (!engine_busy[ring] && cycle < stop_at) @(posedge clk);
    if (!engine_busy[ring]) fail("engine never took the job");
  endtask

  task automatic test_abort(input int ring);
    logic [11:0] reg_abort = (ring == DEC) ? R_DEC_ABORT : R_ENC_ABORT;
    logic [JOB_SLOTS-1:0] bits;
    ring_idx_t   index;
    int          earlier;
    scenario_begin($sformatf("%s abort by ring index", ring == DEC ? "decode" : "encode"));
    set_traffic(3, 3);
    setup_rings(4, 4, 5);

    // a job in flight ends ABORTED
    engine_hold[ring] = 1;
    index = sw_prod[ring];
    submit_one(ring, random_desc(ring, 0));
    wait_engine(ring);
    earlier = engine_aborted[ring];
    abort_seen[ring] = '0;
    reg_write(reg_abort, 32'(index));
    repeat (2) @(posedge clk);
    bits = abort_seen[ring];
    if ($countones(bits) != 1) fail($sformatf("abort bits %b for one aborted job", bits));
    repeat (20) @(posedge clk);
    expect_eq(engine_aborted[ring] - earlier, 1, "job aborted in flight");
    engine_hold[ring] = 0;
    drain(0);
    repeat (5) @(posedge clk);
    expect_eq((ring == DEC) ? dec_abort : enc_abort, 0, "abort bit cleared after the record");

    // after write-back began the job keeps its own status
    engine_hold[ring] = 1;
    index = sw_prod[ring];
    submit_one(ring, random_desc(ring, 0));
    wait_engine(ring);
    engine_wb_now[ring] = 1;
    repeat (4) @(posedge clk);
    earlier = engine_aborted[ring];
    abort_seen[ring] = '0;
    reg_write(reg_abort, 32'(index));
    repeat (2) @(posedge clk);
    expect_eq(abort_seen[ring], 0, "abort after write-back start");
    engine_hold[ring] = 0;
    drain(0);
    expect_eq(engine_aborted[ring] - earlier, 0, "job aborted after write-back");

    // an index that names no job in flight
    engine_hold[ring] = 1;
    index = sw_prod[ring];
    submit_one(ring, random_desc(ring, 0));
    wait_engine(ring);
    abort_seen[ring] = '0;
    reg_write(reg_abort, 32'(index + 16'd100));
    reg_write(reg_abort, 32'(index - 16'd1));
    repeat (2) @(posedge clk);
    expect_eq(abort_seen[ring], 0, "abort of an unknown index");
    engine_hold[ring] = 0;
    drain(0);

    // a prefetched job not yet started, and an INVALID job keeps its status
    engine_hold[ring] = 1;
    index = sw_prod[ring];
    begin
      desc_t descs [$];
      desc_t bad = random_desc(ring, 0);
      bad.k_len = '0;
      descs.push_back(random_desc(ring, 0));
      descs.push_back(random_desc(ring, 0));
      descs.push_back(bad);
      submit(ring, descs);
    end
    wait_engine(ring);
    repeat (100) @(posedge clk);
    earlier = engine_aborted[ring];
    abort_seen[ring] = '0;
    reg_write(reg_abort, 32'(index + 16'd1));
    reg_write(reg_abort, 32'(index + 16'd2));
    repeat (2) @(posedge clk);
    bits = (ring == DEC) ? dec_abort : enc_abort;
    expect_eq($countones(bits), 2, "abort bits of the queued jobs");
    engine_hold[ring] = 0;
    drain(0);
    expect_eq(engine_aborted[ring] - earlier, 1, "queued job aborted, INVALID job kept");

    // abort write against write-back start at every offset
    begin
      int meets = abort_wb_meets;
      for (int offset = 0; offset < 10; offset++) begin
        engine_hold[ring] = 1;
        index = sw_prod[ring];
        submit_one(ring, random_desc(ring, 0));
        wait_engine(ring);
        fork
          reg_write(reg_abort, 32'(index), 4'hF, 0);
          begin
            repeat (offset) @(posedge clk);
            engine_wb_now[ring] = 1;
          end
        join
        repeat (4) @(posedge clk);
        engine_wb_now[ring] = 0;
        engine_hold[ring] = 0;
        drain(0);
      end
      if (abort_wb_meets == meets) fail("no abort met a write-back start");
    end
    scenario_end();
  endtask

  task automatic test_interleave();
    int ties_before = ties;
    scenario_begin("decode and encode records interleaved, decode first on a tie");
    set_traffic(20, 4);
    setup_rings(3, 3, 4);
    for (int t = 0; t < 6; t++) begin
      engine_hold[DEC] = 1;
      engine_hold[ENC] = 1;
      engine_delay_max[DEC] = 0;
      engine_delay_max[ENC] = 0;
      submit_one(DEC, random_desc(DEC, 0));
      submit_one(ENC, random_desc(ENC, 0));
      wait_engine(DEC);
      wait_engine(ENC);
      engine_hold[DEC] = 0;
      engine_hold[ENC] = 0;
      drain(0);
      engine_delay_max[DEC] = 20;
      engine_delay_max[ENC] = 20;
    end
    run_traffic(3, 3, 4, 40, 40, 5, 0);
    if (ties == ties_before) fail("no decode and encode job finished in the same cycle");
    scenario_end();
  endtask

  task automatic test_first_fetch_order(input int count);
    desc_t d;
    scenario_begin($sformatf("%0d descriptors in both rings after reset: decode read first", count));
    do_reset();
    reg_write(R_CTRL, 32'h0);
    set_ring(DEC, 2, 64'h0000_0001_0000_0400);
    set_ring(ENC, 2, 64'h0000_0001_0000_0800);
    set_ring(2, 3, 64'h0000_0001_0000_0C00);
    for (int ring = DEC; ring <= ENC; ring++) begin
      for (int i = 0; i < count; i++) begin
        d = random_desc(ring, 0);
        for (int b = 0; b < DESC_BYTES; b++) begin
          mem[ring_slot_addr(ring, ring_idx_t'(i), DESC_BYTES) + addr_t'(b)] = d[8*b+:8];
        end
        exp_jobs[ring].push_back('{desc: d, index: ring_idx_t'(i), status: spec_status(d, ring)});
        submitted++;
      end
      sw_prod[ring] = ring_idx_t'(count);
    end
    reg_write(R_DEC_RING + R_PROD, 32'(count));
    reg_write(R_ENC_RING + R_PROD, 32'(count));
    req_addr_log.delete();
    reg_write(R_CTRL, CTRL_ALL);
    drain();
    if (req_addr_log.size() < 2) begin
      fail($sformatf("%0d descriptor reads", req_addr_log.size()));
    end else begin
      expect_eq(req_addr_log[0], ring_base[DEC], "first descriptor read from the decode ring");
      expect_eq(req_addr_log[1], ring_base[ENC], "second descriptor read from the encode ring");
    end
    scenario_end();
  endtask

  task automatic test_set_clear();
    int meets = set_clear_meets;
    int tries = 0;
    scenario_begin("IRQ_STATUS write-one-to-clear against a cause in the same cycle");
    set_traffic(0, 0);
    setup_rings(5, 5, 6);
    reg_write(R_IRQ_ENABLE, IRQ_CPL_BIT);
    while (set_clear_meets == meets && tries < 40) begin
      desc_t descs [$];
      for (int i = 0; i < 8; i++) descs.push_back(random_desc(tries % 2, 0));
      submit(tries % 2, descs);
      for (int i = 0; i < 12; i++) reg_write(R_IRQ_STATUS, IRQ_CPL_BIT, 4'hF, urange(0, 2));
      consume();
      tries++;
    end
    if (set_clear_meets == meets) fail("no clear met a set in the same cycle");
    drain(0);
    reg_write(R_IRQ_STATUS, 32'hF);
    reg_expect(R_IRQ_STATUS, 0, "causes cleared");
    if (irq) fail("irq_o high with no cause");
    reg_write(R_IRQ_ENABLE, 0);
    scenario_end();
  endtask

  // expected CPL bit of IRQ_STATUS
  task automatic expect_cpl(input bit want, input string what);
    logic [31:0] value;
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value[0], want, what);
  endtask

  task automatic submit_batch(input int jobs);
    desc_t descs [$];
    for (int i = 0; i < jobs; i++) descs.push_back(random_desc(i % 2, 0));
    submit(urange(0, 1), descs);
    drain(0);
  endtask

  task automatic test_coalesce();
    int count_fires = coal_count_fires;
    int timeout_fires = coal_timeout_fires;
    int clear_meets = coal_clear_meets;
    scenario_begin("completion interrupt coalescing");
    set_traffic(0, 0);
    setup_rings(5, 5, 6);
    reg_write(R_IRQ_ENABLE, IRQ_CPL_BIT);

    // count only
    reg_write(R_COAL_COUNT, 4);
    submit_batch(3);
    expect_cpl(0, "three records of four");
    if (irq) fail("irq_o high before the count");
    submit_batch(1);
    expect_cpl(1, "fourth record");
    if (!irq) fail("irq_o low after the count");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);
    submit_batch(5);
    expect_cpl(1, "count reached again");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);

    // the fifth record waits for the timeout, and lowering the count releases it at once
    reg_write(R_COAL_COUNT, 8);
    submit_batch(3);
    expect_cpl(0, "three records of eight");
    reg_write(R_COAL_COUNT, 3);
    expect_cpl(1, "count lowered to the records waiting");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);

    // timeout only, then a timeout lowered below the time already waited
    reg_write(R_COAL_COUNT, 1000);
    reg_write(R_COAL_TIMEOUT, 300);
    submit_batch(1);
    expect_cpl(0, "one record before the timeout");
    repeat (320) @(posedge clk);
    expect_cpl(1, "timeout");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);
    reg_write(R_COAL_TIMEOUT, 0);
    submit_batch(2);
    repeat (400) @(posedge clk);
    expect_cpl(0, "no timeout");
    reg_write(R_COAL_TIMEOUT, 50);
    expect_cpl(1, "timeout lowered below the time waited");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);

    // every record signalled in the end, under random settings, clears and register writes
    for (int round = 0; round < 12 || (coal_clear_meets == clear_meets && round < 60); round++) begin
      desc_t descs [$];
      for (int i = 0; i < urange(4, 10); i++) descs.push_back(random_desc(i % 2, 0));
      reg_write(R_COAL_COUNT, 32'(urange(0, 6)));
      reg_write(R_COAL_TIMEOUT, 32'(urange(1, 40)));
      submit(round % 2, descs);
      for (int i = 0; i < 20; i++) begin
        unique case (urange(0, 5))
          0: reg_write(R_COAL_COUNT, 32'(urange(0, 6)), 4'hF, urange(0, 2));
          1: reg_write(R_COAL_TIMEOUT, 32'(urange(1, 40)), 4'hF, urange(0, 2));
          default: reg_write(R_IRQ_STATUS, IRQ_CPL_BIT, 4'hF, urange(0, 2));
        endcase
        consume();
      end
      drain(0);
      repeat (60) @(posedge clk);
      if (coal_waiting != 0) fail($sformatf("%0d records left unsignalled", coal_waiting));
    end
    if (coal_count_fires == count_fires) fail("no cause set by the count");
    if (coal_timeout_fires == timeout_fires) fail("no cause set by the timeout");
    if (coal_clear_meets == clear_meets) fail("no clear met a record below the count");

    reg_write(R_COAL_COUNT, 0);
    reg_write(R_COAL_TIMEOUT, 0);
    reg_write(R_IRQ_STATUS, 32'hF);
    reg_write(R_IRQ_ENABLE, 0);
    scenario_end();
  endtask

  // descriptor reads of this ring since the logs were cleared
  function automatic int ring_reads(input int ring, output addr_t addrs [$], output int lens [$]);
    addrs.delete();
    lens.delete();
    foreach (req_addr_log[i]) begin
      addr_t offset = req_addr_log[i] - ring_base[ring];
      if (req_addr_log[i] >= ring_base[ring] && offset < addr_t'(DESC_BYTES << ring_log2[ring])) begin
        addrs.push_back(req_addr_log[i]);
        lens.push_back(req_len_log[i]);
      end
    end
    return addrs.size();
  endfunction

  task automatic expect_reads(input int ring, input ring_idx_t first [$], input int counts [$],
                              input string what);
    addr_t addrs [$];
    int    lens [$];
    if (ring_reads(ring, addrs, lens) != first.size()) begin
      fail($sformatf("%s: %0d reads, expected %0d", what, addrs.size(), first.size()));
      return;
    end
    foreach (first[i]) begin
      expect_eq(addrs[i], ring_slot_addr(ring, first[i], DESC_BYTES), $sformatf("%s: read %0d address", what, i));
      expect_eq(lens[i], counts[i] * DESC_BYTES, $sformatf("%s: read %0d length", what, i));
    end
  endtask

  task automatic submit_new(input int ring, input int count);
    desc_t descs [$];
    for (int i = 0; i < count; i++) descs.push_back(random_desc(ring, 0));
    submit(ring, descs);
  endtask

  task automatic test_fetch_bursts();
    scenario_begin("descriptor reads of up to four, ending at the ring's end");
    set_traffic(0, 2);
    setup_rings(3, 3, 5);
    for (int ring = DEC; ring <= ENC; ring++) begin
      ring_idx_t start;
      int        slot;

      // move to slot 1 of the ring of eight, one descriptor at a time
      do begin
        submit_new(ring, 1);
        drain(0);
      end while ((int'(sw_prod[ring]) & 7) != 1);

      // four published together go in one read, and one alone in a read of one
      start = sw_prod[ring];
      req_addr_log.delete();
      req_len_log.delete();
      submit_new(ring, 4);
      drain(0);
      expect_reads(ring, '{start}, '{4}, "four descriptors");
      start = sw_prod[ring];
      req_addr_log.delete();
      req_len_log.delete();
      submit_new(ring, 1);
      drain(0);
      expect_reads(ring, '{start}, '{1}, "one descriptor");

      // slots 6 and 7, then 0 to 2 after the wrap
      slot = int'(sw_prod[ring]) & 7;
      expect_eq(slot, 6, "slot before the wrap");
      start = sw_prod[ring];
      req_addr_log.delete();
      req_len_log.delete();
      submit_new(ring, 5);
      drain(0);
      expect_reads(ring, '{start, start + 16'd2}, '{2, 3}, "five descriptors across the ring's end");

      // the last slot alone, then three from slot 0
      while ((int'(sw_prod[ring]) & 7) != 7) begin
        submit_new(ring, 1);
        drain(0);
      end
      start = sw_prod[ring];
      req_addr_log.delete();
      req_len_log.delete();
      submit_new(ring, 4);
      drain(0);
      expect_reads(ring, '{start, start + 16'd1}, '{1, 3}, "four descriptors from the last slot");
    end
    scenario_end();
  endtask

  task automatic test_prod_during_fetch();
    logic [31:0] value;
    scenario_begin("producer write while a read of several descriptors is in progress");
    set_traffic(0, 2);
    setup_rings(4, 4, 5);
    for (int ring = DEC; ring <= ENC; ring++) begin
      logic [11:0] block = (ring == DEC) ? R_DEC_RING : R_ENC_RING;
      ring_idx_t   start;
      int          meets;
      while ((int'(sw_prod[ring]) & 15) > 11) begin
        submit_new(ring, 1);
        drain(0);
      end
      start = sw_prod[ring];
      req_addr_log.delete();
      req_len_log.delete();
      rd_beat_hold = 1;
      submit_new(ring, 2);
      while (!desc_busy) @(posedge clk);
      meets = prod_during_fetch;
      submit_new(ring, 3);
      repeat (4) @(posedge clk);
      if (prod_during_fetch == meets) fail("the producer write did not meet the read");
      reg_read(block + R_CONS, value);
      expect_eq(value, 32'(start), "consumer index while the read is held");
      rd_beat_hold = 0;
      drain(0);
      expect_reads(ring, '{start, start + 16'd2}, '{2, 3}, "reads around the producer write");
      reg_read(block + R_CONS, value);
      expect_eq(value, 32'(sw_prod[ring]), "consumer index after both reads");
    end
    scenario_end();
  endtask

  task automatic test_cpl_full_in_flight();
    logic [31:0] value;
    int          requests;
    int          earlier;
    ring_idx_t   prod;
    scenario_begin("completion ring filling with several record writes in flight");
    set_traffic(0, 2);
    setup_rings(4, 4, 2);
    prod = exp_cpl_prod;
    requests = cpl_requests;
    earlier = records;
    cpl_hold_response = 1;
    submit_new(DEC, 3);
    submit_new(ENC, 3);
    repeat (400) @(posedge clk);
    expect_eq(cpl_requests - requests, 4, "record writes into a ring of four");
    expect_eq(cpl_open.size(), 4, "record writes open");
    expect_eq(records, earlier, "records before any response");
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value, 32'(prod), "CPL_PROD before any response");
    if (!(dec_done_valid || enc_done_valid)) fail("no engine stalled on the full ring");
    cpl_hold_response = 0;
    repeat (200) @(posedge clk);
    expect_eq(records - earlier, 4, "records after the responses");
    expect_eq(cpl_requests - requests, 4, "record writes with the ring full");
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value, 32'(prod + 16'd4), "CPL_PROD after the responses");
    drain(0);
    expect_eq(records - earlier, 6, "records after the ring was consumed");
    scenario_end();
  endtask

  task automatic test_cpl_error_in_flight(input int failed, input bit second);
    logic [31:0] value;
    int          writes;
    int          earlier;
    int          drops;
    int          pulses;
    ring_idx_t   prod;
    scenario_begin($sformatf("record write %0d of four in flight fails%s", failed,
                             second ? ", and a later one too" : ""));
    set_traffic(0, 2);
    setup_rings(4, 4, 4);
    reg_write(R_IRQ_STATUS, 32'hF);
    writes = cpl_writes;
    cpl_fail_at = writes + 1 + failed;
    if (second) cpl_fail_set[writes + 3] = 1;
    prod = exp_cpl_prod;
    earlier = records;
    drops = cpl_drops;
    pulses = cpl_cause_pulses;
    cpl_hold_response = 1;
    submit_new(DEC, 3);
    submit_new(ENC, 3);
    while (cpl_writes - writes < 4 && cycle - scenario_start < 5000) @(posedge clk);
    expect_eq(cpl_open.size(), 4, "record writes open");
    cpl_hold_response = 0;
    repeat (300) @(posedge clk);
    expect_eq(records - earlier, failed, "records before the failed one");
    expect_eq(cpl_cause_pulses - pulses, failed, "CPL causes before the failed record");
    // every write raised before the failed response returned is answered without effect
    expect_eq(cpl_drops - drops, cpl_writes - writes - failed - 1, "responses taken without effect");
    if (failed == 0) expect_eq(cpl_writes - writes, 4, "record writes with the first one failed");
    writes = cpl_writes;
    repeat (200) @(posedge clk);
    expect_eq(cpl_writes - writes, 0, "record writes while halted");
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value, 32'(prod + 16'(failed)), "CPL_PROD stops before the failed record");
    reg_read(R_STATUS, value);
    expect_eq(value & ST_CPL_HALT_BIT, ST_CPL_HALT_BIT, "CPL_HALT");
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & IRQ_CPL_ERR_BIT, IRQ_CPL_ERR_BIT, "CPL_RING_ERR cause");
    reg_write(R_CTRL, CTRL_DEC_EN | CTRL_ENC_EN);
    reg_write(R_CTRL, CTRL_ALL);
    drain(0);
    if (cpl_seq.size() != 0) fail("records never written again");
    expect_eq(records - earlier, 6, "records after recovery");
    cpl_fail_at = -1;
    cpl_fail_set.delete();
    reg_write(R_IRQ_STATUS, 32'hF);
    scenario_end();
  endtask

  task automatic test_prefetched(input int ring);
    logic [11:0] reg_abort = (ring == DEC) ? R_DEC_ABORT : R_ENC_ABORT;
    logic [11:0] block = (ring == DEC) ? R_DEC_RING : R_ENC_RING;
    logic [31:0] value;
    ring_idx_t   start;
    ring_idx_t   target;
    int          earlier;
    bit          queued;
    scenario_begin($sformatf("%s jobs prefetched and not started: abort, STOP and a cleared enable",
                             ring == DEC ? "decode" : "encode"));
    set_traffic(3, 2);
    setup_rings(4, 4, 5);
    for (int step = 0; step < 3; step++) begin
      engine_hold[ring] = 1;
      start = sw_prod[ring];
      submit_new(ring, 7);
      wait_engine(ring);
      do reg_read(block + R_CONS, value);
      while (value[15:0] != sw_prod[ring] && cycle - scenario_start < 20000);
      expect_eq(value, 32'(sw_prod[ring]), "consumer index counts the prefetched descriptors");
      repeat (20) @(posedge clk);
      expect_eq(exp_jobs[ring].size(), 4, "jobs prefetched and not started");
      earlier = engine_aborted[ring];
      unique case (step)
        0: begin
          // the abort names a job still in the prefetch queue
          target = start + 16'd5;
          queued = 0;
          foreach (exp_jobs[ring][i]) queued |= (exp_jobs[ring][i].index == target);
          if (!queued) fail("aborted job not in the prefetch queue");
          abort_seen[ring] = '0;
          reg_write(reg_abort, 32'(target));
          repeat (2) @(posedge clk);
          expect_eq($countones(abort_seen[ring]), 1, "abort bits of a prefetched job");
          engine_hold[ring] = 0;
          drain(0);
          expect_eq(engine_aborted[ring] - earlier, 1, "prefetched job aborted");
          expect_eq(last_aborted[ring], target, "ring index of the aborted job");
        end
        1: begin
          reg_write(R_CTRL, CTRL_ALL | CTRL_STOP);
          engine_hold[ring] = 0;
          drain(0);
          wait_idle();
          reg_write(R_CTRL, CTRL_ALL);
        end
        default: begin
          reg_write(R_CTRL, CTRL_ALL & ~((ring == DEC) ? CTRL_DEC_EN : CTRL_ENC_EN));
          engine_hold[ring] = 0;
          drain(0);
          wait_idle();
          reg_write(R_CTRL, CTRL_ALL);
        end
      endcase
      expect_eq(engine_aborted[ring] - earlier, (step == 0) ? 1 : 0, "jobs aborted");
    end
    scenario_end();
  endtask

  // record addresses against ring indices
  task automatic expect_record_writes(input ring_idx_t first, input int count, input string what);
    if (cpl_addr_log.size() != count) begin
      fail($sformatf("%s: %0d record writes, expected %0d", what, cpl_addr_log.size(), count));
      return;
    end
    foreach (cpl_addr_log[i]) begin
      expect_eq(cpl_addr_log[i], ring_slot_addr(2, first + ring_idx_t'(i), 32),
                $sformatf("%s: write %0d address", what, i));
    end
  endtask

  // CPL_PROD at 10 with records 10 to 13 in flight, CPL_EN cleared, and the responses OKAY,
  // SLVERR, OKAY and OKAY; with early set, the last one fails too and CPL_EN is set again while
  // the two behind the failed record are still held
  task automatic test_cpl_error_enable_cleared(input bit early);
    logic [31:0] value;
    int          writes;
    int          earlier;
    int          drops;
    int          pulses;
    scenario_begin($sformatf("record write fails with CPL_EN cleared and four writes in flight%s",
                             early ? ", CPL_EN set again before the last responses" : ""));
    set_traffic(0, 2);
    do_reset();
    setup_rings(4, 4, 4);
    submit_new(DEC, 10);
    drain(0);
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value, 10, "CPL_PROD before the case");
    reg_write(R_IRQ_STATUS, 32'hF);

    writes = cpl_writes;
    cpl_fail_at = writes + 2;
    if (early) cpl_fail_set[writes + 4] = 1;
    earlier = records;
    drops = cpl_drops;
    pulses = cpl_cause_pulses;
    cpl_addr_log.delete();
    cpl_hold_response = 1;
    cpl_release_left = 0;
    submit_new(DEC, 2);
    submit_new(ENC, 2);
    while (cpl_writes - writes < 4 && cycle - scenario_start < 20000) @(posedge clk);
    expect_eq(cpl_open.size(), 4, "record writes open");
    expect_record_writes(16'd10, 4, "writes in flight");
    reg_write(R_CTRL, CTRL_DEC_EN | CTRL_ENC_EN);
    cpl_halt_seen = 0;
    cpl_addr_log.delete();
    if (early) begin
      cpl_release_left = 2;
      repeat (100) @(posedge clk);
      expect_eq(cpl_open.size(), 2, "responses held behind the failed record");
      reg_write(R_CTRL, CTRL_ALL);
      repeat (100) @(posedge clk);
      expect_eq(cpl_writes - writes, 6, "rewrites while two responses are held");
      expect_eq(records - earlier, 1, "records counted before the held responses");
      cpl_hold_response = 0;
    end else begin
      cpl_hold_response = 0;
      repeat (200) @(posedge clk);

      // the responses behind the failed record neither count nor raise a cause
      expect_eq(records - earlier, 1, "records counted");
      expect_eq(cpl_cause_pulses - pulses, 1, "CPL causes");
      expect_eq(cpl_drops - drops, 2, "responses taken without effect");
      expect_eq(cpl_writes - writes, 4, "record writes while CPL_EN is clear");
      expect_eq(cpl_halt_seen, 0, "CPL_HALT with CPL_EN clear");
      reg_read(R_CPL_RING + R_PROD, value);
      expect_eq(value, 11, "CPL_PROD stays on the failed record");
      reg_read(R_STATUS, value);
      expect_eq(value & ST_CPL_HALT_BIT, 0, "CPL_HALT in STATUS");
      reg_write(R_CTRL, CTRL_ALL);
    end
    reg_read(R_IRQ_STATUS, value);
    expect_eq(value & IRQ_CPL_ERR_BIT, IRQ_CPL_ERR_BIT, "CPL_RING_ERR cause");

    // the failed record and those behind it go again to the same indices
    drain(0);
    expect_eq(records - earlier, 4, "records after CPL_EN was set again");
    expect_eq(cpl_drops - drops, 2, "responses taken without effect");
    expect_eq(cpl_halt_seen, 0, "CPL_HALT with CPL_EN clear at the failure");
    if (cpl_seq.size() != 0) fail("records never written again");
    expect_record_writes(16'd11, 3, "writes after CPL_EN was set again");
    reg_read(R_CPL_RING + R_PROD, value);
    expect_eq(value, 14, "CPL_PROD after the rewrite");
    cpl_fail_at = -1;
    cpl_fail_set.delete();
    reg_write(R_IRQ_STATUS, 32'hF);
    scenario_end();
  endtask

  // STOP set while decode indices 8 to 11 are read, and the read failing at the first beat of
  // index 8 + position; IDLE stays clear until the re-read's job has written its record
  task automatic test_stop_reread_idle(input int position);
    logic [31:0] value;
    addr_t       bad;
    int          earlier;
    scenario_begin($sformatf("STOP during a read of four that fails at descriptor %0d, IDLE in every cycle",
                             position));
    set_traffic(3, 2);
    do_reset();
    setup_rings(4, 4, 5);
    submit_new(DEC, 8);
    drain(0);
    wait_idle();

    bad = ring_slot_addr(DEC, 16'd8 + ring_idx_t'(position), DESC_BYTES);
    rd_error_at[bad]   = 1;
    rd_error_beat[bad] = 0;
    rd_error_drop      = 0;
    rd_error_once      = 1;
    earlier = records;
    req_addr_log.delete();
    req_len_log.delete();
    rd_beat_hold = 1;
    submit_new(DEC, 4);
    while (!desc_busy && cycle - scenario_start < 20000) @(posedge clk);
    idle_watch_hits = 0;
    idle_watch = 1;
    reg_write(R_CTRL, CTRL_ALL | CTRL_STOP);
    rd_beat_hold = 0;
    while (records - earlier < position + 1 && cycle - scenario_start < 20000) @(posedge clk);
    idle_watch = 0;
    expect_eq(idle_watch_hits, 0, "cycles with IDLE set before the re-read's record");
    expect_eq(records - earlier, position + 1, "records of the read and the re-read");
    expect_reads(DEC, '{16'd8, 16'd8 + ring_idx_t'(position)}, '{4, 1}, "reads with STOP set");
    wait_idle();
    reg_read(R_DEC_RING + R_CONS, value);
    expect_eq(value, 9 + position, "DEC_CONS after the re-read");
    expect_reads(DEC, '{16'd8, 16'd8 + ring_idx_t'(position)}, '{4, 1}, "reads once idle");

    rd_error_drop = -1;
    rd_error_once = 0;
    reg_write(R_CTRL, CTRL_ALL);
    drain(0);
    scenario_end();
  endtask

  // ring of four at DEC_CONS 4 with DEC_PROD 8: index 6 fails while index 5 is still buffered,
  // and every slot is written again as soon as the consumer index passes it
  task automatic test_cons_refill();
    logic [31:0] value;
    addr_t       bad;
    int          earlier;
    addr_t       addrs [$];
    int          lens [$];
    scenario_begin("consumer index at queue entry, slots reused as soon as it passes them");
    set_traffic(3, 2);
    do_reset();
    setup_rings(2, 4, 5);
    submit_new(DEC, 4);
    drain(0);
    reg_read(R_DEC_RING + R_CONS, value);
    expect_eq(value, 4, "DEC_CONS before the case");

    bad = ring_slot_addr(DEC, 16'd6, DESC_BYTES);
    rd_error_at[bad]   = 1;
    rd_error_beat[bad] = 0;
    rd_error_drop      = 4;
    rd_error_once      = 1;
    earlier = records;
    req_addr_log.delete();
    req_len_log.delete();
    refill_next = 16'd8;
    refill_end  = 16'd20;
    submit_new(DEC, 4);
    refill_on = 1;
    while (sw_prod[DEC] != refill_end && cycle - scenario_start < 50000) begin
      if (sw_prod[DEC] != refill_next) begin
        sw_prod[DEC] = refill_next;
        reg_write(R_DEC_RING + R_PROD, 32'(refill_next));
      end else begin
        @(posedge clk);
      end
    end
    drain(0);
    refill_on = 0;
    expect_eq(records - earlier, 16, "records, one per descriptor");
    reg_read(R_DEC_RING + R_CONS, value);
    expect_eq(value, 20, "DEC_CONS at the end");
    void'(ring_reads(DEC, addrs, lens));
    if (addrs.size() < 2) begin
      fail($sformatf("%0d decode reads", addrs.size()));
    end else begin
      expect_eq(addrs[0], ring_slot_addr(DEC, 16'd4, DESC_BYTES), "failing read address");
      expect_eq(lens[0], 4 * DESC_BYTES, "failing read length");
      expect_eq(addrs[1], ring_slot_addr(DEC, 16'd5, DESC_BYTES), "re-read address");
      expect_eq(lens[1], DESC_BYTES, "re-read length");
    end
    rd_error_drop = -1;
    rd_error_once = 0;
    scenario_end();
  endtask

  // COALESCE_COUNT above the completion ring with no timeout: a full ring sets the cause
  task automatic test_coalesce_full();
    logic [31:0] value;
    int          earlier;
    int          full_fires = coal_full_fires;
    scenario_begin("coalescing count above the completion ring, timeout off");
    set_traffic(0, 0);
    setup_rings(5, 5, 2);
    reg_write(R_IRQ_STATUS, 32'hF);
    reg_write(R_IRQ_ENABLE, IRQ_CPL_BIT);
    reg_write(R_COAL_COUNT, 10);
    reg_write(R_COAL_TIMEOUT, 0);
    earlier = records;
    submit_new(DEC, 3);
    submit_new(ENC, 3);
    repeat (400) @(posedge clk);
    expect_eq(records - earlier, 4, "records in a ring of four");
    expect_cpl(1, "cause with the ring full");
    if (!irq) fail("irq_o low with the ring full");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);
    repeat (50) @(posedge clk);
    expect_cpl(0, "cause with the ring still full and nothing new");

    // two records of ten in a ring with room wait, and two more fill it again
    consume();
    repeat (300) @(posedge clk);
    expect_eq(records - earlier, 6, "records after the ring was consumed");
    expect_cpl(0, "two records waiting in a ring with room");
    submit_new(DEC, 2);
    repeat (300) @(posedge clk);
    expect_eq(records - earlier, 8, "records after two more jobs");
    expect_cpl(1, "cause with the ring full again");
    reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);
    consume();

    // random counts above small rings, with and without a timeout; a count of one at the end
    // signals whatever waits
    for (int round = 0; round < 8; round++) begin
      int size_log2 = urange(0, 3);
      reg_write(R_CTRL, 32'h0);
      set_ring(2, size_log2, ring_base[2]);
      reg_write(R_CTRL, CTRL_ALL);
      reg_write(R_COAL_COUNT, 32'((1 << size_log2) + urange(1, 8)));
      reg_write(R_COAL_TIMEOUT, urange(0, 1) ? 32'(urange(1, 60)) : 32'h0);
      for (int i = 0; i < urange(3, 12); i++) submit_new(i % 2, 1);
      drain(1);
      repeat (40) @(posedge clk);
      reg_write(R_COAL_COUNT, 1);
      repeat (4) @(posedge clk);
      if (coal_waiting != 0) fail($sformatf("%0d records left unsignalled", coal_waiting));
      reg_write(R_IRQ_STATUS, IRQ_CPL_BIT);
    end
    if (coal_full_fires - full_fires < 2) fail("the full ring set the cause fewer than twice");

    reg_write(R_COAL_COUNT, 0);
    reg_write(R_COAL_TIMEOUT, 0);
    reg_write(R_IRQ_STATUS, 32'hF);
    reg_write(R_IRQ_ENABLE, 0);
    scenario_end();
  endtask

  // a valid job of one frame at length 2^n_log2 with the given FRAMES byte
  function automatic desc_t frames_desc(input int ring, input int n_log2, input int frames);
    desc_t d;
    int    n = 1 << n_log2;
    d           = random_desc(ring, 0);
    d.n_log2    = 8'(n_log2);
    d.k_len     = 16'(urange(1, n));
    d.e_len     = 16'(urange(int'(d.k_len), n));
    d.crc_len   = 8'(urange(0, (int'(d.k_len) - 1 < 24) ? int'(d.k_len) - 1 : 24));
    d.list_size = 8'd1;
    d.frames    = 8'(frames);
    return d;
  endfunction

  // packed checks with PACK_EN clear and set: the frame count alone, P * N around N_MAX and
  // N around 4,096, each decode mode that excludes packing, rules combined, and junk or a single
  // frame in byte 0x0D beside random fields
  task automatic test_packed_validation();
    desc_t   cases [$];
    desc_t   d;
    int      frame_counts [17] = '{0, 1, 2, 3, 4, 7, 8, 15, 16, 30, 31, 32, 33, 64, 127, 128, 255};
    int      edge_frames [9] = '{1, 2, 3, 4, 7, 8, 15, 16, 31};
    int      mode_frames [3] = '{0, 1, 31};
    int      largest [4][2];
    int      seen [2][3];
    scenario_begin("packed job validation");

    // the frame limits the specification states, against the rule that the expectations follow
    if (N_MAX_LOG2 == 15) largest = '{'{4096, 8}, '{2048, 16}, '{1024, 32}, '{32, 32}};
    else if (N_MAX_LOG2 == 12) largest = '{'{4096, 1}, '{256, 16}, '{128, 32}, '{32, 32}};
    else fail($sformatf("no packed limits stated for N_MAX_LOG2 of %0d", N_MAX_LOG2));
    sw_pack_en = 1;
    foreach (largest[i]) begin
      for (int above = 0; above < 2; above++) begin
        status_e want;
        int      f = largest[i][1] + above;
        d = frames_desc(DEC, $clog2(largest[i][0]), f - 1);
        d.flags = '0;
        if (f == 1) want = ST_OK;
        else if (f > SPEC_FRAMES_MAX || above) want = ST_INVALID;
        else want = SPEC_PACK_DEC ? ST_OK : ST_UNSUPPORTED;
        expect_eq(spec_status(d, DEC), want, $sformatf("rule at N = %0d, F = %0d", largest[i][0], f));
      end
    end
    sw_pack_en = 0;

    set_traffic(3, 3);
    setup_rings(4, 4, 5);
    for (int pack = 0; pack < 2; pack++) begin
      set_pack_en(pack[0]);
      seen = '{default: 0};
      for (int ring = 0; ring < 2; ring++) begin
        cases.delete();

        // the frame count alone
        foreach (frame_counts[i]) cases.push_back(frames_desc(ring, 6, frame_counts[i]));

        // P * N around N_MAX, and N around 4,096
        for (int n = 5; n <= 13; n++) begin
          foreach (edge_frames[i]) begin
            if (n > int'(N_MAX_LOG2)) continue;
            cases.push_back(frames_desc(ring, n, edge_frames[i]));
          end
        end
        d = frames_desc(ring, 5, 1);
        d.n_log2 = 8'(N_MAX_LOG2 + 1);
        cases.push_back(d);

        // decode modes that a packed job may not use, each alone
        foreach (mode_frames[i]) begin
          for (int mode = 0; mode < 6; mode++) begin
            d = frames_desc(ring, 7, mode_frames[i]);
            d.k_len   = 16'd40;
            d.e_len   = 16'd100;
            d.crc_len = 8'd8;
            unique case (mode)
              0: d.list_size = 8'd2;
              1: d.list_size = 8'd4;
              2: d.list_size = 8'd32;
              3: begin
                d.list_size      = 8'd2;
                d.flags.adaptive = 1'b1;
              end
              4: d.flags.combine = 1'b1;
              default: begin
                d.flags.chase_t = 3'd2;
                d.flags.chase_p = 6'd3;
              end
            endcase
            cases.push_back(d);
          end
        end

        // rules combined
        d = frames_desc(ring, 6, 40);
        d.k_len = '0;
        cases.push_back(d);
        d = frames_desc(ring, 6, 40);
        d.list_size = 8'd2;
        cases.push_back(d);
        d = frames_desc(ring, 12, 15);
        d.list_size = 8'd8;
        d.flags.combine = 1'b1;
        cases.push_back(d);
        d = frames_desc(ring, 6, 3);
        d.list_size = 8'd3;
        cases.push_back(d);
        d = frames_desc(ring, 6, 3);
        d.flags.chase_t = 3'd7;
        cases.push_back(d);
        d = frames_desc(ring, 6, 3);
        d.flags.adaptive = 1'b1;
        d.list_size = 8'd2;
        d.crc_len = 8'd0;
        cases.push_back(d);

        // a single frame or junk in byte 0x0D beside random fields
        for (int i = 0; i < 20; i++) begin
          d = random_desc(ring, 60);
          d.frames = 8'd0;
          cases.push_back(d);
          cases.push_back(random_desc(ring, 60));
        end

        foreach (cases[i]) begin
          status_e want = spec_status(cases[i], ring);
          seen[ring][int'(want == ST_INVALID) + 2 * int'(want == ST_UNSUPPORTED)]++;
          submit_one(ring, cases[i]);
        end
      end
      drain(0);
      for (int ring = 0; ring < 2; ring++) begin
        for (int want = 0; want < 3; want++) begin
          if (seen[ring][want] == 0 && !(want == 2 && (pack == 0 || (ring == DEC && SPEC_PACK_DEC)))) begin
            fail($sformatf("PACK_EN %0d ring %0d: no job expected %s", pack, ring,
                           (want == 0) ? "OK" : (want == 1) ? "INVALID" : "UNSUPPORTED"));
          end
        end
      end
    end

    // PACK_EN returns to zero at reset
    set_pack_en(1);
    reg_expect(R_CTRL, CTRL_ALL | CTRL_PACK_EN, "CTRL with PACK_EN set");
    reg_write(R_CTRL, CTRL_PACK_EN);
    do_reset();
    reg_expect(R_CTRL, 0, "CTRL after reset");
    expect_eq(queue_cfg.pack_en, 0, "PACK_EN to the queue after reset");
    scenario_end();
  endtask

  // ---------------------------------------------------------------------------------------
  // main

  initial begin
    int unsigned seed;
    int          seeds;
    seed  = 1;
    seeds = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("seeds=%d", seeds));
    cycle     = 0;
    rst_ni    = 1'b0;
    awvalid   = 1'b0;
    awaddr    = '0;
    wvalid    = 1'b0;
    wdata     = '0;
    wstrb     = '0;
    bready    = 1'b0;
    arvalid   = 1'b0;
    araddr    = '0;
    rready    = 1'b0;
    cpl_fail_at = -1;
    rd_error_drop = -1;
    ring_log2[0] = 0;
    ring_log2[1] = 0;
    ring_log2[2] = 0;

    for (int pass = 0; pass < seeds; pass++) begin
      rng_state = (seed + pass) * 32'h9E37_79B9 | 1;
      $display("== seed %0d", seed + pass);
      set_traffic(10, 4);
      test_reset_values();
      test_access_types();
      test_ring_sizes();
      test_validation();
      test_packed_validation();
      test_cpl_full();
      test_fetch_error(DEC, 0);
      test_fetch_error(DEC, 1);
      test_fetch_error(ENC, 1);
      test_fetch_error(DEC, 2, 3);
      test_fetch_error(ENC, 3, 1);
      test_fetch_error(DEC, 1, 2);
      test_fetch_bursts();
      test_prod_during_fetch();
      test_cpl_error();
      test_cpl_error_disabled();
      test_cpl_full_in_flight();
      for (int k = 0; k < 4; k++) test_cpl_error_in_flight(k, k < 2);
      test_abort(DEC);
      test_abort(ENC);
      test_prefetched(DEC);
      test_prefetched(ENC);
      test_interleave();
      test_first_fetch_order(1);
      test_first_fetch_order(2);
      test_set_clear();
      test_coalesce();
      test_disable_during_read();
      test_stop_idle();
      test_cpl_error_enable_cleared(0);
      test_cpl_error_enable_cleared(1);
      test_stop_reread_idle(0);
      test_stop_reread_idle(2);
      test_cons_refill();
      test_coalesce_full();
      if (pass == 0 && !$test$plusargs("short")) test_index_wrap();
    end

    scenario_begin("totals");
    expect_eq(retires, records_of[DEC], "one retire per decode record");
    if (rd_multi_desc == 0) fail("no transfer fetched several descriptors");
    if (rd_four_desc == 0) fail("no transfer fetched four descriptors");
    if (rd_retries_ok == 0) fail("no descriptor lost in a failed burst was read again alone");
    if (cpl_failures == 0 || cpl_drops == 0) fail("no record response failed with writes behind it");
    if (cpl_open_peak < int'(CPL_OPEN_MAX)) fail($sformatf("at most %0d record writes open", cpl_open_peak));
    if (prod_during_fetch == 0) fail("no producer write met a descriptor read");
    if (cons_during_record == 0) fail("no CPL_CONS write met a record write");
    if (coal_full_fires == 0) fail("no cause set by a full completion ring alone");
    if (coal_full_cons_meets == 0) fail("no CPL_CONS write met a cause set by a full ring");
    scenario_end();

    $display("cycles: %0d, full-ring causes %0d, of them against a CPL_CONS write %0d", cycle,
             coal_full_fires, coal_full_cons_meets);
    $display("queue: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "queue testbench failed");
    $finish;
  end

  // whole-run watchdog, a seed takes about 30,000 cycles and the index wrap about 1,000,000
  initial begin
    int seeds;
    seeds = 1;
    void'($value$plusargs("seeds=%d", seeds));
    wait (cycle >= longint'(seeds) * 300000 + 3000000);
    $display("queue: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "queue testbench watchdog");
  end

endmodule

// random traffic from a fixed xorshift sequence, the same whichever build runs it
package macros_tb_pkg;

  localparam int unsigned FILL_CYCLES = 800;
  localparam int unsigned RUN_CYCLES  = 4000;
  localparam int unsigned MAX_WIDTH   = 512;

  typedef logic [MAX_WIDTH-1:0] wide_t;

  // state for one check and cycle, spread by the splitmix64 finalizer
  function automatic logic [63:0] start(int unsigned check, int unsigned cycle);
    logic [63:0] z;
    z = {32'(check), 32'(cycle)} + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return (z ^ (z >> 31)) | 64'd1;
  endfunction

  function automatic logic [63:0] next(ref logic [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic wide_t next_wide(ref logic [63:0] state);
    wide_t value;
    for (int i = 0; i < MAX_WIDTH / 64; i++) begin
      value[i*64 +: 64] = next(state);
    end
    return value;
  endfunction

  function automatic int unsigned below(ref logic [63:0] state, input int unsigned n);
    return int'(next(state) % 64'(n));
  endfunction

endpackage

// one 1R1W wrapper against a memory kept here; every cycle of read data goes to a trace file
module macros_check_1r1w
  import macros_tb_pkg::*;
#(
  parameter int unsigned DEPTH   = 128,
  parameter int unsigned WIDTH   = 64,
  parameter bit          OUT_REG = 1'b0,
  parameter int unsigned ID      = 0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  output logic  done_o,
  output int    errors_o
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  rd_data;

  logic [WIDTH-1:0]  ref_mem [DEPTH];
  logic [WIDTH-1:0]  ref_array;
  logic [WIDTH-1:0]  ref_out;
  logic              ref_en_q;
  logic              known;
  int unsigned       cycle;
  int                trace;

  pcp_ram_1r1w #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .OUT_REG (OUT_REG)
  ) u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_en_i   (wr_en),
    .wr_addr_i (wr_addr),
    .wr_data_i (wr_data),
    .rd_en_i   (rd_en),
    .rd_addr_i (rd_addr),
    .rd_data_o (rd_data)
  );

  // every word is written once before the first read, then reads and writes mix, often on one word
  always_comb begin
    logic [63:0] s;
    s       = start(ID, cycle);
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = WIDTH'(next_wide(s));
    if (cycle < DEPTH) begin
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(cycle);
    end else if (cycle < FILL_CYCLES + RUN_CYCLES) begin
      wr_en   = below(s, 2) == 0;
      rd_en   = below(s, 3) != 0;
      wr_addr = ADDR_W'(below(s, DEPTH));
      rd_addr = (below(s, 4) == 0) ? wr_addr : ADDR_W'(below(s, DEPTH));
    end
  end

  // expected read data, with the old word on a read of the word being written
  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      ref_mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      ref_array <= ref_mem[rd_addr];
    end
    ref_en_q <= rd_en;
    if (ref_en_q) begin
      ref_out <= ref_array;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle    <= 0;
      known    <= 1'b0;
      errors_o <= 0;
      done_o   <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (OUT_REG ? ref_en_q : rd_en) begin
        known <= 1'b1;
      end
      if (known) begin
        if (rd_data !== (OUT_REG ? ref_out : ref_array)) begin
          errors_o <= errors_o + 1;
          if (errors_o < 5) begin
            $error("%m: cycle %0d read %h expected %h", cycle, rd_data, OUT_REG ? ref_out : ref_array);
          end
        end
        $fdisplay(trace, "%h", rd_data);
      end
      done_o <= cycle >= FILL_CYCLES + RUN_CYCLES + 4;
    end
  end

  initial begin
    string prefix;
    if (!$value$plusargs("trace=%s", prefix)) begin
      prefix = "";
    end
    trace = $fopen($sformatf("%s1r1w_%0dx%0d_%0d.trace", prefix, DEPTH, WIDTH, OUT_REG), "w");
  end

endmodule

// one single-port wrapper, the same way
module macros_check_1rw
  import macros_tb_pkg::*;
#(
  parameter int unsigned DEPTH   = 256,
  parameter int unsigned WIDTH   = 256,
  parameter bit          OUT_REG = 1'b0,
  parameter int unsigned ID      = 0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  output logic  done_o,
  output int    errors_o
);

  logic              en;
  logic              wr;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0]  wr_data;
  logic [WIDTH-1:0]  rd_data;

  logic [WIDTH-1:0]  ref_mem [DEPTH];
  logic [WIDTH-1:0]  ref_array;
  logic [WIDTH-1:0]  ref_out;
  logic              ref_en_q;
  logic              known;
  int unsigned       cycle;
  int                trace;

  pcp_ram_1rw #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .OUT_REG (OUT_REG)
  ) u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (en),
    .wr_i      (wr),
    .addr_i    (addr),
    .wr_data_i (wr_data),
    .rd_data_o (rd_data)
  );

  always_comb begin
    logic [63:0] s;
    s       = start(ID, cycle);
    en      = 1'b0;
    wr      = 1'b0;
    addr    = '0;
    wr_data = WIDTH'(next_wide(s));
    if (cycle < DEPTH) begin
      en   = 1'b1;
      wr   = 1'b1;
      addr = ADDR_W'(cycle);
    end else if (cycle < FILL_CYCLES + RUN_CYCLES) begin
      en   = below(s, 4) != 0;
      wr   = below(s, 3) == 0;
      addr = ADDR_W'(below(s, DEPTH));
    end
  end

  // a write leaves the read data as it was
  always_ff @(posedge clk_i) begin
    if (en && wr) begin
      ref_mem[addr] <= wr_data;
    end
    if (en && !wr) begin
      ref_array <= ref_mem[addr];
    end
    ref_en_q <= en && !wr;
    if (ref_en_q) begin
      ref_out <= ref_array;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle    <= 0;
      known    <= 1'b0;
      errors_o <= 0;
      done_o   <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (OUT_REG ? ref_en_q : (en && !wr)) begin
        known <= 1'b1;
      end
      if (known) begin
        if (rd_data !== (OUT_REG ? ref_out : ref_array)) begin
          errors_o <= errors_o + 1;
          if (errors_o < 5) begin
            $error("%m: cycle %0d read %h expected %h", cycle, rd_data, OUT_REG ? ref_out : ref_array);
          end
        end
        $fdisplay(trace, "%h", rd_data);
      end
      done_o <= cycle >= FILL_CYCLES + RUN_CYCLES + 4;
    end
  end

  initial begin
    string prefix;
    if (!$value$plusargs("trace=%s", prefix)) begin
      prefix = "";
    end
    trace = $fopen($sformatf("%s1rw_%0dx%0d_%0d.trace", prefix, DEPTH, WIDTH, OUT_REG), "w");
  end

endmodule

// the register file model alone, with random write masks the wrapper never drives
module macros_check_regfile
  import macros_tb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o
);

  logic        ren;
  logic [6:0]  raddr;
  logic [63:0] rdata;
  logic        wen;
  logic [6:0]  waddr;
  logic [63:0] wdata;
  logic [63:0] wmask;

  logic [63:0] ref_mem [128];
  logic [63:0] ref_data;
  logic        known;
  int unsigned cycle;

  fakeregfile_128x64 u_dut (
    .rclk      (clk_i),
    .ren_in    (ren),
    .raddr_in  (raddr),
    .rdata_out (rdata),
    .wclk      (clk_i),
    .wen_in    (wen),
    .waddr_in  (waddr),
    .wdata_in  (wdata),
    .wmask_in  (wmask)
  );

  always_comb begin
    logic [63:0] s;
    s     = start(1000, cycle);
    wdata = next(s);
    wmask = next(s) & next(s);
    waddr = 7'(below(s, 128));
    raddr = (below(s, 4) == 0) ? waddr : 7'(below(s, 128));
    wen   = 1'b1;
    ren   = 1'b0;
    if (cycle < 128) begin
      waddr = 7'(cycle);
      wmask = '1;
    end else begin
      wen = below(s, 2) == 0;
      ren = below(s, 3) != 0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wen) begin
      for (int b = 0; b < 64; b++) begin
        if (wmask[b]) begin
          ref_mem[waddr][b] <= wdata[b];
        end
      end
    end
    if (ren) begin
      ref_data <= ref_mem[raddr];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle    <= 0;
      known    <= 1'b0;
      errors_o <= 0;
      done_o   <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      known <= known || ren;
      if (known && rdata !== ref_data) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5) begin
          $error("%m: cycle %0d read %h expected %h", cycle, rdata, ref_data);
        end
      end
      done_o <= cycle >= FILL_CYCLES + RUN_CYCLES;
    end
  end

endmodule

module tb;

  import macros_tb_pkg::*;

  localparam int unsigned CHECKS_1R1W = 9;
  localparam int unsigned CHECKS_1RW  = 7;
  localparam int unsigned WATCHDOG    = 2 * (FILL_CYCLES + RUN_CYCLES);

  // depth, width and output register of every wrapper; most do not fill their macros
  localparam int unsigned DEPTH_1R1W [CHECKS_1R1W] = '{128, 256, 512, 200, 96, 330, 65, 16, 130};
  localparam int unsigned WIDTH_1R1W [CHECKS_1R1W] = '{64, 64, 64, 100, 70, 40, 64, 64, 129};
  localparam bit          REG_1R1W [CHECKS_1R1W]   = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
  localparam int unsigned DEPTH_1RW [CHECKS_1RW]   = '{256, 512, 300, 64, 700, 20, 257};
  localparam int unsigned WIDTH_1RW [CHECKS_1RW]   = '{256, 256, 300, 100, 40, 64, 257};
  localparam bit          REG_1RW [CHECKS_1RW]     = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0};

`ifdef PCP_MACROS
  localparam int unsigned CHECKS = CHECKS_1R1W + CHECKS_1RW + 1;
  localparam string       BUILD  = "macros";
`else
  localparam int unsigned CHECKS = CHECKS_1R1W + CHECKS_1RW;
  localparam string       BUILD  = "flops";
`endif

  logic              clk;
  logic              rst_n;
  logic [CHECKS-1:0] done;
  int                errors [CHECKS];

  for (genvar i = 0; i < CHECKS_1R1W; i++) begin : g_1r1w
    macros_check_1r1w #(
      .DEPTH   (DEPTH_1R1W[i]),
      .WIDTH   (WIDTH_1R1W[i]),
      .OUT_REG (REG_1R1W[i]),
      .ID      (i)
    ) u_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[i]),
      .errors_o (errors[i])
    );
  end

  for (genvar i = 0; i < CHECKS_1RW; i++) begin : g_1rw
    macros_check_1rw #(
      .DEPTH   (DEPTH_1RW[i]),
      .WIDTH   (WIDTH_1RW[i]),
      .OUT_REG (REG_1RW[i]),
      .ID      (CHECKS_1R1W + i)
    ) u_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[CHECKS_1R1W+i]),
      .errors_o (errors[CHECKS_1R1W+i])
    );
  end

`ifdef PCP_MACROS
  macros_check_regfile u_regfile (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .done_o   (done[CHECKS-1]),
    .errors_o (errors[CHECKS-1])
  );
`endif

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int passed;
    int failed;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG) @(posedge clk);
        $error("watchdog: not every check finished");
      end
    join_any
    passed = 0;
    failed = 0;
    for (int i = 0; i < CHECKS; i++) begin
      if (done[i] && errors[i] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%s build: %0d passed, %0d failed", BUILD, passed, failed);
    $finish;
  end

endmodule

`include "pcp_assert.svh"

module pcp_ram_1r1w #(
  parameter int unsigned DEPTH   = 256,
  parameter int unsigned WIDTH   = 64,
  parameter bit          OUT_REG = 1'b1,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o
);

  logic [WIDTH-1:0] array_data;

`ifdef PCP_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
    logic [COLS*MACRO_WIDTH-1:0] wr_data_wide;
    logic [ROW_W-1:0] rd_row_q;

    assign wr_data_wide = (COLS * MACRO_WIDTH)'(wr_data_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr;
      logic row_rd;

      if (ROWS > 1) begin : g_sel
        assign row_wr = wr_en_i && (wr_addr_i[ADDR_W-1:7] == (ADDR_W-7)'(row));
        assign row_rd = rd_en_i && (rd_addr_i[ADDR_W-1:7] == (ADDR_W-7)'(row));
      end else begin : g_one
        assign row_wr = wr_en_i;
        assign row_rd = rd_en_i;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
`ifdef PCP_MACROS
        fakeregfile_128x64 u_macro (
          .wclk      (clk_i),
          .wen_in    (row_wr),
          .waddr_in  (7'(wr_addr_i)),
          .wdata_in  (wr_data_wide[col*MACRO_WIDTH +: MACRO_WIDTH]),
          .wmask_in  ({MACRO_WIDTH{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (row_rd),
          .raddr_in  (7'(rd_addr_i)),
          .rdata_out (row_data[row][col*MACRO_WIDTH +: MACRO_WIDTH])
        );
`endif
      end
    end

    if (ROWS > 1) begin : g_row_q
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en_i) begin
          rd_row_q <= ROW_W'(rd_addr_i >> 7);
        end
      end
    end else begin : g_row_zero
      assign rd_row_q = '0;
    end

    assign array_data = WIDTH'(row_data[rd_row_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rd_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_q <= mem_q[rd_addr_i];
      end
    end

    assign array_data = rd_q;
  end

  if (OUT_REG) begin : g_out_reg
    logic             rd_en_q;
    logic [WIDTH-1:0] out_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_en_q <= 1'b0;
      end else begin
        rd_en_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_q) begin
        out_q <= array_data;
      end
    end

    assign rd_data_o = out_q;
  end else begin : g_no_out_reg
    assign rd_data_o = array_data;
  end

  `PCP_ASSERT(wr_addr_range_a, !wr_en_i || (32'(wr_addr_i) < DEPTH), clk_i, rst_ni)
  `PCP_ASSERT(rd_addr_range_a, !rd_en_i || (32'(rd_addr_i) < DEPTH), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(wr_en_known_a, wr_en_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(rd_en_known_a, rd_en_i, clk_i, rst_ni)

endmodule

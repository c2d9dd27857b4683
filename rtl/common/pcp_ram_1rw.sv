`include "pcp_assert.svh"

module pcp_ram_1rw #(
  parameter int unsigned DEPTH   = 256,
  parameter int unsigned WIDTH   = 64,
  parameter bit          OUT_REG = 1'b1,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              en_i,
  input  logic              wr_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  output logic [WIDTH-1:0]  rd_data_o
);

  logic             rd_en;
  logic [WIDTH-1:0] array_data;

  assign rd_en = en_i && !wr_i;

`ifdef PCP_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
    logic [COLS*MACRO_WIDTH-1:0] wr_data_wide;
    logic [ROW_W-1:0] rd_row_q;

    assign wr_data_wide = (COLS * MACRO_WIDTH)'(wr_data_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      if (ROWS > 1) begin : g_sel
        assign row_en = en_i && (addr_i[ADDR_W-1:8] == (ADDR_W - 8)'(row));
      end else begin : g_one
        assign row_en = en_i;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
`ifdef PCP_MACROS
        fakeram7_256x256 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en),
          .we_in   (wr_i),
          .addr_in (8'(addr_i)),
          .wd_in   (wr_data_wide[col*MACRO_WIDTH +: MACRO_WIDTH]),
          .rd_out  (row_data[row][col*MACRO_WIDTH +: MACRO_WIDTH])
        );
`endif
      end
    end

    if (ROWS > 1) begin : g_row_q
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en) begin
          rd_row_q <= ROW_W'(addr_i >> 8);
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
      if (en_i && wr_i) begin
        mem_q[addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rd_q <= mem_q[addr_i];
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
        rd_en_q <= rd_en;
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

  `PCP_ASSERT(addr_range_a, !en_i || (32'(addr_i) < DEPTH), clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(en_known_a, en_i, clk_i, rst_ni)

endmodule

`include "pcp_assert.svh"

module pcp_sel_line
  import pcp_pkg::*;
#(
  localparam int unsigned LINE_ADDR_W = N_MAX_LOG2 - $clog2(AXI_DATA_W)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // a new job or pass starts at line 0
  input  logic                   clear_i,

  // result words, and the write of a partial last line
  input  logic                   in_valid_i,
  input  logic [LANES-1:0]       in_word_i,
  input  logic                   flush_i,
  output logic                   wr_en_o,

  // read port for the write-back
  input  logic                   rd_en_i,
  input  logic [LINE_ADDR_W-1:0] rd_addr_i,
  output beat_t                  rd_data_o
);

  localparam int unsigned LINE_WORDS = AXI_DATA_W / LANES;
  localparam int unsigned LW_W = (LINE_WORDS > 1) ? $clog2(LINE_WORDS) : 1;
  localparam int unsigned LINES = 1 << LINE_ADDR_W;

  logic [LINE_WORDS-1:0][LANES-1:0] line_q;
  logic [LINE_WORDS-1:0][LANES-1:0] line_next;
  logic [LW_W-1:0]                  lw_q;
  logic [LINE_ADDR_W-1:0]           line_idx_q;
  logic                             line_full;
  logic                             line_flush;
  logic                             wr_en_q;
  logic [LINE_ADDR_W-1:0]           wr_addr_q;
  beat_t                            wr_data_q;

  assign line_full  = (32'(lw_q) == LINE_WORDS - 1);
  assign line_flush = flush_i && (lw_q != '0);
  assign wr_en_o    = wr_en_q;

  always_comb begin
    line_next = line_q;
    line_next[lw_q] = in_word_i;
  end

  // line assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_q       <= '0;
      line_idx_q <= '0;
      wr_en_q    <= 1'b0;
    end else if (clear_i) begin
      lw_q       <= '0;
      line_idx_q <= '0;
      wr_en_q    <= 1'b0;
    end else begin
      wr_en_q <= (in_valid_i && line_full) || line_flush;
      if (in_valid_i) begin
        lw_q <= line_full ? '0 : lw_q + 1'b1;
        if (line_full) begin
          line_idx_q <= line_idx_q + 1'b1;
        end
      end else if (line_flush) begin
        lw_q       <= '0;
        line_idx_q <= line_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i || (in_valid_i && line_full) || line_flush) begin
      line_q <= '0;
    end else if (in_valid_i) begin
      line_q <= line_next;
    end
    if (in_valid_i && line_full) begin
      wr_addr_q <= line_idx_q;
      wr_data_q <= line_next;
    end else if (line_flush) begin
      wr_addr_q <= line_idx_q;
      wr_data_q <= line_q;
    end
  end

  // result buffer
  pcp_ram_1r1w #(
    .DEPTH   (LINES),
    .WIDTH   (AXI_DATA_W),
    .OUT_REG (1'b1)
  ) u_result_ram (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_en_i   (wr_en_q),
    .wr_addr_i (wr_addr_q),
    .wr_data_i (wr_data_q),
    .rd_en_i   (rd_en_i),
    .rd_addr_i (rd_addr_i),
    .rd_data_o (rd_data_o)
  );

  `PCP_ASSERT(line_in_range_a, !wr_en_q || 32'(wr_addr_q) < LINES, clk_i, rst_ni)

endmodule

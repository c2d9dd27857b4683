`include "pcp_assert.svh"

module pcp_sel_line
  import pcp_pkg::*;
#(
  localparam int unsigned LINE_ADDR_W = N_MAX_LOG2 - $clog2(AXI_DATA_W),
  localparam int unsigned WORD_BYTES_W = $clog2(LANES / 8 + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // a new job or pass starts at line 0
  input  logic                   clear_i,

  // result words of in_bytes_i bytes each, placed from the next free byte, and the write of a
  // partial last line
  input  logic                    in_valid_i,
  input  logic [LANES-1:0]        in_word_i,
  input  logic [WORD_BYTES_W-1:0] in_bytes_i,
  input  logic                   flush_i,
  output logic                   wr_en_o,

  // read port for the write-back
  input  logic                   rd_en_i,
  input  logic [LINE_ADDR_W-1:0] rd_addr_i,
  output beat_t                  rd_data_o
);

  localparam int unsigned LINE_BYTES = AXI_DATA_W / 8;
  localparam int unsigned FILL_W = $clog2(LINE_BYTES);
  localparam int unsigned SPAN_W = AXI_DATA_W + LANES;
  localparam int unsigned LINES = 1 << LINE_ADDR_W;

  beat_t                  line_q;
  logic [FILL_W-1:0]      fill_q;
  logic [SPAN_W-1:0]      span;
  logic [FILL_W:0]        fill_next;
  logic [LINE_ADDR_W-1:0] line_idx_q;
  logic                   line_full;
  logic                   line_flush;
  logic                   wr_en_q;
  logic [LINE_ADDR_W-1:0] wr_addr_q;
  beat_t                  wr_data_q;

  assign span       = SPAN_W'(line_q) | (SPAN_W'(in_word_i) << {fill_q, 3'b000});
  assign fill_next  = (FILL_W + 1)'(fill_q) + (FILL_W + 1)'(in_bytes_i);
  assign line_full  = fill_next[FILL_W];
  assign line_flush = flush_i && (fill_q != '0);
  assign wr_en_o    = wr_en_q;

  // line assembly
  // the open line is reset with its fill, because a reset in the middle of a line would leave
  // stale bytes above a fill of zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q     <= '0;
      line_idx_q <= '0;
      wr_en_q    <= 1'b0;
      line_q     <= '0;
    end else if (clear_i) begin
      fill_q     <= '0;
      line_idx_q <= '0;
      wr_en_q    <= 1'b0;
      line_q     <= '0;
    end else begin
      wr_en_q <= (in_valid_i && line_full) || line_flush;
      if (in_valid_i) begin
        fill_q <= FILL_W'(fill_next);
        if (line_full) begin
          line_idx_q <= line_idx_q + 1'b1;
          line_q     <= beat_t'(span >> AXI_DATA_W);
        end else begin
          line_q <= beat_t'(span);
        end
      end else if (line_flush) begin
        fill_q     <= '0;
        line_idx_q <= line_idx_q + 1'b1;
        line_q     <= '0;
      end
    end
  end

  // the bytes past a full line start the next one
  always_ff @(posedge clk_i) begin
    if (in_valid_i && line_full) begin
      wr_addr_q <= line_idx_q;
      wr_data_q <= beat_t'(span);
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
  `PCP_ASSERT(bytes_range_a, !in_valid_i || 32'(in_bytes_i) <= LANES / 8, clk_i, rst_ni)
  `PCP_ASSERT(word_within_bytes_a,
              !in_valid_i || (SPAN_W'(in_word_i) >> {in_bytes_i, 3'b000}) == '0, clk_i, rst_ni)
  `PCP_ASSERT(flush_without_word_a, !(flush_i && in_valid_i), clk_i, rst_ni)
  `PCP_ASSERT(line_clean_a, (SPAN_W'(line_q) >> {fill_q, 3'b000}) == '0, clk_i, rst_ni)
  `PCP_COVER(word_across_lines_c, in_valid_i && line_full && fill_next[FILL_W-1:0] != '0, clk_i,
             rst_ni)

endmodule

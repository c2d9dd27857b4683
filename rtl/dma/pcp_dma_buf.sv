`include "pcp_assert.svh"

module pcp_dma_buf
  import pcp_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 129,
  localparam int unsigned PTR_W = $clog2(DEPTH),
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);

  logic [PTR_W-1:0]      wr_ptr_q;
  logic [PTR_W-1:0]      rd_ptr_q;
  logic [CNT_W-1:0]      stored_q;
  logic [RAM_RD_LAT-1:0] pipe_q;
  logic [SKID_CNT_W-1:0] skid_count;
  logic [SKID_CNT_W-1:0] skid_claimed;
  logic                  push;
  logic                  read;
  logic                  skid_ready;
  logic [WIDTH-1:0]      ram_data;

  assign in_ready_o = (stored_q != CNT_W'(DEPTH));
  assign push       = in_valid_i && in_ready_o;

  // read ahead while the skid buffer has room for every read in flight
  always_comb begin
    skid_claimed = skid_count;
    for (int i = 0; i < int'(RAM_RD_LAT); i++) begin
      skid_claimed = skid_claimed + SKID_CNT_W'(pipe_q[i]);
    end
  end

  assign read = (stored_q != '0) && (skid_claimed < SKID_CNT_W'(SKID_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      pipe_q   <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CNT_W'(push) - CNT_W'(read);
      pipe_q   <= {pipe_q[RAM_RD_LAT-2:0], read};
    end
  end

  pcp_ram_1r1w #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .OUT_REG (1'b1)
  ) u_ram (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_en_i   (push),
    .wr_addr_i (wr_ptr_q),
    .wr_data_i (in_data_i),
    .rd_en_i   (read),
    .rd_addr_i (rd_ptr_q),
    .rd_data_o (ram_data)
  );

  pcp_fifo #(
    .data_t (logic [WIDTH-1:0]),
    .DEPTH  (SKID_DEPTH)
  ) u_skid (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (pipe_q[RAM_RD_LAT-1]),
    .in_ready_o  (skid_ready),
    .in_data_i   (ram_data),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data_o),
    .count_o     (skid_count)
  );

  `PCP_ASSERT(depth_pow2_a, DEPTH == (1 << PTR_W), clk_i, rst_ni)
  `PCP_ASSERT(stored_range_a, stored_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `PCP_ASSERT(skid_room_a, !pipe_q[RAM_RD_LAT-1] || skid_ready, clk_i, rst_ni)
  `PCP_ASSERT(no_overflow_a, !in_valid_i || in_ready_o, clk_i, rst_ni)

endmodule

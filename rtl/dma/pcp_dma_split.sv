`include "pcp_assert.svh"

module pcp_dma_split
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  logic   clear_i,

  input  logic   piece_valid_i,
  output logic   piece_ready_o,
  input  piece_t piece_i,

  output logic   burst_valid_o,
  input  logic   burst_ready_i,
  output burst_t burst_o,

  output logic   idle_o
);

  localparam int unsigned SPAN_W = $clog2(MAX_BURST_BYTES) + 1;
  localparam int unsigned LOW_W = SPAN_W - 1;

  logic      cur_valid_q;
  addr_t     cur_addr_q;
  xfer_len_t cur_remain_q;
  logic      cur_last_q;
  logic      burst_valid_q;
  burst_t    burst_q;

  logic              generate_burst;
  logic [SPAN_W-1:0] room;
  logic              fits;
  logic [SPAN_W-1:0] take;
  logic [SPAN_W-1:0] end_byte;
  addr_t             next_block;

  assign piece_ready_o  = !cur_valid_q && !clear_i;
  assign generate_burst = cur_valid_q && (!burst_valid_q || burst_ready_i) && !clear_i;

  // bursts end at the next 256-byte boundary, so none crosses 4 KB
  assign room     = SPAN_W'(MAX_BURST_BYTES) - SPAN_W'(cur_addr_q[LOW_W-1:0]);
  assign fits     = (cur_remain_q <= XFER_LEN_W'(room));
  assign take     = fits ? SPAN_W'(cur_remain_q) : room;
  assign end_byte = SPAN_W'(cur_addr_q[LOW_W-1:0]) + take - 1'b1;

  // a piece that continues goes on at the next 256-byte block
  assign next_block = {cur_addr_q[AXI_ADDR_W-1:LOW_W] + 1'b1, LOW_W'(0)};

  assign burst_valid_o = burst_valid_q;
  assign burst_o       = burst_q;
  assign idle_o        = !cur_valid_q && !burst_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_addr_q    <= '0;
      cur_remain_q  <= '0;
      cur_last_q    <= 1'b0;
      burst_valid_q <= 1'b0;
      burst_q       <= '0;
    end else if (clear_i) begin
      cur_valid_q   <= 1'b0;
      burst_valid_q <= 1'b0;
    end else begin
      if (piece_valid_i && piece_ready_o) begin
        cur_valid_q  <= 1'b1;
        cur_addr_q   <= piece_i.addr;
        cur_remain_q <= piece_i.len;
        cur_last_q   <= piece_i.last;
      end else if (generate_burst) begin
        cur_valid_q  <= !fits;
        cur_addr_q   <= next_block;
        cur_remain_q <= cur_remain_q - XFER_LEN_W'(room);
      end

      if (generate_burst) begin
        burst_valid_q           <= 1'b1;
        burst_q.addr            <= {cur_addr_q[AXI_ADDR_W-1:BEAT_OFF_W], BEAT_OFF_W'(0)};
        burst_q.shape.len       <= end_byte[LOW_W-1:BEAT_OFF_W] -
                                   cur_addr_q[LOW_W-1:BEAT_OFF_W];
        burst_q.shape.first_off <= cur_addr_q[BEAT_OFF_W-1:0];
        burst_q.shape.last_off  <= end_byte[BEAT_OFF_W-1:0];
        burst_q.shape.last      <= cur_last_q && fits;
      end else if (burst_ready_i) begin
        burst_valid_q <= 1'b0;
      end
    end
  end

  `PCP_ASSERT(piece_len_a, (piece_valid_i && piece_ready_o) |-> (piece_i.len != '0), clk_i, rst_ni)
  `PCP_ASSERT(remain_a, cur_valid_q |-> (cur_remain_q != '0), clk_i, rst_ni)
  `PCP_ASSERT(end_in_block_a, generate_burst |-> !end_byte[SPAN_W-1], clk_i, rst_ni)
  `PCP_ASSERT(ready_valid_a, burst_ready_i |-> burst_valid_q, clk_i, rst_ni)
  `PCP_ASSERT(
    burst_hold_a, (burst_valid_q && !burst_ready_i && !clear_i) |=> (burst_valid_q && $stable
                  (burst_q)), clk_i, rst_ni)

endmodule

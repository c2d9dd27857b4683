`include "pcp_assert.svh"

module pcp_dec_fetch
  import pcp_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // job control
  input  logic                       start_i,
  input  logic [PROF_SLOTS-1:0][1:0] order_i,
  input  logic                       run_i,
  input  logic                       idle_i,

  // head record, used up when the step that ends it is issued
  output logic                       valid_o,
  output rec_e                       head_o,
  input  logic                       pop_i,
  output logic                       busy_o,

  // schedule records
  output logic                       rec_rd_en_o,
  output logic [REC_ADDR_W-1:0]      rec_rd_addr_o,
  input  logic [REC_WORD_W-1:0]      rec_rd_data_i
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WORDS = PROF_SLOTS * SLOT_REC_WORDS;
  localparam int unsigned WORD_CNT_W = $clog2(WORDS + 1);
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_REC_WORDS);
  localparam int unsigned INDEX_W = $clog2(REC_PER_WORD);

  logic [PROF_SLOTS-1:0][1:0] order_q;
  logic [WORD_CNT_W-1:0]      word_q;
  logic [RAM_RD_LAT-1:0]      pipe_q;
  logic [INDEX_W-1:0]         index_q;
  logic [1:0]                 in_flight;
  logic                       fetch;
  logic                       arrive;
  logic                       fifo_ready;
  logic                       fifo_pop;
  logic [REC_WORD_W-1:0]      fifo_data;
  logic [COUNT_W-1:0]         fifo_count;

  // reads in flight count against the room left in the queue
  assign in_flight = 2'(pipe_q[0]) + 2'(pipe_q[RAM_RD_LAT-1]);
  assign fetch     = run_i && (word_q != WORD_CNT_W'(WORDS))
                     && (32'(fifo_count) + 32'(in_flight) < FIFO_DEPTH);
  assign arrive    = pipe_q[RAM_RD_LAT-1] && !idle_i;
  assign busy_o    = (in_flight != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      word_q  <= '0;
      pipe_q  <= '0;
    end else begin
      pipe_q <= {pipe_q[RAM_RD_LAT-2:0], fetch};
      if (start_i) begin
        order_q <= order_i;
      end
      if (idle_i) begin
        word_q <= '0;
      end else if (fetch) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  assign rec_rd_en_o   = fetch;
  assign rec_rd_addr_o = {order_q[word_q[SLOT_WORD_W +: 2]], word_q[SLOT_WORD_W-1:0]};

  // record words, sixteen records each
  assign fifo_pop = pop_i && (index_q == INDEX_W'(REC_PER_WORD - 1));

  pcp_fifo #(
    .data_t (logic [REC_WORD_W-1:0]),
    .DEPTH  (FIFO_DEPTH)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (idle_i),
    .in_valid_i  (arrive),
    .in_ready_o  (fifo_ready),
    .in_data_i   (rec_rd_data_i),
    .out_valid_o (valid_o),
    .out_ready_i (fifo_pop),
    .out_data_o  (fifo_data),
    .count_o     (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (idle_i) begin
      index_q <= '0;
    end else if (pop_i) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign head_o = rec_e'(fifo_data[index_q*REC_W+:REC_W]);

  `PCP_ASSERT(fifo_room_a, !arrive || fifo_ready, clk_i, rst_ni)
  `PCP_ASSERT(pop_of_valid_a, !pop_i || valid_o, clk_i, rst_ni)
  `PCP_ASSERT(start_idle_a, !start_i || idle_i, clk_i, rst_ni)
  `PCP_ASSERT(no_fetch_when_idle_a, !(fetch && idle_i), clk_i, rst_ni)

endmodule

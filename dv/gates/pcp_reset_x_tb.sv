`timescale 1ns / 1ps

module pcp_reset_x_tb;
  import pcp_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  logic                   clk_i = 1'b0;
  logic                   rst_ni = 1'b0;
  logic                   s_axil_awready_o;
  logic                   s_axil_wready_o;
  logic                   s_axil_bvalid_o;
  logic [1:0]             s_axil_bresp_o;
  logic                   s_axil_arready_o;
  logic                   s_axil_rvalid_o;
  logic [AXIL_DATA_W-1:0] s_axil_rdata_o;
  logic [1:0]             s_axil_rresp_o;
  logic [AXI_ID_W-1:0]    m_axi_arid_o;
  addr_t                  m_axi_araddr_o;
  logic [7:0]             m_axi_arlen_o;
  logic [2:0]             m_axi_arsize_o;
  logic [1:0]             m_axi_arburst_o;
  logic [3:0]             m_axi_arcache_o;
  logic [2:0]             m_axi_arprot_o;
  logic                   m_axi_arvalid_o;
  logic                   m_axi_rready_o;
  logic [AXI_ID_W-1:0]    m_axi_awid_o;
  addr_t                  m_axi_awaddr_o;
  logic [7:0]             m_axi_awlen_o;
  logic [2:0]             m_axi_awsize_o;
  logic [1:0]             m_axi_awburst_o;
  logic [3:0]             m_axi_awcache_o;
  logic [2:0]             m_axi_awprot_o;
  logic                   m_axi_awvalid_o;
  beat_t                  m_axi_wdata_o;
  logic [AXI_STRB_W-1:0]  m_axi_wstrb_o;
  logic                   m_axi_wlast_o;
  logic                   m_axi_wvalid_o;
  logic                   m_axi_bready_o;
  logic                   irq_o;

  always #1.5 clk_i = ~clk_i;

  // every input is idle and known, so an unknown output can only come from the netlist's state
  pcp_top dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awvalid_i(1'b0),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i ('0),
    .s_axil_awprot_i ('0),
    .s_axil_wvalid_i (1'b0),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  ('0),
    .s_axil_wstrb_i  ('0),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (1'b1),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(1'b0),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i ('0),
    .s_axil_arprot_i ('0),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (1'b1),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (1'b1),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   ('0),
    .m_axi_rresp_i   ('0),
    .m_axi_rlast_i   (1'b0),
    .m_axi_rvalid_i  (1'b0),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (1'b1),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (1'b1),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   ('0),
    .m_axi_bvalid_i  (1'b0),
    .m_axi_bready_o  (m_axi_bready_o),
    .irq_o           (irq_o)
  );

  // handshake and interrupt outputs
  logic [10:0] control;
  assign control = {
    s_axil_awready_o,
    s_axil_wready_o,
    s_axil_bvalid_o,
    s_axil_arready_o,
    s_axil_rvalid_o,
    m_axi_arvalid_o,
    m_axi_rready_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    irq_o
  };

  int unsigned passed = 0;
  int unsigned failed = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk_i);
    rst_ni <= 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk_i);
      if ($isunknown(control)) begin
        failed++;
        $error("control outputs %b at %0t", control, $time);
      end else begin
        passed++;
      end
    end

    $display("reset-x: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

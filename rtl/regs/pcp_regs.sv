`include "pcp_assert.svh"

module pcp_regs
  import pcp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // axi4-lite slave
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  output logic [1:0]             s_axil_bresp_o,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,

  // queue
  output queue_cfg_t             cfg_o,
  input  queue_status_t          status_i,
  output logic                   profile_flush_o,
  output abort_req_t             dec_abort_o,
  output abort_req_t             enc_abort_o,

  // interrupt
  input  irq_cause_t             irq_status_i,
  output irq_cause_t             irq_enable_o,
  output irq_cause_t             irq_clear_o,
  output irq_coalesce_t          irq_coalesce_o
);

  typedef logic [AXIL_DATA_W-1:0] word_t;
  typedef logic [AXIL_ADDR_W-3:0] word_addr_t;

  // word offsets
  localparam word_addr_t OFS_ID = word_addr_t'(12'h000 >> 2);
  localparam word_addr_t OFS_VERSION = word_addr_t'(12'h004 >> 2);
  localparam word_addr_t OFS_CAP = word_addr_t'(12'h008 >> 2);
  localparam word_addr_t OFS_CTRL = word_addr_t'(12'h010 >> 2);
  localparam word_addr_t OFS_CMD = word_addr_t'(12'h014 >> 2);
  localparam word_addr_t OFS_STATUS = word_addr_t'(12'h018 >> 2);
  localparam word_addr_t OFS_DEC_ABORT = word_addr_t'(12'h020 >> 2);
  localparam word_addr_t OFS_ENC_ABORT = word_addr_t'(12'h024 >> 2);
  localparam word_addr_t OFS_IRQ_STATUS = word_addr_t'(12'h030 >> 2);
  localparam word_addr_t OFS_IRQ_ENABLE = word_addr_t'(12'h034 >> 2);
  localparam word_addr_t OFS_COALESCE_COUNT = word_addr_t'(12'h038 >> 2);
  localparam word_addr_t OFS_COALESCE_TIMEOUT = word_addr_t'(12'h03C >> 2);
  localparam word_addr_t OFS_DEC_BASE_LO = word_addr_t'(12'h040 >> 2);
  localparam word_addr_t OFS_DEC_BASE_HI = word_addr_t'(12'h044 >> 2);
  localparam word_addr_t OFS_DEC_SIZE_LOG2 = word_addr_t'(12'h048 >> 2);
  localparam word_addr_t OFS_DEC_PROD = word_addr_t'(12'h04C >> 2);
  localparam word_addr_t OFS_DEC_CONS = word_addr_t'(12'h050 >> 2);
  localparam word_addr_t OFS_ENC_BASE_LO = word_addr_t'(12'h060 >> 2);
  localparam word_addr_t OFS_ENC_BASE_HI = word_addr_t'(12'h064 >> 2);
  localparam word_addr_t OFS_ENC_SIZE_LOG2 = word_addr_t'(12'h068 >> 2);
  localparam word_addr_t OFS_ENC_PROD = word_addr_t'(12'h06C >> 2);
  localparam word_addr_t OFS_ENC_CONS = word_addr_t'(12'h070 >> 2);
  localparam word_addr_t OFS_CPL_BASE_LO = word_addr_t'(12'h080 >> 2);
  localparam word_addr_t OFS_CPL_BASE_HI = word_addr_t'(12'h084 >> 2);
  localparam word_addr_t OFS_CPL_SIZE_LOG2 = word_addr_t'(12'h088 >> 2);
  localparam word_addr_t OFS_CPL_PROD = word_addr_t'(12'h08C >> 2);
  localparam word_addr_t OFS_CPL_CONS = word_addr_t'(12'h090 >> 2);

  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned CAUSES = $bits(irq_cause_t);
  localparam int unsigned DESC_ALIGN_LOG2 = $clog2(DESC_BYTES);
  localparam int unsigned CPL_ALIGN_LOG2 = $clog2(CPL_BYTES);

  localparam word_t CAP_VALUE = word_t'({
    11'd0,
    PACK_ENC_EN,
    PACK_DEC_EN,
    1'b1,
    COMBINE_EN,
    LIST_EN,
    4'(LIST_EN ? L_MAX_LOG2 : 0),
    4'(N_MAX_LOG2),
    8'(LANES)
  });

  // byte strobe merge
  function automatic word_t merge(input word_t old_value, input word_t data,
                                  input logic [STRB_W-1:0] strb);
    word_t result;
    for (int b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic ring_log2_t clamp_log2(input word_t value);
    return (value > word_t'(2 ** RING_LOG2_W - 1)) ? '1 : ring_log2_t'(value);
  endfunction

  // axi4-lite handshake state
  logic        aw_q;
  logic        w_q;
  logic        b_q;
  logic        r_q;
  word_addr_t  waddr_q;
  word_t       wdata_q;
  logic [STRB_W-1:0] wstrb_q;
  word_t       rdata_q;
  logic        aw_hs;
  logic        w_hs;
  logic        ar_hs;
  logic        write_en;
  logic        ctrl_write;

  // register state
  logic        dec_en_q;
  logic        enc_en_q;
  logic        cpl_en_q;
  logic        stop_q;
  logic        pack_en_q;
  irq_cause_t  irq_enable_q;
  irq_coalesce_t irq_coalesce_q;
  logic [AXI_ADDR_W-1:DESC_ALIGN_LOG2] dec_base_q;
  logic [AXI_ADDR_W-1:DESC_ALIGN_LOG2] enc_base_q;
  logic [AXI_ADDR_W-1:CPL_ALIGN_LOG2]  cpl_base_q;
  ring_log2_t  dec_log2_q;
  ring_log2_t  enc_log2_q;
  ring_log2_t  cpl_log2_q;
  ring_idx_t   dec_prod_q;
  ring_idx_t   enc_prod_q;
  ring_idx_t   cpl_cons_q;
  logic        profile_flush_q;
  abort_req_t  dec_abort_q;
  abort_req_t  enc_abort_q;
  irq_cause_t  irq_clear_q;

  word_t       ctrl_word;
  word_t       dec_base_word;
  word_t       enc_base_word;
  word_t       cpl_base_word;
  word_t       write_word;
  word_t       read_value;
  logic        unused_byte_addr;

  // one write and one read at a time, and the readies take the reset directly so that the
  // port accepts an access in the first cycle after the reset synchronizer releases
  assign s_axil_awready_o = rst_ni && !aw_q && !b_q;
  assign s_axil_wready_o  = rst_ni && !w_q && !b_q;
  assign s_axil_arready_o = rst_ni && !r_q;
  assign s_axil_bvalid_o  = b_q;
  assign s_axil_bresp_o   = AXI_RESP_OKAY;
  assign s_axil_rvalid_o  = r_q;
  assign s_axil_rdata_o   = rdata_q;
  assign s_axil_rresp_o   = AXI_RESP_OKAY;

  // registers are word wide, so the byte offset is dropped
  assign unused_byte_addr = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  assign aw_hs      = s_axil_awvalid_i && s_axil_awready_o;
  assign w_hs       = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_hs      = s_axil_arvalid_i && s_axil_arready_o;
  assign write_en   = aw_q && w_q;
  assign ctrl_write = write_en && (waddr_q == OFS_CTRL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q    <= 1'b0;
      w_q     <= 1'b0;
      b_q     <= 1'b0;
      waddr_q <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
    end else begin
      if (aw_hs) begin
        aw_q    <= 1'b1;
        waddr_q <= s_axil_awaddr_i[AXIL_ADDR_W-1:2];
      end
      if (w_hs) begin
        w_q     <= 1'b1;
        wdata_q <= s_axil_wdata_i;
        wstrb_q <= s_axil_wstrb_i;
      end
      if (write_en) begin
        aw_q <= 1'b0;
        w_q  <= 1'b0;
        b_q  <= 1'b1;
      end else if (s_axil_bready_i) begin
        b_q <= 1'b0;
      end
    end
  end

  // register views
  assign ctrl_word     = word_t'({pack_en_q, stop_q, 1'b0, cpl_en_q, enc_en_q, dec_en_q});
  assign dec_base_word = {dec_base_q[31:DESC_ALIGN_LOG2], DESC_ALIGN_LOG2'(0)};
  assign enc_base_word = {enc_base_q[31:DESC_ALIGN_LOG2], DESC_ALIGN_LOG2'(0)};
  assign cpl_base_word = {cpl_base_q[31:CPL_ALIGN_LOG2], CPL_ALIGN_LOG2'(0)};

  // register read view
  function automatic word_t read_word(input word_addr_t offset);
    unique case (offset)
      OFS_ID:               return ID_VALUE;
      OFS_VERSION:          return VERSION_VALUE;
      OFS_CAP:              return CAP_VALUE;
      OFS_CTRL:             return ctrl_word;
      OFS_STATUS:           return word_t'({status_i.cpl_halt, status_i.enc_halt,
                                            status_i.dec_halt, status_i.idle});
      OFS_IRQ_STATUS:       return word_t'(irq_status_i);
      OFS_IRQ_ENABLE:       return word_t'(irq_enable_q);
      OFS_COALESCE_COUNT:   return word_t'(irq_coalesce_q.count);
      OFS_COALESCE_TIMEOUT: return word_t'(irq_coalesce_q.timeout);
      OFS_DEC_BASE_LO:      return dec_base_word;
      OFS_DEC_BASE_HI:      return dec_base_q[AXI_ADDR_W-1:32];
      OFS_DEC_SIZE_LOG2:    return word_t'(dec_log2_q);
      OFS_DEC_PROD:         return word_t'(dec_prod_q);
      OFS_DEC_CONS:         return word_t'(status_i.dec_cons);
      OFS_ENC_BASE_LO:      return enc_base_word;
      OFS_ENC_BASE_HI:      return enc_base_q[AXI_ADDR_W-1:32];
      OFS_ENC_SIZE_LOG2:    return word_t'(enc_log2_q);
      OFS_ENC_PROD:         return word_t'(enc_prod_q);
      OFS_ENC_CONS:         return word_t'(status_i.enc_cons);
      OFS_CPL_BASE_LO:      return cpl_base_word;
      OFS_CPL_BASE_HI:      return cpl_base_q[AXI_ADDR_W-1:32];
      OFS_CPL_SIZE_LOG2:    return word_t'(cpl_log2_q);
      OFS_CPL_PROD:         return word_t'(status_i.cpl_prod);
      OFS_CPL_CONS:         return word_t'(cpl_cons_q);
      default:              return '0;
    endcase
  endfunction

  always_comb begin
    read_value = read_word(s_axil_araddr_i[AXIL_ADDR_W-1:2]);
    write_word = merge(read_word(waddr_q), wdata_q, wstrb_q);
  end

  // read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q     <= 1'b0;
      rdata_q <= '0;
    end else if (ar_hs) begin
      r_q     <= 1'b1;
      rdata_q <= read_value;
    end else if (s_axil_rready_i) begin
      r_q <= 1'b0;
    end
  end

  // register writes, write_word holds the strobed bytes over the current value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_en_q        <= 1'b0;
      enc_en_q        <= 1'b0;
      cpl_en_q        <= 1'b0;
      stop_q          <= 1'b0;
      pack_en_q       <= 1'b0;
      irq_enable_q    <= '0;
      irq_coalesce_q  <= '0;
      dec_base_q      <= '0;
      enc_base_q      <= '0;
      cpl_base_q      <= '0;
      dec_log2_q      <= '0;
      enc_log2_q      <= '0;
      cpl_log2_q      <= '0;
      dec_prod_q      <= '0;
      enc_prod_q      <= '0;
      cpl_cons_q      <= '0;
      profile_flush_q <= 1'b0;
      dec_abort_q     <= '0;
      enc_abort_q     <= '0;
      irq_clear_q     <= '0;
    end else begin
      profile_flush_q   <= 1'b0;
      dec_abort_q.valid <= 1'b0;
      enc_abort_q.valid <= 1'b0;
      irq_clear_q       <= '0;

      if (write_en) begin
        unique case (waddr_q)
          OFS_CTRL: begin
            dec_en_q  <= write_word[0];
            enc_en_q  <= write_word[1];
            cpl_en_q  <= write_word[2];
            stop_q    <= write_word[4];
            pack_en_q <= write_word[5];
          end
          OFS_CMD: begin
            profile_flush_q <= wstrb_q[0] && write_word[0];
          end
          OFS_DEC_ABORT: begin
            dec_abort_q.valid      <= |wstrb_q[1:0];
            dec_abort_q.ring_index <= ring_idx_t'(write_word);
          end
          OFS_ENC_ABORT: begin
            enc_abort_q.valid      <= |wstrb_q[1:0];
            enc_abort_q.ring_index <= ring_idx_t'(write_word);
          end
          OFS_IRQ_STATUS: begin
            irq_clear_q <= irq_cause_t'(wdata_q[CAUSES-1:0] & {CAUSES{wstrb_q[0]}});
          end
          OFS_IRQ_ENABLE: begin
            irq_enable_q <= irq_cause_t'(write_word[CAUSES-1:0]);
          end
          OFS_COALESCE_COUNT: begin
            irq_coalesce_q.count <= write_word[COALESCE_COUNT_W-1:0];
          end
          OFS_COALESCE_TIMEOUT: begin
            irq_coalesce_q.timeout <= write_word[COALESCE_TIMEOUT_W-1:0];
          end
          OFS_DEC_BASE_LO: begin
            if (!dec_en_q) begin
              dec_base_q[31:DESC_ALIGN_LOG2] <= write_word[31:DESC_ALIGN_LOG2];
            end
          end
          OFS_DEC_BASE_HI: begin
            if (!dec_en_q) begin
              dec_base_q[AXI_ADDR_W-1:32] <= write_word;
            end
          end
          OFS_DEC_SIZE_LOG2: begin
            if (!dec_en_q) begin
              dec_log2_q <= clamp_log2(write_word);
            end
          end
          OFS_DEC_PROD: begin
            dec_prod_q <= ring_idx_t'(write_word);
          end
          OFS_ENC_BASE_LO: begin
            if (!enc_en_q) begin
              enc_base_q[31:DESC_ALIGN_LOG2] <= write_word[31:DESC_ALIGN_LOG2];
            end
          end
          OFS_ENC_BASE_HI: begin
            if (!enc_en_q) begin
              enc_base_q[AXI_ADDR_W-1:32] <= write_word;
            end
          end
          OFS_ENC_SIZE_LOG2: begin
            if (!enc_en_q) begin
              enc_log2_q <= clamp_log2(write_word);
            end
          end
          OFS_ENC_PROD: begin
            enc_prod_q <= ring_idx_t'(write_word);
          end
          OFS_CPL_BASE_LO: begin
            if (!cpl_en_q) begin
              cpl_base_q[31:CPL_ALIGN_LOG2] <= write_word[31:CPL_ALIGN_LOG2];
            end
          end
          OFS_CPL_BASE_HI: begin
            if (!cpl_en_q) begin
              cpl_base_q[AXI_ADDR_W-1:32] <= write_word;
            end
          end
          OFS_CPL_SIZE_LOG2: begin
            if (!cpl_en_q) begin
              cpl_log2_q <= clamp_log2(write_word);
            end
          end
          OFS_CPL_CONS: begin
            cpl_cons_q <= ring_idx_t'(write_word);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // outputs
  always_comb begin
    cfg_o                    = '0;
    cfg_o.dec_en             = dec_en_q;
    cfg_o.enc_en             = enc_en_q;
    cfg_o.cpl_en             = cpl_en_q;
    cfg_o.stop               = stop_q;
    cfg_o.pack_en            = pack_en_q;
    cfg_o.dec_ring.base      = {dec_base_q, DESC_ALIGN_LOG2'(0)};
    cfg_o.dec_ring.size_log2 = dec_log2_q;
    cfg_o.enc_ring.base      = {enc_base_q, DESC_ALIGN_LOG2'(0)};
    cfg_o.enc_ring.size_log2 = enc_log2_q;
    cfg_o.cpl_ring.base      = {cpl_base_q, CPL_ALIGN_LOG2'(0)};
    cfg_o.cpl_ring.size_log2 = cpl_log2_q;
    cfg_o.dec_prod           = dec_prod_q;
    cfg_o.enc_prod           = enc_prod_q;
    cfg_o.cpl_cons           = cpl_cons_q;
  end

  assign profile_flush_o = profile_flush_q;
  assign dec_abort_o     = dec_abort_q;
  assign enc_abort_o     = enc_abort_q;
  assign irq_enable_o    = irq_enable_q;
  assign irq_clear_o     = irq_clear_q;
  assign irq_coalesce_o  = irq_coalesce_q;

  // assertions
  `PCP_ASSERT_HANDSHAKE(axil_b_a, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(axil_r_a, s_axil_rvalid_o, s_axil_rready_i, s_axil_rdata_o, clk_i, rst_ni)
  `PCP_ASSERT(one_write_a, b_q |-> !aw_q && !w_q, clk_i, rst_ni)
  `PCP_ASSERT(one_pulse_a, $onehot0({profile_flush_q, dec_abort_q.valid, enc_abort_q.valid,
                                     |irq_clear_q}), clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(axil_aw_a, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i, clk_i,
                        rst_ni)
  `PCP_ASSERT_HANDSHAKE(axil_w_a, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i
                        }, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(axil_ar_a, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i, clk_i,
                        rst_ni)
  `PCP_ASSERT(pack_en_by_ctrl_a, (pack_en_q != $past(pack_en_q)) |-> $past(ctrl_write), clk_i,
              rst_ni)
  `PCP_ASSERT(pack_dec_needs_list_a, !CAP_VALUE[19] || LIST_EN, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(aw_known_a, s_axil_awvalid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(w_known_a, s_axil_wvalid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(ar_known_a, s_axil_arvalid_i, clk_i, rst_ni)

endmodule

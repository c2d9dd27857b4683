rtl/dma/pcp_dma_pkg.sv
rtl/dma/pcp_dma_rr.sv
rtl/dma/pcp_dma_buf.sv
rtl/dma/pcp_dma_sg.sv
rtl/dma/pcp_dma_split.sv
rtl/dma/pcp_dma_rd_ch.sv
rtl/dma/pcp_dma_wr_ch.sv
rtl/dma/pcp_dma_rd.sv
rtl/dma/pcp_dma_wr.sv
rtl/dma/pcp_dma.sv

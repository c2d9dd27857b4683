[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 20
timeout 1500

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -D FORMAL -I rtl -G OPEN_MAX=2 -G OUTSTANDING=4 rtl/pcp_pkg.sv rtl/dma/pcp_dma_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/dma/pcp_dma_buf.sv rtl/dma/pcp_dma_sg.sv rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rr.sv rtl/dma/pcp_dma_wr_ch.sv rtl/dma/pcp_dma_wr.sv pcp_dma_wr_props.sv --top pcp_dma_wr_props
prep -top pcp_dma_wr_props

[files]
rtl
formal/pcp_dma_wr_props.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 120

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/pcp_pkg.sv rtl/dma/pcp_dma_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/dma/pcp_dma_buf.sv rtl/dma/pcp_dma_sg.sv rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rd_ch.sv pcp_dma_rd_ch_props.sv --top pcp_dma_rd_ch_props
prep -top pcp_dma_rd_ch_props

[files]
rtl
formal/pcp_dma_rd_ch_props.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/pcp_pkg.sv rtl/dma/pcp_dma_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/dma/pcp_dma_buf.sv rtl/dma/pcp_dma_sg.sv rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_wr_ch.sv rtl/fe/pcp_comb_wb.sv pcp_comb_wb_req_props.sv --top pcp_comb_wb_req_props
prep -top pcp_comb_wb_req_props

[files]
rtl
formal/pcp_comb_wb_req_props.sv

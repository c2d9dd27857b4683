[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/pcp_pkg.sv rtl/dma/pcp_dma_rr.sv pcp_dma_rr_props.sv --top pcp_dma_rr_props
prep -top pcp_dma_rr_props

[files]
rtl
formal/pcp_dma_rr_props.sv

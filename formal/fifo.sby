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
read_slang -D FORMAL -I rtl rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv pcp_fifo_props.sv --top pcp_fifo_props
prep -top pcp_fifo_props

[files]
rtl
formal/pcp_fifo_props.sv

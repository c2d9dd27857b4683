[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/pcp_pkg.sv rtl/regs/pcp_queue_cpl.sv pcp_queue_cpl_props.sv --top pcp_queue_cpl_props
prep -top pcp_queue_cpl_props

[files]
rtl
formal/pcp_queue_cpl_props.sv

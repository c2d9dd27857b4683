[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv rtl/core/pcp_list_order.sv rtl/core/pcp_list.sv pcp_list_props.sv --top pcp_list_props
prep -top pcp_list_props

[files]
rtl
formal/pcp_list_props.sv

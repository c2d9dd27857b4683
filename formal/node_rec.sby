[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 10
timeout 600

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D NODE_REC_SLOTS -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_node_rep.sv rtl/core/pcp_node_spc.sv pcp_node_rec_props.sv --top pcp_node_rec_props
bmc: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=4 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_node_rep.sv rtl/core/pcp_node_spc.sv pcp_node_rec_props.sv --top pcp_node_rec_props
cover: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_node_rep.sv rtl/core/pcp_node_spc.sv pcp_node_rec_props.sv --top pcp_node_rec_props
prep -top pcp_node_rec_props

[files]
rtl
formal/pcp_node_rec_props.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=16 -I rtl rtl/pcp_pkg.sv rtl/fe/pcp_llr_rank.sv pcp_llr_rank_props.sv --top pcp_llr_rank_props
prep -top pcp_llr_rank_props

[files]
rtl
formal/pcp_llr_rank_props.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D PCP_N_MAX_LOG2=6 -D PCP_LANES=16 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_chase.sv pcp_chase_props.sv --top pcp_chase_props
prep -top pcp_chase_props

[files]
rtl
formal/pcp_chase_props.sv

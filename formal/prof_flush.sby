[tasks]
prove
prove_pnr
cover

[options]
prove: mode prove
prove: depth 3
prove_pnr: mode prove
prove_pnr: depth 3
cover: mode cover
cover: depth 24
timeout 600

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/pcp_pkg.sv rtl/prof/pcp_prof_pkg.sv rtl/common/pcp_fifo.sv rtl/prof/pcp_prof_walk.sv pcp_prof_flush_props.sv --top pcp_prof_flush_props
prove_pnr: read_slang -D FORMAL -D SYNTHESIS -D PCP_LANES=16 -D PCP_N_MAX_LOG2=12 -I rtl rtl/pcp_pkg.sv rtl/prof/pcp_prof_pkg.sv rtl/common/pcp_fifo.sv rtl/prof/pcp_prof_walk.sv pcp_prof_flush_props.sv --top pcp_prof_flush_props
cover: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/pcp_pkg.sv rtl/prof/pcp_prof_pkg.sv rtl/common/pcp_fifo.sv rtl/prof/pcp_prof_walk.sv pcp_prof_flush_props.sv --top pcp_prof_flush_props
prep -top pcp_prof_flush_props

[files]
rtl
formal/pcp_prof_flush_props.sv

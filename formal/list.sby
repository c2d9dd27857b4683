[tasks]
prove_full
prove_half
cover

[options]
prove_full: mode prove
prove_full: depth 3
prove_half: mode prove
prove_half: depth 3
cover: mode cover
cover: depth 40
timeout 1800

[engines]
prove_full: smtbmc bitwuzla
prove_half: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_full: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -G LIST_LOG2=5 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv rtl/core/pcp_list_order.sv rtl/core/pcp_list_lrb.sv rtl/core/pcp_list_ptr.sv rtl/core/pcp_list.sv pcp_list_props.sv --top pcp_list_props
prove_half: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -G LIST_LOG2=4 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv rtl/core/pcp_list_order.sv rtl/core/pcp_list_lrb.sv rtl/core/pcp_list_ptr.sv rtl/core/pcp_list.sv pcp_list_props.sv --top pcp_list_props
cover: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -G LIST_LOG2=5 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv rtl/core/pcp_list_order.sv rtl/core/pcp_list_lrb.sv rtl/core/pcp_list_ptr.sv rtl/core/pcp_list.sv pcp_list_props.sv --top pcp_list_props
# prep without its two check passes, which took a third of the list build's front end. The
# netlist is the same, and the solver's own preparation runs check once more.
hierarchy -check -top pcp_list_props
proc
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
sort
cutpoint pcp_list_props/u_list.u_prune.origin_o pcp_list_props/u_list.u_prune.metric_o
opt_clean

[files]
rtl
formal/pcp_list_props.sv

[tasks]
prove
prove_small
cover

[options]
prove: mode prove
prove: depth 2
prove_small: mode prove
prove_small: depth 2
cover: mode cover
cover: depth 12
timeout 1500

[engines]
prove: smtbmc bitwuzla
prove_small: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_prune.sv pcp_list_sort_props.sv --top pcp_list_sort_props
prove_small: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -G SPAN=8 -G KEEP_MAX=4 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_prune.sv pcp_list_sort_props.sv --top pcp_list_sort_props
cover: read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_prune.sv pcp_list_sort_props.sv --top pcp_list_sort_props
# prep without its two check passes, which took a third of the list build's front end. The
# netlist is the same, and the solver's own preparation runs check once more.
hierarchy -check -top pcp_list_sort_props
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

[files]
rtl
formal/pcp_list_sort_props.sv

[tasks]
prove_sort
prove_paths
prove_select
cover

[options]
prove_sort: mode prove
prove_sort: depth 2
prove_paths: mode prove
prove_paths: depth 3
prove_select: mode prove
prove_select: depth 2
cover: mode cover
cover: depth 32
timeout 900

[engines]
prove_sort: smtbmc yices
prove_paths: smtbmc yices
prove_select: smtbmc boolector
cover: smtbmc yices

[script]
read_slang -D FORMAL -D PCP_N_MAX_LOG2=5 -D PCP_LANES=8 -I rtl rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv rtl/core/pcp_list_order.sv rtl/core/pcp_list.sv pcp_list_props.sv --top pcp_list_props
prep -top pcp_list_props
prove_sort: chformal -remove pcp_list_props/rows_moved_a pcp_list_props/ptr_live_set_a pcp_list_props/ptr_point_a pcp_list_props/ptr_live_rows_a pcp_list_props/phase_span_a pcp_list_props/abort_drain_a pcp_list_props/abort_still_a pcp_list_props/rounds_h
prove_paths: chformal -assert2assume pcp_list_props/survivors_a pcp_list_props/prune_h pcp_list_props/cand_h
prove_sort: chformal -remove pcp_list_props/slot_select_a
prove_paths: chformal -remove pcp_list_props/slot_select_a
prove_select: chformal -assert -remove pcp_list_props/* pcp_list_props/slot_select_a %d

[files]
rtl
formal/pcp_list_props.sv

rtl/core/pcp_core_pkg.sv
rtl/core/pcp_dec_fetch.sv
rtl/core/pcp_dec_walk.sv
rtl/core/pcp_dec_beat.sv
rtl/core/pcp_dec_seq.sv
rtl/core/pcp_chase.sv
rtl/core/pcp_pe_array.sv
rtl/core/pcp_node_rate1.sv
rtl/core/pcp_node_rep.sv
rtl/core/pcp_node_spc.sv
rtl/core/pcp_node_repspc.sv
rtl/core/pcp_node_leaf_if.sv
rtl/core/pcp_node_lrb.sv
rtl/core/pcp_node_pen.sv
rtl/core/pcp_node_list.sv
rtl/core/pcp_abmem_alpha.sv
rtl/core/pcp_abmem_beta.sv
rtl/core/pcp_abmem_view.sv
rtl/core/pcp_abmem.sv
rtl/core/pcp_list_cand.sv
rtl/core/pcp_list_prune.sv
rtl/core/pcp_list_order.sv
rtl/core/pcp_list_lrb.sv
rtl/core/pcp_list_ptr.sv
rtl/core/pcp_list.sv
rtl/core/pcp_dec_core.sv

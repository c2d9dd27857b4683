rtl/prof/pcp_prof_pkg.sv
rtl/prof/pcp_prof_cache.sv
rtl/prof/pcp_prof_mask.sv
rtl/prof/pcp_prof_tree.sv
rtl/prof/pcp_prof_walk.sv
rtl/prof/pcp_prof.sv

# hold repair on the extracted routes

# the repair behind global routing aims 20 ps past zero on estimated wires, and a macro pin of
# pcp_dma still missed hold at BC by 1 ps once the routes were extracted
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]

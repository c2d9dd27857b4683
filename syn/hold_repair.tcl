# hold repair once more behind the clock tree, with a larger share of new buffers

# wide input buses that are registered directly sit 100 ps behind the port at the minimum input
# delay and about 250 ps behind the clock source at the register, so a small unit such as
# pcp_llr_fe needs more hold buffers than the flow's own repair may add (a fifth of its cells)
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose

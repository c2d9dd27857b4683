# time the reset again before the floorplan's constraints are written for the later steps
unset_path_exceptions -from [get_ports rst_ni]

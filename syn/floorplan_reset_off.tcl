# the reset net is one unbuffered net until the placement's design repair builds its tree, so
# the floorplan's timing repair looks at data paths only
set_false_path -from [get_ports rst_ni]

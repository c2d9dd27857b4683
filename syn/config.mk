# reduced configuration for layout: 16 lanes, N up to 4096 (PCP_LANES=16, PCP_N_MAX_LOG2=12)
export DESIGN_NAME     ?= pcp_top
export DESIGN_NICKNAME ?= pcp
export PLATFORM         = asap7

# the netlist of synthesis is handed in as SYNTH_NETLIST_FILES
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE        ?= $(dir $(DESIGN_CONFIG))constraints.sdc

# memory macros behind the RAM wrappers
PCP_MACROS              = fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(PCP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(PCP_MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners, the macros after the cells
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 20
export PLACE_DENSITY    ?= 0.60

# hold repair aims past zero because the clock tree is deeper than the 100 ps minimum input
# delay, which left input-to-register paths short at the fast corner
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL      = $(dir $(DESIGN_CONFIG))hold_repair.tcl

# the reset is left untimed by the floorplan's repair alone
export PRE_FLOORPLAN_TCL  = $(dir $(DESIGN_CONFIG))floorplan_reset_off.tcl
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))floorplan_reset_on.tcl

# macros go in columns at the core's edges with their pins on the routing grid
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export POST_PDN_TCL        = $(dir $(DESIGN_CONFIG))pin_access.tcl

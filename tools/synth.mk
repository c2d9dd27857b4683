# design rules on the whole design: no latch, loop, undriven or multiply driven net,
# also in logic that no output reads
SYNTH_TOOLS := gatesyn
ELAB_RULES  := --rules chip --no-latches --no-three-state --portable

.PHONY: $(BUILDS:%=elab-%) elab-pnr
$(BUILDS:%=elab-%) elab-pnr: elab-%:
	gatesyn lint --top $(TOP) $(ELAB_RULES) --threads $(JOBS) $(DEFINES_$*) -f $(RTL_F)
	@echo "elab-$*: clean"

# synthesis reads the libraries and barred cells of the layout configuration, slow corner
# first and macros last, so that the cell libraries set the time unit
FLOW_HOME     ?= /opt/orfs/flow
LAYOUT_CONFIG ?= $(CURDIR)/syn/config.mk
LAYOUT_SDC    ?= $(CURDIR)/syn/constraints.sdc
flow_var = $(shell $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(LAYOUT_CONFIG) print-$(1) | sed -n 's/^$(1): //p')

SYNTH_FLAGS = --top $(TOP) $(addprefix --lib ,$(call flow_var,LIB_FILES)) --sdc $(LAYOUT_SDC) \
  $(foreach cell,$(call flow_var,DONT_USE_CELLS),--dont-use '$(cell)') \
  --reset rst_ni --same-polarity --threads $(JOBS) -DPCP_MACROS

SYNTH_DIR := $(BUILD)/synth
PNR_DIR   := $(BUILD)/pnr

.PHONY: synth pnr
synth:
	@mkdir -p $(SYNTH_DIR)
	gatesyn $(SYNTH_FLAGS) $(DEFINES_default) -f $(RTL_F) \
	  --stat $(SYNTH_DIR)/stat.txt -o $(SYNTH_DIR)/$(TOP).v 2>&1 | tee $(SYNTH_DIR)/synth.log
	@! grep -F '[FLOW-042]' $(SYNTH_DIR)/synth.log

# the reduced configuration through synthesis and the stock layout flow on the router
pnr:
	@mkdir -p $(PNR_DIR)
	gatesyn $(SYNTH_FLAGS) $(DEFINES_pnr) -f $(RTL_F) \
	  --stat $(PNR_DIR)/synth_stat.txt -o $(PNR_DIR)/$(TOP).v 2>&1 | tee $(PNR_DIR)/synth.log
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(LAYOUT_CONFIG) \
	  DESIGN_NAME=$(TOP) SDC_FILE=$(LAYOUT_SDC) WORK_HOME=$(CURDIR)/$(PNR_DIR) NUM_CORES=$(JOBS) \
	  OPENROAD_EXE=$$(command -v laypnr) SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$(TOP).v
	python3 -c "$$PNR_CHECK" $(PNR_DIR)/logs/asap7/*/base

# routed with no violation, and setup and hold met at both corners
define PNR_CHECK
import json, sys
metrics = {}
for step in ("5_2_route", "6_report"):
    metrics.update(json.load(open(f"{sys.argv[1]}/{step}.json")))
limits = {"detailedroute__route__drc_errors": 0, "detailedroute__antenna__violating__nets": 0}
bad = [f"{k} = {metrics.get(k)}" for k, v in limits.items() if metrics.get(k) != v]
bad += [f"{k} = {metrics.get(k)}" for k in ("finish__timing__setup__ws", "finish__timing__hold__ws")
        if not metrics.get(k, -1) >= 0]
print("\n".join(bad) or "pnr: routed clean, setup and hold met")
sys.exit(1 if bad else 0)
endef
export PNR_CHECK

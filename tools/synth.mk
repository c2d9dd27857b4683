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

SYNTH_LIBS  = $(addprefix --lib ,$(call flow_var,LIB_FILES))
SYNTH_FLAGS = $(SYNTH_LIBS) --sdc $(LAYOUT_SDC) \
  $(foreach cell,$(call flow_var,DONT_USE_CELLS),--dont-use '$(cell)') \
  --reset rst_ni --same-polarity --threads $(JOBS) -DPCP_MACROS

SYNTH_DIR := $(BUILD)/synth
PNR_DIR   := $(BUILD)/pnr

# the full design through tools/synth.tcl with the units kept; estimate.txt holds the latest paths
# and paths_<unit>.txt the worst endpoints of each unit. Synthesis trades any slack it is not asked
# for against area, so the build aims SYNTH_MARGIN (ps) inside the clock, and every path has that
# much more slack at 3.0 ns than FLOW-040 states.
SYNTH_UNITS  := pcp_regs pcp_queue pcp_irq pcp_prof pcp_llr_fe pcp_dec_core pcp_select pcp_enc pcp_dma
SYNTH_MARGIN ?= 150

.PHONY: synth pnr
synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	SYNTH_LIB_FILES="$(call flow_var,LIB_FILES)" SYNTH_DONT_USE="$(call flow_var,DONT_USE_CELLS)" \
	  SYNTH_DEFINES="PCP_MACROS $(DEFINES_default:-D%=%)" SYNTH_THREADS=$(JOBS) SYNTH_MARGIN=$(SYNTH_MARGIN) \
	  gatesyn tools/synth.tcl $(TOP) $(RTL_F) $(LAYOUT_SDC) $(SYNTH_DIR) "$(SYNTH_UNITS)" \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -E '^(Module|Path from)' $(SYNTH_DIR)/estimate.txt | cut -c1-240
	@for unit in $(SYNTH_UNITS); do \
	  echo "$$unit: $$(grep -m 1 '^Endpoint' $(SYNTH_DIR)/paths_$$unit.txt | cut -c1-200)"; \
	done
	@! grep -F '[FLOW-042]' $(SYNTH_DIR)/synth.log
	@grep -F '[FLOW-040]' $(SYNTH_DIR)/synth.log
	@echo "synth: aimed $(SYNTH_MARGIN) ps inside the 3000 ps clock"

# the reduced top is past 40,000 cells, so layout takes it unit by unit, each with the one
# configuration and SDC; a unit's ports are timed as if they were the block's
PNR_UNITS ?= pcp_irq pcp_regs pcp_queue pcp_select pcp_llr_fe pcp_enc pcp_prof pcp_dma pcp_dec_core

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	exit $$status

# synthesis, the stock flow to the final report with the worst paths of each corner, the
# layout checks, then the routed netlist against the RTL. The hold repair on extracted routes
# after detailed routing is a command of laypnr's own, so its hook lives here.
pnr_flow = cd $(PNR_DIR)/$(1) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(LAYOUT_CONFIG) \
  DESIGN_NAME=$(1) SDC_FILE=$(LAYOUT_SDC) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) NUM_CORES=$(JOBS) \
  OPENROAD_EXE=$$(command -v laypnr) SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$(1)/$(1).v \
  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/route_repair.tcl

.PHONY: $(PNR_UNITS:%=pnr-%) $(PNR_UNITS:%=pnr-check-%)
$(PNR_UNITS:%=pnr-%): pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/eq
	gatesyn --top $* $(SYNTH_FLAGS) $(DEFINES_pnr) -f $(RTL_F) --stages $(PNR_DIR)/$*/eq/stages \
	  --stat $(PNR_DIR)/$*/synth_stat.txt -o $(PNR_DIR)/$*/$*.v > $(PNR_DIR)/$*/synth.log 2>&1
	@grep -F '[FLOW-040]' $(PNR_DIR)/$*/synth.log
	@! grep -F '[FLOW-042]' $(PNR_DIR)/$*/synth.log
	gatesyn ref --top $* $(SYNTH_LIBS) -DPCP_MACROS $(DEFINES_pnr) -f $(RTL_F) \
	  -o $(PNR_DIR)/$*/eq/ref.v --findings $(PNR_DIR)/$*/eq/findings.txt > $(PNR_DIR)/$*/eq/ref.log 2>&1
	$(call pnr_flow,$*) finish > $(CURDIR)/$(PNR_DIR)/$*/layout.log 2>&1
	@status=0; \
	$(MAKE) --no-print-directory pnr-check-$* || status=1; \
	$(MAKE) --no-print-directory eqcheck-$* || status=1; \
	exit $$status

$(PNR_UNITS:%=pnr-check-%): pnr-check-%:
	$(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/corners.tcl RUN_LOG_NAME_STEM=corners \
	  > $(CURDIR)/$(PNR_DIR)/$*/corners.log 2>&1
	@python3 -c "$$PNR_CHECK" $(PNR_DIR)/$* | tee $(PNR_DIR)/$*/check.txt

# the reference is written from the same sources as the netlist, beside its synthesis; eqcheck
# wants its inputs one folder below the folder it runs in
.PHONY: $(PNR_UNITS:%=eqcheck-%)
$(PNR_UNITS:%=eqcheck-%): eqcheck-%:
	cp $(PNR_DIR)/$*/results/asap7/pcp/base/6_final.v $(PNR_DIR)/$*/eq/routed.v
	printf '%s\n' "input_paths:" "  - ['eq/ref.v', 'eq/ref.v.boxes']" "  - ['eq/routed.v', 'eq/ref.v.boxes']" \
	  "verilog_design1_top: '$*'" "verilog_design2_top: '$*'" \
	  "liberty_files: [$$(printf "'%s', " $(call flow_var,LIB_FILES) | sed 's/, $$//')]" \
	  "mode: replace" "reset: {rst_ni: 0}" "reset_cycles: 2" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" \
	  "hints: ['eq/stages']" "threads: $(JOBS)" "budget_wall_s: 3600" \
	  "report_json: eq/report.json" > $(PNR_DIR)/$*/eq.yaml
	cd $(PNR_DIR)/$* && eqcheck --config eq.yaml > eq/eqcheck.log 2>&1; \
	  status=$$?; grep -F 'Verdict' eq/eqcheck.log; echo "eqcheck-$*: exit $$status"; exit $$status

# the reduced top as one netlist for the gate-level tests
PNR_TOP_DIR := $(PNR_DIR)/top

$(PNR_TOP_DIR)/$(TOP).v: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/*/*.sv rtl/*/*.f) $(LAYOUT_SDC)
	@mkdir -p $(PNR_TOP_DIR)
	gatesyn --top $(TOP) $(SYNTH_FLAGS) $(DEFINES_pnr) -f $(RTL_F) \
	  --stat $(PNR_TOP_DIR)/synth_stat.txt -o $@.tmp > $(PNR_TOP_DIR)/synth.log 2>&1
	@grep -F '[FLOW-040]' $(PNR_TOP_DIR)/synth.log
	@! grep -F '[FLOW-042]' $(PNR_TOP_DIR)/synth.log
	mv $@.tmp $@

# gate-level runs of that netlist with the kit's cell models: one top-level test from random register
# values, with decodes at L = 1 and 4, a Chase job, and list decodes at L = 32 (N = 128) and
# L = 16 (N = 256) on frames that half the list would miss, and a start from unknown state that
# must leave reset with every handshake and interrupt output known
GATE_CELLS  := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_MACROS := dv/macros/fakeram7_256x256.sv dv/macros/fakeregfile_128x64.sv
GATE_TB_CPP  = $(TOP_TB_CPP) dv/gates/test_gates.cpp
GATE_TB_DEPS = $(GATE_TB_CPP) $(wildcard dv/common/*.h dv/top/*.h dv/data/*.h) dv/model/pcp_model.h sw/pcp_regs.h
GATE_TEST   ?= gates_list_decode

.PHONY: gates gates-top gates-reset-x
gates: gates-reset-x gates-top

gates-reset-x: $(PNR_TOP_DIR)/$(TOP).v
	poppy sim -nospecify --timescale 1ns/1ps $(DEFINES_pnr) +incdir+rtl rtl/pcp_pkg.sv $(GATE_CELLS) \
	  $(GATE_MACROS) $< dv/gates/pcp_reset_x_tb.sv --top pcp_reset_x_tb > $(PNR_TOP_DIR)/reset_x.log 2>&1 || true
	@tail -n 3 $(PNR_TOP_DIR)/reset_x.log
	@grep -qE '^reset-x: [0-9]+ passed, 0 failed$$' $(PNR_TOP_DIR)/reset_x.log

$(PNR_TOP_DIR)/sim/Vpcp_top: $(PNR_TOP_DIR)/$(TOP).v $(GATE_TB_DEPS)
	@mkdir -p $(PNR_TOP_DIR)/sim
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-initial unique --timescale 1ns/1ps --top-module pcp_top $(DEFINES_pnr) $(GATE_CELLS) $(GATE_MACROS) $< \
	  -CFLAGS "$(call data_cflags,$(DEFINES_pnr)) -O1" $(addprefix $(CURDIR)/,$(GATE_TB_CPP)) \
	  --Mdir $(PNR_TOP_DIR)/sim/obj -o ../Vpcp_top > $(PNR_TOP_DIR)/sim/build.log 2>&1 || \
	  { tail -n 40 $(PNR_TOP_DIR)/sim/build.log; exit 1; }

gates-top: $(PNR_TOP_DIR)/sim/Vpcp_top
	$< +verilator+rand+reset+2 +seed=1 $(GATE_TEST) > $(PNR_TOP_DIR)/sim/run.log 2>&1 || true
	@grep -E '^\[(PASS|FAIL)\]' $(PNR_TOP_DIR)/sim/run.log || true
	@grep -qE '^top: [1-9][0-9]* passed, 0 failed$$' $(PNR_TOP_DIR)/sim/run.log

# every net routed (the route step stops otherwise), no router DRC or antenna violation, and at
# both corners setup and hold met in every path group of the report, which holds one worst path a
# group. The reset's recovery and removal checks form the group asynchronous, which every unit
# must show, and the register paths the group of the clock.
define PNR_CHECK
import glob, json, sys
base = glob.glob(f"{sys.argv[1]}/logs/asap7/*/base")[0]
reports = base.replace("/logs/", "/reports/")
metrics = {}
for step in ("5_2_route", "6_report"):
    metrics.update(json.load(open(f"{base}/{step}.json")))
bad = [f"{key} = {metrics.get(key)}" for key in ("detailedroute__route__drc_errors",
       "detailedroute__antenna__violating__nets") if metrics.get(key) != 0]
print(f"cells {metrics['finish__design__instance__count__stdcell']}, "
      f"macros {metrics.get('finish__design__instance__count__macros', 0)}, "
      f"area {metrics['finish__design__instance__area']:.0f} um2, "
      f"nets {metrics['detailedroute__route__net']}, DRC {metrics['detailedroute__route__drc_errors']}, "
      f"setup TNS {metrics['finish__timing__setup__tns']}, hold TNS {metrics['finish__timing__hold__tns']}")
for corner in ("WC", "BC"):
    for delay, name in (("max", "setup"), ("min", "hold")):
        text = open(f"{reports}/corner_{corner}_{delay}.json").read()
        checks = json.loads(text[text.index("{"):])["checks"]
        groups = {path["path_group"]: path for path in checks}
        for group in ("clk", "asynchronous"):
            if group not in groups:
                bad.append(f"{corner} {name}: no path in group {group}")
        for group, path in sorted(groups.items()):
            slack = path["slack"] * 1e12
            print(f"{corner} {name} {group} {slack:.1f} ps, {path['startpoint']} -> {path['endpoint']}")
            if slack < 0:
                bad.append(f"{corner} {name} {group} slack {slack:.1f} ps")
print("\n".join(bad) or "pnr: routed clean, setup and hold met in every path group at both corners")
sys.exit(1 if bad else 0)
endef
export PNR_CHECK

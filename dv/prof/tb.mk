PROF_BUILD   := $(BUILD)/prof
PROF_RTL     := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv \
                $(shell cat rtl/prof/prof.f)
PROF_HARNESS := dv/prof/prof_tb.cpp dv/model/pcp_model.cpp
PROF_DEPS    := $(PROF_RTL) $(PROF_HARNESS) dv/prof/prof_env.h dv/model/pcp_model.h dv/common/tb.h dv/common/port_bits.h \
                rtl/pcp_assert.svh rtl/prof/prof.f dv/prof/tb.mk
PROF_FLAGS   := --cc --exe --assert -Wno-fatal -Wno-lint -Wno-style +incdir+rtl --top-module pcp_prof
PROF_CFLAGS   = -O1 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/prof

# each run is the simulator or Verilator, on the default or the layout parameters; the Verilator
# builds carry coverage, which make coverage takes
PROF_RUNS := sim-default vl-default vl-pnr
PROF_TOOL_sim := $(SIM_VERILATE) --build
PROF_TOOL_vl  := verilator $(VERILATOR_BUILD) $(COV_FLAGS)

.PHONY: test-prof

$(PROF_BUILD)/%/Vpcp_prof: $(PROF_DEPS) $(COV_STAMP)
	@mkdir -p $(PROF_BUILD)/$*
	$(PROF_TOOL_$(firstword $(subst -, ,$*))) $(PROF_FLAGS) $(DEFINES_$(lastword $(subst -, ,$*))) \
	  -CFLAGS "$(PROF_CFLAGS) $(DEFINES_$(lastword $(subst -, ,$*)))" --Mdir $(PROF_BUILD)/$*/obj \
	  -o ../Vpcp_prof $(PROF_RTL) $(PROF_HARNESS) > $(PROF_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(PROF_BUILD)/$*/build.log; exit 1; }

# CASES names tests to run on the Verilator default build alone
PROF_BUILDS := $(if $(CASES),vl-default,$(PROF_RUNS))
$(foreach run,$(PROF_RUNS),$(eval PROF_MODEL_$(run) := $(PROF_BUILD)/$(run)/Vpcp_prof))
$(foreach run,$(PROF_RUNS),$(eval PROF_ARGS_$(run) = $$(CASES) $$(CASE_ARGS) +coverage_dir=.))
TEST_MODELS_test-prof := $(foreach build,$(PROF_BUILDS),$(PROF_MODEL_$(build)))

test-prof: $(if $(FAIL_FAST),,$(TEST_MODELS_test-prof))
	@$(call run_suite,prof,PROF)

TESTS += test-prof

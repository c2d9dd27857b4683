PROF_BUILD   := $(BUILD)/prof
PROF_COVERAGE ?=
PROF_RTL     := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv \
                $(shell cat rtl/prof/prof.f)
PROF_HARNESS := dv/prof/prof_tb.cpp dv/model/pcp_model.cpp
PROF_DEPS    := $(PROF_RTL) $(PROF_HARNESS) dv/prof/prof_env.h dv/model/pcp_model.h dv/common/tb.h dv/common/port_bits.h \
                rtl/pcp_assert.svh rtl/prof/prof.f dv/prof/tb.mk
PROF_FLAGS   := --cc --exe --build --assert $(PROF_COVERAGE) -Wno-fatal -Wno-lint -Wno-style +incdir+rtl --top-module pcp_prof
PROF_CFLAGS   = -O1 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/prof

# each run is the simulator or Verilator, on the default or the layout parameters
PROF_RUNS := sim-default vl-default vl-pnr
PROF_TOOL_sim := $(SIM_VERILATE)
PROF_TOOL_vl  := verilator

.PHONY: test-prof

$(PROF_BUILD)/%/Vpcp_prof: $(PROF_DEPS)
	@mkdir -p $(PROF_BUILD)/$*
	$(PROF_TOOL_$(firstword $(subst -, ,$*))) $(PROF_FLAGS) $(DEFINES_$(lastword $(subst -, ,$*))) \
	  -CFLAGS "$(PROF_CFLAGS) $(DEFINES_$(lastword $(subst -, ,$*)))" --Mdir $(PROF_BUILD)/$*/obj \
	  -o ../Vpcp_prof $(PROF_RTL) $(PROF_HARNESS) > $(PROF_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(PROF_BUILD)/$*/build.log; exit 1; }

# CASES names tests to run on the Verilator default build alone
PROF_RUN_BUILDS := $(if $(CASES),vl-default,$(PROF_RUNS))

test-prof: $(PROF_RUN_BUILDS:%=$(PROF_BUILD)/%/Vpcp_prof)
	@passed=0; failed=0; \
	for r in $(PROF_RUN_BUILDS); do \
	  echo "== $$r"; \
	  $(PROF_BUILD)/$$r/Vpcp_prof $(CASES) $(CASE_ARGS) | tee $(PROF_BUILD)/$$r/run.log || true; \
	  set -- $$(grep -E '^prof: [0-9]+ passed, [0-9]+ failed$$' $(PROF_BUILD)/$$r/run.log || echo "prof: 0 passed, 1 failed"); \
	  passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "prof: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TESTS += test-prof

TOP_BUILD    := $(BUILD)/top
TOP_SEED     ?= 1
TOP_COVERAGE ?= $(COV_FLAGS)
VERILATOR    ?= verilator

# the reduced builds run the tests whose outcome depends on the build
TOP_REDUCED_TESTS := layout reset_values validation validation_model_agrees ring_basic decode_small encode_small \
  scatter_lists abort_in_load stop_idle_reset_block abort_failing_job_every_cycle pack_en_regs

# the reduced binaries also carry the data tests that the data suite runs on those builds
TOP_TB_CPP  := $(wildcard dv/top/*.cpp) dv/model/pcp_model.cpp
TOP_TB_DEPS := $(TOP_TB_CPP) $(wildcard dv/common/*.h dv/top/*.h dv/data/*.h dv/data/test_*.cpp) dv/model/pcp_model.h \
  sw/pcp_regs.h dv/top/tb.mk $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/*/*.sv rtl/*/*.f)
top_cpp      = $(TOP_TB_CPP) $(if $(filter $(1),$(DATA_REDUCED)),$(DATA_REDUCED_CPP))
# The Verilator builds take the flags of the data suite's models, and their files lie as deep in
# the tree, so that the compiler cache serves the compiled design of one default build to the
# other, because it takes paths relative to the working folder.
top_flags    = --cc --exe $(VERILATOR_BUILD) --assert $(TOP_COVERAGE) -Wno-fatal -Wno-lint -Wno-style \
  --top-module pcp_top $(DEFINES_$(1)) -f rtl/pcp.f -CFLAGS "$(call data_cflags,$(DEFINES_$(1))) $(2)" $(call top_cpp,$(1))

$(TOP_BUILD)/%/Vpcp_top: $(TOP_TB_DEPS) $(COV_STAMP)
	@mkdir -p $(TOP_BUILD)/$*
	$(VERILATOR) $(call top_flags,$*) -O3 $(VERILATOR_OPT) --Mdir $(TOP_BUILD)/$* -o Vpcp_top \
	  > $(TOP_BUILD)/$*/build.log 2>&1 || { tail -n 40 $(TOP_BUILD)/$*/build.log; exit 1; }

$(TOP_BUILD)/sim/Vpcp_top: TOP_COVERAGE :=
$(TOP_BUILD)/sim/Vpcp_top: $(TOP_TB_DEPS)
	@mkdir -p $(TOP_BUILD)/sim
	$(SIM_VERILATE) $(call top_flags,default,-O1) --Mdir $(TOP_BUILD)/sim/obj -o ../Vpcp_top \
	  > $(TOP_BUILD)/sim/build.log 2>&1 || { tail -n 40 $(TOP_BUILD)/sim/build.log; exit 1; }

# Every test on the default build and the build-dependent tests on the reduced builds, with one
# closing line over all three. CASES names tests to run on the default build alone, with CASE_ARGS
# such as +cycle_limit=N.
TOP_BUILDS := $(if $(CASES),default,$(BUILDS))

# Each model spreads its tests over worker processes, the longest first. Mutant runs (FAIL_FAST)
# keep to one process, as many of them run at once. On a loaded machine index_wrap alone took 290 s
# of the default build's 730 s, so from three workers on it bounds the run.
TOP_JOBS         ?= $(if $(FAIL_FAST),1,$(JOBS))
TOP_REDUCED_JOBS ?= $(TOP_JOBS)
TOP_FIRST := index_wrap stop_vs_fetch_every_cycle prefetch_prod_write_sweep irq_timeout_write_meets_timeout \
  four_slot_job_errors irq_w1c_same_cycle abort_writeback_same_cycle irq_count_write_meets_record \
  prefetch_fetch_error_in_burst irq_lagging_handler irq_timeout_only abort_race_writeback flush_vs_lookup \
  abort_failing_job_every_cycle
top_run = +seed=$(TOP_SEED) +jobs=$(1) $(TOP_FIRST:%=+first=%) +coverage_dir=. $(if $(FAIL_FAST),+fail_fast)

# the workers name their coverage files after the test, in the run's own folder
$(foreach build,$(BUILDS),$(eval TOP_MODEL_$(build) := $(TOP_BUILD)/$(build)/Vpcp_top))
TOP_ARGS_default = $(call top_run,$(TOP_JOBS)) $(CASES) $(CASE_ARGS)
$(foreach build,$(filter-out default,$(BUILDS)),\
  $(eval TOP_ARGS_$(build) = $$(call top_run,$$(TOP_REDUCED_JOBS)) $$(TOP_REDUCED_TESTS) $$(CASE_ARGS)))
TOP_SHOW := ^\[(PASS|FAIL)\]|^ {4}
TEST_MODELS_test-top := $(foreach build,$(TOP_BUILDS),$(TOP_MODEL_$(build)))
TEST_SHARED_test-top := $(TEST_MODELS_test-top)

test-top: $(if $(FAIL_FAST),,$(TEST_MODELS_test-top))
	@$(call run_suite,top,TOP)

# the same harness under the simulator, on the tests that touch every unit
TOP_SIM_TESTS := reset_values access_types first_access_after_reset ring_basic validation decode_small \
  encode_small scatter_lists abort_in_load four_slot_job_errors stop_idle_reset_block random_init

TEST_MODELS_test-top-sim := $(TOP_BUILD)/sim/Vpcp_top

test-top-sim: $(TOP_BUILD)/sim/Vpcp_top
	@$< +seed=$(TOP_SEED) $(TOP_SIM_TESTS) > $(TOP_BUILD)/sim/run.log 2>&1 || true
	@grep -E '^\[(PASS|FAIL)\]|^    ' $(TOP_BUILD)/sim/run.log || true
	@set -- $$(grep -E '^top: [0-9]+ passed, [0-9]+ failed$$' $(TOP_BUILD)/sim/run.log || echo "top: 0 passed, 1 failed"); \
	echo "top-sim: $$2 passed, $$4 failed"; \
	[ $$4 -eq 0 ]

TESTS += test-top test-top-sim
.PHONY: test-top test-top-sim

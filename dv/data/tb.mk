DATA_BUILD   := $(BUILD)/data
DATA_SEED    ?= 1
DATA_DEFINES ?=
DATA_COVERAGE ?= $(COV_FLAGS)
DATA_PYTHON  ?= python3
VERILATOR    ?= verilator

DATA_CPP    := $(wildcard dv/data/*.cpp) dv/model/pcp_model.cpp
DATA_DEPS   := $(DATA_CPP) $(wildcard dv/data/*.h dv/common/*.h dv/top/top_env.h) dv/model/pcp_model.h \
  sw/pcp_regs.h $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/*/*.sv rtl/*/*.f)
data_cflags = -std=c++17 $(1) -I$(CURDIR)/dv/data -I$(CURDIR)/dv/top -I$(CURDIR)/dv/common \
  -I$(CURDIR)/dv/model -I$(CURDIR)/sw
data_flags  = --cc --exe $(VERILATOR_BUILD) --assert -O3 $(DATA_COVERAGE) -Wno-fatal -Wno-lint -Wno-style \
  --top-module pcp_top $(1) -f rtl/pcp.f -CFLAGS "$(call data_cflags,$(1))" $(VERILATOR_OPT) $(DATA_CPP)
DATA_FLAGS  = $(call data_flags,$(DATA_DEFINES))

# the layout configuration runs the list tests that fit its L·N of 4,096
DATA_PNR_BUILD := $(DATA_BUILD)/pnr
DATA_PNR_TESTS := list_every_n list_leaf_roots list_rate_matching list_tied_metrics list_wrong_path_passes_crc \
  list_right_child_forks list_back_to_back list_abort_sweep list_out_codeword list_l32_every_n \
  list_l32_leaf_roots list_l32_repspc_forks list_l32_rate_matching list_l32_trailing_rate0 list_l32_tied_metrics \
  list_l32_wrong_path_passes_crc list_l32_adaptive list_l32_chase list_l32_abort_sweep list_l32_back_to_back \
  list_l32_validation packed_validation packed_layout_frames packed_leaf_roots

$(DATA_BUILD)/vl/Vpcp_top: $(DATA_DEPS) $(COV_STAMP)
	@mkdir -p $(@D)
	$(VERILATOR) $(DATA_FLAGS) --Mdir $(DATA_BUILD)/vl -o Vpcp_top > $(DATA_BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(DATA_BUILD)/build.log; exit 1; }

$(DATA_PNR_BUILD)/vl/Vpcp_top: $(DATA_DEPS) $(COV_STAMP)
	@mkdir -p $(@D)
	$(VERILATOR) $(call data_flags,$(DEFINES_pnr)) --Mdir $(@D) -o Vpcp_top > $(DATA_PNR_BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(DATA_PNR_BUILD)/build.log; exit 1; }

# the encoder outputs of the block are checked with galois as well, so the python path is passed on
.PHONY: test-data perf
# The default build runs every test and the layout build its list tests, with one closing line over both.
# Mutant runs (FAIL_FAST) and runs of chosen cases (CASES, with CASE_ARGS such as +cycle_limit=N)
# leave the layout build out, because its second compile doubles their time.
DATA_DEFAULT_ONLY := $(FAIL_FAST)$(CASES)
DATA_MODELS := $(DATA_BUILD)/vl/Vpcp_top $(if $(DATA_DEFAULT_ONLY),,$(DATA_PNR_BUILD)/vl/Vpcp_top)
DATA_RUNS := $(RUN_ROOT)/data/default $(if $(DATA_DEFAULT_ONLY),,$(RUN_ROOT)/data/pnr)
TEST_MODELS_test-data := $(DATA_MODELS)
# the top-level default build comes first, because its compiled design serves this default build
TEST_SHARED_test-data := $(BUILD)/top/default/Vpcp_top

# Each model spreads its cases over worker processes, and cover_points runs after them, because it
# counts the cover points of every case. Mutant runs keep to one process, as many of them run at once.
# The longest cases of both builds start first.
DATA_JOBS ?= $(if $(FAIL_FAST),1,$(JOBS))
DATA_PNR_JOBS ?= $(DATA_JOBS)
DATA_FIRST := review_dr23_abort_sweep random_traffic_2 profile_cache random_traffic_1 random_traffic_3 \
  adaptive_abort_sweep chase_abort_each_pattern stage_errors list_codes list_right_child_forks list_out_codeword \
  list_abort_sweep packed_back_to_back packed_noiseless_every_n
data_run = PCP_PYTHON=$(DATA_PYTHON) PCP_DATA_BUILD=$(2) $(1)/vl/Vpcp_top +seed=$(DATA_SEED) +jobs=$(3) \
  $(DATA_FIRST:%=+first=%) +after_all=cover_points +coverage_dir=$(2)

# The two models run side by side from the repository, because the galois checks call the
# reference by its path there. Each run leaves its log and coverage data in its own folder.
test-data: $(DATA_MODELS)
	@status=0; pids=; \
	rm -rf $(DATA_RUNS); mkdir -p $(DATA_RUNS); \
	$(call data_run,$(DATA_BUILD),$(RUN_ROOT)/data/default,$(DATA_JOBS)) $(if $(FAIL_FAST),+fail_fast) $(CASES) \
	  $(CASE_ARGS) > $(RUN_ROOT)/data/default/run.log 2>&1 & pids=$$!; \
	$(if $(DATA_DEFAULT_ONLY),, \
	$(call data_run,$(DATA_PNR_BUILD),$(RUN_ROOT)/data/pnr,$(DATA_PNR_JOBS)) $(DATA_PNR_TESTS) \
	  > $(RUN_ROOT)/data/pnr/run.log 2>&1 & pids="$$pids $$!";) \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for run in $(DATA_RUNS); do \
	  echo "build $$(basename $$run)"; grep -v -E '^data: [0-9]+ passed, [0-9]+ failed$$' $$run/run.log || true; \
	done; \
	awk '/^data: [0-9]+ passed, [0-9]+ failed$$/ { p += $$2; f += $$4; n++ } \
	  END { if (n != $(words $(DATA_RUNS))) f += 1; printf "data: %d passed, %d failed\n", p, f; exit f > 0 }' \
	  $(DATA_RUNS:%=%/run.log) && [ $$status -eq 0 ]

# the reduced builds run the data tests whose outcome depends on the build, one traffic seed each;
# the top-level testbench links them into its reduced binaries, so each configuration is built once
DATA_REDUCED            := nolist nocombine
DATA_REDUCED_CPP        := $(wildcard dv/data/test_list.cpp dv/data/test_list32.cpp dv/data/test_adaptive.cpp \
  dv/data/test_combine.cpp \
  dv/data/test_random.cpp dv/data/test_chase.cpp dv/data/test_packed.cpp \
  dv/data/test_packed_decode.cpp)
DATA_REDUCED_nolist     := ^((list|adaptive|packed)_|chase_(pattern_passes|all_patterns_fail|abort_each_pattern|reset)$$)
DATA_REDUCED_nocombine  := ^((comb|packed)_|chase_(combine_out_codeword|ranking)$$)
DATA_TRAFFIC_nolist     := random_traffic_1
DATA_TRAFFIC_nocombine  := random_traffic_2

.PHONY: $(DATA_REDUCED:%=test-data-%)
$(foreach build,$(DATA_REDUCED),$(eval TEST_MODELS_test-data-$(build) := $(BUILD)/top/$(build)/Vpcp_top))
$(foreach build,$(DATA_REDUCED),$(eval TEST_SHARED_test-data-$(build) := $(BUILD)/top/$(build)/Vpcp_top))
$(DATA_REDUCED:%=test-data-%): test-data-%: $(BUILD)/top/%/Vpcp_top
	@status=0; run=$(RUN_ROOT)/data/$*; \
	rm -rf $$run; mkdir -p $$run; \
	tests="$$($< --list | grep -E '$(DATA_REDUCED_$*)' || true) $(DATA_TRAFFIC_$*)"; \
	$< +seed=$(DATA_SEED) $(if $(FAIL_FAST),+fail_fast) +coverage_dir=$$run $$tests > $$run/run.log 2>&1 || status=1; \
	grep -v -E '^top: [0-9]+ passed, [0-9]+ failed$$' $$run/run.log || true; \
	set -- $$(grep -E '^top: [0-9]+ passed, [0-9]+ failed$$' $$run/run.log || echo "top: 0 passed, 1 failed"); \
	echo "data-$*: $$2 passed, $$4 failed"; \
	[ $$4 -eq 0 ] && [ $$status -eq 0 ]

TESTS += $(DATA_REDUCED:%=test-data-%)

# outside make test: the performance runs
perf: $(DATA_BUILD)/vl/Vpcp_top
	PCP_DATA_BUILD=$(DATA_BUILD) $< --perf +seed=$(DATA_SEED)

TESTS += test-data

# outside make test: the three random traffic tests on more suite seeds, one log per seed
RANDOM_LONG_SEEDS ?= 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17
RANDOM_LONG_DIR   := $(DATA_BUILD)/random-long

.PHONY: random-long
random-long: $(DATA_BUILD)/vl/Vpcp_top
	@rm -rf $(RANDOM_LONG_DIR); mkdir -p $(RANDOM_LONG_DIR); \
	printf '%s\n' $(RANDOM_LONG_SEEDS) | xargs -P $(JOBS) -I{} sh -c 'PCP_DATA_BUILD=$(DATA_BUILD) $< +seed={} \
	  random_traffic_1 random_traffic_2 random_traffic_3 > $(RANDOM_LONG_DIR)/seed{}.log 2>&1 || true'; \
	for seed in $(RANDOM_LONG_SEEDS); do \
	  echo "seed $$seed"; grep -v -E '^data: [0-9]+ passed, [0-9]+ failed$$' $(RANDOM_LONG_DIR)/seed$$seed.log || true; \
	done; \
	awk '/^data: [0-9]+ passed, [0-9]+ failed$$/ { p += $$2; f += $$4; n++ } \
	  END { if (n != $(words $(RANDOM_LONG_SEEDS))) f += 1; \
	    printf "random-long: %d passed, %d failed over %d seeds\n", p, f, $(words $(RANDOM_LONG_SEEDS)); exit f > 0 }' \
	  $(RANDOM_LONG_SEEDS:%=$(RANDOM_LONG_DIR)/seed%.log)

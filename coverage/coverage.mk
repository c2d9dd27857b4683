COV_BUILD   = $(BUILD)/coverage
COV_MODELS  = $(COV_BUILD)/models
COV_FLAGS  := --coverage-line --coverage-user
COV_PYTHON ?= python3
COV_TIMEOUT ?= 3600

# The top-level models of make test are built with coverage, so that this target runs the same
# binaries and builds no top-level model of its own. A change of the flags rebuilds them.
COV_TOP_BINS  := $(BUILDS:%=$(TOP_BUILD)/%/Vpcp_top)
COV_DATA_BINS := $(DATA_BUILD)/vl/Vpcp_top $(DATA_PNR_BUILD)/vl/Vpcp_top
COV_STAMP     := $(BUILD)/coverage_flags.txt
$(shell mkdir -p $(BUILD) && { echo '$(COV_FLAGS)' | cmp -s - $(COV_STAMP) || echo '$(COV_FLAGS)' > $(COV_STAMP); })

$(COV_TOP_BINS): TOP_COVERAGE := $(COV_FLAGS)
$(COV_DATA_BINS): DATA_COVERAGE := $(COV_FLAGS)
$(COV_TOP_BINS) $(COV_DATA_BINS): $(COV_STAMP)

# Every run writes run.log and its .dat files into a folder of its own. The report fails a run
# that left no log, no closing line or no data.
# the two longest runs come first
COV_RUNS := top/default data/default $(filter-out default,$(BUILDS:%=top/%)) data/pnr $(DATA_REDUCED:%=data/%) \
  core/default core/pnr $(ENC_CONFIGS:%=enc/%) prof/vl-default prof/vl-pnr dma/default dma/nocombine list/default list/pnr

.PHONY: coverage coverage-runs $(COV_RUNS:%=coverage-%)

coverage:
	@rm -rf $(COV_RUNS:%=$(COV_BUILD)/%)
	@-$(MAKE) --no-print-directory -k -j$(JOBS) coverage-runs
	@$(COV_PYTHON) coverage/report.py $(COV_BUILD) coverage/exclusions.txt $(COV_RUNS)

coverage-runs: $(COV_RUNS:%=coverage-%)

# $(1) is the run's folder, $(2) the working folder, $(3) the command
cov_run = mkdir -p $(COV_BUILD)/$(1) && \
  (cd $(2) && timeout --kill-after=30 $(COV_TIMEOUT) $(3)) > $(COV_BUILD)/$(1)/run.log 2>&1 || true

# $(1) is the run's folder, $(2) the make variables, $(3) the model; a failed build leaves its log as the run's
cov_model = mkdir -p $(COV_BUILD)/$(1) && \
  { $(MAKE) --no-print-directory $(2) $(3) > $(COV_BUILD)/$(1)/build.log 2>&1 || \
    { cp $(COV_BUILD)/$(1)/build.log $(COV_BUILD)/$(1)/run.log; false; }; }

# Top level: every test on the default build, the build-dependent tests on the reduced builds.
# make test-top runs the same tests and leaves its data beside the model, so a run of it that is
# newer than the model is taken as it is.
$(BUILDS:%=coverage-top/%): coverage-top/%: $(TOP_BUILD)/%/Vpcp_top
	@if [ $(TOP_BUILD)/$*/run.log -nt $< ] && grep -qE '^top: [0-9]+ passed, [0-9]+ failed$$' $(TOP_BUILD)/$*/run.log; then \
	  mkdir -p $(COV_BUILD)/top/$* && cp $(TOP_BUILD)/$*/run.log $(COV_BUILD)/top/$*/ && \
	  find $(TOP_BUILD)/$* -maxdepth 1 -name '*.dat' -newer $< -exec ln -f {} $(COV_BUILD)/top/$*/ \; ; \
	else \
	  $(call cov_run,top/$*,.,$(CURDIR)/$< +seed=$(TOP_SEED) +coverage_dir=$(CURDIR)/$(COV_BUILD)/top/$* \
	    $(if $(filter default,$*),,$(TOP_REDUCED_TESTS))); \
	fi

# make test-data runs the same tests and leaves its data in cov/ beside each model, one file a test
# whichever worker ran it, so a run of it that is newer than the model is taken as it is
cov_take = [ -d $(1)/cov ] && [ $(1)/cov -nt $(1)/vl/Vpcp_top ] && [ $(2) -nt $(1)/vl/Vpcp_top ] && \
  grep -qE '^data: [0-9]+ passed, [0-9]+ failed$$' $(2) && mkdir -p $(COV_BUILD)/$(3) && \
  cp $(2) $(COV_BUILD)/$(3)/run.log && find $(1)/cov -name '*.dat' -exec ln -f {} $(COV_BUILD)/$(3)/ \;

coverage-data/default: $(DATA_BUILD)/vl/Vpcp_top
	@{ $(call cov_take,$(DATA_BUILD),$(DATA_BUILD)/default.log,data/default); } || \
	{ $(call cov_run,data/default,.,env PCP_PYTHON=$(DATA_PYTHON) PCP_DATA_BUILD=$(COV_BUILD)/data/default \
	  $< +seed=$(DATA_SEED) +jobs=$(DATA_JOBS) +after_all=cover_points +coverage_dir=$(COV_BUILD)/data/default); }

coverage-data/pnr: $(DATA_PNR_BUILD)/vl/Vpcp_top
	@{ $(call cov_take,$(DATA_PNR_BUILD),$(DATA_PNR_BUILD)/run.log,data/pnr); } || \
	{ $(call cov_run,data/pnr,.,env PCP_PYTHON=$(DATA_PYTHON) PCP_DATA_BUILD=$(COV_BUILD)/data/pnr \
	  $< +seed=$(DATA_SEED) +jobs=$(DATA_PNR_JOBS) +coverage_dir=$(COV_BUILD)/data/pnr $(DATA_PNR_TESTS)); }

# the reduced builds elaborate code of their own, which their data tests reach
$(DATA_REDUCED:%=coverage-data/%): coverage-data/%: $(TOP_BUILD)/%/Vpcp_top
	@$(call cov_run,data/$*,.,$< +seed=$(DATA_SEED) +coverage_dir=$(COV_BUILD)/data/$* \
	  $$($< --list | grep -E '$(DATA_REDUCED_$*)' || true) $(DATA_TRAFFIC_$*))

# the harnesses of core, encoder and list write coverage.dat into the working folder
coverage-core/default coverage-core/pnr: coverage-core/%:
	@$(call cov_model,core/$*,CORE_BUILD=$(COV_MODELS)/core CORE_COVERAGE="$(COV_FLAGS)",$(COV_MODELS)/core/$*/vl/Vpcp_dec_core) && \
	$(call cov_run,core/$*,$(COV_BUILD)/core/$*,$(CURDIR)/$(COV_MODELS)/core/$*/vl/Vpcp_dec_core +seed=$(CORE_SEED) \
	  $(if $(filter pnr,$*),+quick)) || true

$(ENC_CONFIGS:%=coverage-enc/%): coverage-enc/%:
	@$(call cov_model,enc/$*,ENC_BUILD=$(COV_MODELS)/enc ENC_COVERAGE="$(COV_FLAGS)",$(COV_MODELS)/enc/enc_$*/Venc) && \
	$(call cov_run,enc/$*,$(COV_BUILD)/enc/$*,$(CURDIR)/$(COV_MODELS)/enc/enc_$*/Venc $(ENC_RUN_FLAGS)) || true

coverage-list/default coverage-list/pnr: coverage-list/%:
	@$(call cov_model,list/$*,,$(COV_MODELS)/list/$*/vl/Vpcp_list) && \
	$(call cov_run,list/$*,$(COV_BUILD)/list/$*,$(CURDIR)/$(COV_MODELS)/list/$*/vl/Vpcp_list +seed=$(LIST_SEED) \
	  $(if $(filter pnr,$*),+quick)) || true

$(COV_MODELS)/list/%/vl/Vpcp_list: $(LIST_TB_DEPS)
	@mkdir -p $(@D)
	verilator --cc --exe --build -j $(VERILATOR_JOBS) --assert $(COV_FLAGS) -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --top-module pcp_list $(LIST_DEFINES_$*) $(LIST_RTL) \
	  -CFLAGS "-std=c++17 -O2 $(LIST_DEFINES_$*) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/common" \
	  $(LIST_TB_CPP) --Mdir $(@D) -o Vpcp_list

# the unit builds that make test compiles with the simulator are compiled with Verilator here
coverage-prof/vl-default coverage-prof/vl-pnr: coverage-prof/%:
	@$(call cov_model,prof/$*,PROF_BUILD=$(COV_MODELS)/prof PROF_COVERAGE="$(COV_FLAGS)",$(COV_MODELS)/prof/$*/Vpcp_prof) && \
	$(call cov_run,prof/$*,.,$(COV_MODELS)/prof/$*/Vpcp_prof +coverage_dir=$(COV_BUILD)/prof/$*) || true

coverage-dma/default coverage-dma/nocombine: coverage-dma/%:
	@$(call cov_model,dma/$*,DMA_BUILD=$(COV_MODELS)/dma DMA_COVERAGE="$(COV_FLAGS)" SIM_VERILATE=verilator,$(COV_MODELS)/dma/$*/Vpcp_dma) && \
	$(call cov_run,dma/$*,.,$(COV_MODELS)/dma/$*/Vpcp_dma +coverage_dir=$(COV_BUILD)/dma/$*) || true

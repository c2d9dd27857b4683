COV_BUILD   = $(BUILD)/coverage
COV_FLAGS  := --coverage-line --coverage-user
COV_SUITES := top data core prof dma enc
COV_PYTHON ?= python3

.PHONY: coverage $(COV_SUITES:%=coverage-%)

# every suite is built into its own folder and run on the seeds of make test; a suite that fails
# still leaves its data, and the report counts a suite without data as failed
coverage:
	@mkdir -p $(COV_BUILD)
	@-$(MAKE) --no-print-directory -k -j$(JOBS) $(COV_SUITES:%=coverage-%)
	@$(COV_PYTHON) coverage/report.py $(COV_BUILD) coverage/exclusions.txt $(COV_SUITES)

# each run leaves run.log and its .dat files in a folder of its own; those of an earlier run go first
cov_clean = mkdir -p $(COV_BUILD)/$(1) && \
  find $(COV_BUILD)/$(1) \( -name run.log -o -name '*.dat' \) ! -name '*__verFiles.dat' -delete

coverage-top:
	@$(call cov_clean,top)
	@$(MAKE) --no-print-directory TOP_BUILD=$(COV_BUILD)/top TOP_COVERAGE="$(COV_FLAGS)" test-top \
	  > $(COV_BUILD)/top.log 2>&1 || true

coverage-data:
	@$(call cov_clean,data)
	@$(MAKE) --no-print-directory DATA_BUILD=$(COV_BUILD)/data DATA_COVERAGE="$(COV_FLAGS)" \
	  $(COV_BUILD)/data/vl/Vpcp_top > $(COV_BUILD)/data.log 2>&1
	@mkdir -p $(COV_BUILD)/data/run
	@PCP_PYTHON=$(DATA_PYTHON) PCP_DATA_BUILD=$(COV_BUILD)/data $(COV_BUILD)/data/vl/Vpcp_top +seed=$(DATA_SEED) \
	  +coverage_dir=$(COV_BUILD)/data/run > $(COV_BUILD)/data/run/run.log 2>&1 || true

# these two harnesses write coverage.dat into the working folder
coverage-core:
	@$(call cov_clean,core)
	@$(MAKE) --no-print-directory CORE_BUILD=$(COV_BUILD)/core CORE_COVERAGE="$(COV_FLAGS)" \
	  $(COV_BUILD)/core/default/vl/Vpcp_dec_core $(COV_BUILD)/core/pnr/vl/Vpcp_dec_core > $(COV_BUILD)/core.log 2>&1
	@for build in default pnr; do \
	  flags=$$([ $$build = default ] || echo +quick); \
	  (cd $(COV_BUILD)/core/$$build && ./vl/Vpcp_dec_core +seed=$(CORE_SEED) $$flags > run.log 2>&1) || true; \
	done

coverage-enc:
	@$(call cov_clean,enc)
	@$(MAKE) --no-print-directory ENC_BUILD=$(COV_BUILD)/enc ENC_COVERAGE="$(COV_FLAGS)" \
	  $(ENC_CONFIGS:%=$(COV_BUILD)/enc/enc_%/Venc) > $(COV_BUILD)/enc.log 2>&1
	@for config in $(ENC_CONFIGS); do \
	  (cd $(COV_BUILD)/enc/enc_$$config && ./Venc $(ENC_RUN_FLAGS) > run.log 2>&1) || true; \
	done

# the unit builds that make test compiles with the simulator are compiled with Verilator here
coverage-prof:
	@$(call cov_clean,prof)
	@$(MAKE) --no-print-directory PROF_BUILD=$(COV_BUILD)/prof PROF_COVERAGE="$(COV_FLAGS)" \
	  $(COV_BUILD)/prof/vl-default/Vpcp_prof $(COV_BUILD)/prof/vl-pnr/Vpcp_prof > $(COV_BUILD)/prof.log 2>&1
	@for run in vl-default vl-pnr; do \
	  $(COV_BUILD)/prof/$$run/Vpcp_prof +coverage_dir=$(COV_BUILD)/prof/$$run > $(COV_BUILD)/prof/$$run/run.log 2>&1 || true; \
	done

coverage-dma:
	@$(call cov_clean,dma)
	@$(MAKE) --no-print-directory DMA_BUILD=$(COV_BUILD)/dma DMA_COVERAGE="$(COV_FLAGS)" SIM_VERILATE=verilator \
	  $(COV_BUILD)/dma/default/Vpcp_dma $(COV_BUILD)/dma/nocombine/Vpcp_dma > $(COV_BUILD)/dma.log 2>&1
	@for build in default nocombine; do \
	  $(COV_BUILD)/dma/$$build/Vpcp_dma +coverage_dir=$(COV_BUILD)/dma/$$build > $(COV_BUILD)/dma/$$build/run.log 2>&1 || true; \
	done

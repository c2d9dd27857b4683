COV_PYTHON ?= python3

# The runs of make test whose data the report takes, each named SUITE/BUILD after its folder in
# $(COV_BUILD). The two longest come first.
COV_RUNS := top/default data/default $(filter-out top/default,$(BUILDS:%=top/%)) data/pnr $(DATA_REDUCED:%=data/%) \
  core/default core/pnr core/packed core/packed_pnr $(ENC_CONFIGS:%=enc/%) prof/vl-default prof/vl-pnr dma/vl-default dma/vl-nocombine \
  list/default list/pnr list/ptr-default list/ptr-pnr

# the files whose change makes a run's data stale
COV_SOURCES := -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.h' -o -name '*.mk' \
  -o -name '*.py' -o -name Makefile

# the suite target that leaves a run's data: test-SUITE-BUILD where there is one, else test-SUITE
cov_target = $(or $(filter test-$(subst /,-,$(1)),$(TESTS)),test-$(firstword $(subst /, ,$(1))))

.PHONY: coverage

# make test has normally left every run. A run without its log, closing line or data, or older
# than a source file or the coverage flags, is run again by its suite first. The report fails a
# run that still lacks any of them.
coverage:
	@stale=; \
	for entry in $(foreach run,$(COV_RUNS),$(run):$(call cov_target,$(run))); do \
	  run=$${entry%%:*}; target=$${entry#*:}; folder=$(COV_BUILD)/$$run; \
	  if [ ! -f $$folder/run.log ] || ! grep -qE '^.*: [0-9]+ passed, [0-9]+ failed$$' $$folder/run.log || \
	     [ -z "$$(find $$folder -maxdepth 1 -name '*.dat' -print -quit)" ] || \
	     [ $(COV_STAMP) -nt $$folder/run.log ] || \
	     [ -n "$$(find rtl dv sw tools Makefile -newer $$folder/run.log -type f \( $(COV_SOURCES) \) -print -quit)" ]; then \
	    case " $$stale " in *" $$target "*) ;; *) stale="$$stale $$target" ;; esac; \
	  fi; \
	done; \
	if [ -n "$$stale" ]; then \
	  echo "coverage: running$$stale, whose data make test did not leave"; \
	  $(MAKE) --no-print-directory test TESTS="$$stale" TEST_LOG=$(COV_BUILD)/test || true; \
	fi
	@$(COV_PYTHON) coverage/report.py $(COV_BUILD) coverage/exclusions.txt $(COV_RUNS)

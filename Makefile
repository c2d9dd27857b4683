SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

BUILD := build
JOBS  ?= $(shell nproc)
TOP   ?= pcp_top
RTL_F ?= rtl/pcp.f

# shipped builds, then the reduced configuration for layout
BUILDS            := default nolist nocombine
DEFINES_default   :=
DEFINES_nolist    := -DPCP_LIST_EN=0
DEFINES_nocombine := -DPCP_COMBINE_EN=0
DEFINES_pnr       := -DPCP_LANES=16 -DPCP_N_MAX_LOG2=12

LINT_WAIVERS := rtl/lint_waivers.vlt

# python must not import the repository's own folders as packages
export PYTHONSAFEPATH := 1

# a compiler cache shares the unchanged parts of repeated model builds, those of the mutant
# copies under build/ included, which is why paths are taken relative to the repository
ifneq ($(shell command -v ccache),)
export OBJCACHE         ?= ccache
export CCACHE_DIR       ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR   ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= true
endif

# Verilated models use every core unless told otherwise. Their files are compiled one by one
# instead of in groups sized by the core count, so that the generated code is the same on any
# machine and a one-line change of the RTL recompiles only the files it touched.
VERILATOR_JOBS ?= $(JOBS)
VERILATOR_BUILD = --build -j $(VERILATOR_JOBS) --output-groups 0

# The models compile their construction code without optimization, because at -O1 one of the
# data model's files took 316 s of CPU time to compile and at -O0 14 s, with the same results and
# coverage data. The harness and the evaluation code take -O1 in every model, the decode core's
# and the list manager's included: at -O2 one file of the core's model took 498 s of CPU time and
# the whole model 944 s, at -O1 7 s and 172 s, for a run of its layout geometry 10 % longer.
verilator_opt = -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_GLOBAL=$(1) -MAKEFLAGS OPT_SLOW=-O0
VERILATOR_OPT := $(call verilator_opt,-O1)

# Every model that make test runs on Verilator carries coverage, so that make coverage takes the
# data of those runs and builds and runs nothing again. A change of the flags rebuilds the models.
COV_BUILD := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_STAMP := $(BUILD)/coverage_flags.txt
$(shell mkdir -p $(BUILD) && { echo '$(COV_FLAGS)' | cmp -s - $(COV_STAMP) || echo '$(COV_FLAGS)' > $(COV_STAMP); })

# A full run of a suite leaves each build's log and coverage data in $(COV_BUILD)/<suite>/<build>.
# A run of chosen cases (CASES) or a mutant run (FAIL_FAST) writes under $(BUILD)/partial instead,
# so that it never stands in for a full run.
RUN_ROOT = $(if $(CASES)$(FAIL_FAST),$(BUILD)/partial,$(COV_BUILD))

# The runs of one suite, with one closing line over them. $(1) is the suite, $(2) the prefix of
# its variables: <PREFIX>_BUILDS, and for each build <PREFIX>_MODEL_<build> and
# <PREFIX>_ARGS_<build>. <PREFIX>_SHOW, where it is set, picks the lines of each log that are
# shown. Each run works in its own folder, where the harnesses that write coverage.dat into the
# working folder leave it. The runs go side by side. A mutant run builds and runs one build at a
# time, the last listed first because the reduced builds come last and run soonest, and stops at
# the first that fails. A model that does not build ends it without a closing line.
define run_suite
status=0; broken=; pids=; \
rm -rf $(foreach build,$($(2)_BUILDS),$(RUN_ROOT)/$(1)/$(build)); \
$(foreach build,$(if $(FAIL_FAST),$(call reverse,$($(2)_BUILDS)),$($(2)_BUILDS)),$(call run_build,$(RUN_ROOT)/$(1)/$(build),$($(2)_MODEL_$(build)),$($(2)_ARGS_$(build)))) \
for pid in $$pids; do wait $$pid || status=1; done; \
if [ -n "$$broken" ]; then echo "$(1): $$broken did not build"; exit 1; fi; \
passed=0; failed=0; \
for log in $(foreach build,$($(2)_BUILDS),$(RUN_ROOT)/$(1)/$(build)/run.log); do \
  [ -f $$log ] || continue; \
  echo "== $$(basename $$(dirname $$log))"; \
  $(if $($(2)_SHOW),grep -E '$($(2)_SHOW)' $$log || true,cat $$log); \
  set -- $$(grep -E ': [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed$$/\1 \2/'); \
  [ $$# -eq 2 ] || set -- 0 1; \
  passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
done; \
[ $$status -eq 0 ] || [ $$failed -gt 0 ] || failed=1; \
echo "$(1): $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

# $(1) is the run's folder, $(2) the model, $(3) its arguments
define run_build
if [ -z "$(FAIL_FAST)" ]; then \
  mkdir -p $(1) && (cd $(1) && exec $(CURDIR)/$(2) $(3)) > $(1)/run.log 2>&1 & pids="$$pids $$!"; \
elif [ $$status -eq 0 ]; then \
  if $(MAKE) --no-print-directory $(2); then \
    mkdir -p $(1) && (cd $(1) && exec $(CURDIR)/$(2) $(3)) > $(1)/run.log 2>&1 || status=1; \
  else \
    broken=$(2); status=1; \
  fi; \
fi;
endef

TESTS :=

include tools/sim.mk tools/synth.mk
include $(wildcard dv/*/tb.mk)
include formal/formal.mk
include coverage/coverage.mk

.PHONY: ci check-tools lint test elab mutants clean FORCE

ci:
	@status=0; \
	for target in lint test elab formal formal-sim coverage mutants; do \
	  $(MAKE) --no-print-directory -k $$target || status=1; \
	done; \
	exit $$status

check-tools:
	@missing=0; \
	for tool in verilator verible-verilog-format slang sby yosys yosys-abc yices-smt2 bitwuzla btormc $(SIM_TOOLS) $(SYNTH_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; missing=1; }; \
	done; \
	exit $$missing

# formatting
RTL_SOURCES  := $(shell find rtl -name '*.sv' -o -name '*.svh')
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2 --wrap_spaces=2 \
                $(foreach item,formal_parameters named_parameter named_port port_declarations,--$(item)_indentation=indent) \
                $(foreach item,assignment_statement case_items class_member_variable distribution_items \
                  enum_assignment_statement formal_parameters module_net_variable named_parameter named_port \
                  port_declarations struct_union_members,--$(item)_alignment=preserve)

.PHONY: format format-check
format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

format-check:
	@status=0; \
	for file in $(RTL_SOURCES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$file > /dev/null 2>&1 || { echo "$$file: not formatted"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "format-check: clean"; else echo "format-check: run make format"; fi; \
	exit $$status

# lint, the builds side by side
lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target format-check $(BUILDS:%=lint-%)

.PHONY: $(BUILDS:%=lint-%) lint-pnr
$(BUILDS:%=lint-%) lint-pnr: lint-%:
	@status=0; \
	echo "verilator lint, build $*"; \
	verilator --lint-only --quiet -Wall $(DEFINES_$*) $(LINT_WAIVERS) -f $(RTL_F) --top-module $(TOP) || status=1; \
	echo "slang, build $*"; \
	slang --quiet -Werror $(DEFINES_$*) -f $(RTL_F) --top $(TOP) || status=1; \
	if [ $$status -eq 0 ]; then echo "lint-$*: clean"; else echo "lint-$*: FAILED"; fi; \
	exit $$status

# Test suites run side by side, each into its own log, the longest first. A model that two of
# them take (TEST_SHARED_<target> lists those of each) is built before any suite starts, because
# two suites must not build the same model at once. That step has every core to itself. Each
# suite then builds its own models, and all builds share the job slots of this make.
TEST_LOG     := $(BUILD)/test
# On two cores of a 2.0 GHz machine the core and data suites each ran past 3,600 s, builds
# included, so a suite is given 5,400 s before it counts as hung.
TEST_TIMEOUT ?= 5400
# The core's default run is one process of more than 1,900 s of CPU time on such a machine, the
# longest chain of any suite, so the core goes first.
TEST_FIRST   := test-core test-data test-top test-list test-top-sim test-dma test-data-nocombine test-enc \
                test-nodes test-model test-data-nolist
TEST_ORDER    = $(foreach test,$(TEST_FIRST),$(filter $(test),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))
test_taken    = $(foreach test,$(TESTS),$(TEST_SHARED_$(test)))
TEST_SHARED   = $(sort $(foreach model,$(test_taken),$(if $(word 2,$(filter $(model),$(test_taken))),$(model))))

test:
	@rm -rf $(TEST_LOG)
	@mkdir -p $(TEST_LOG)
	@-$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_ORDER:test-%=$(TEST_LOG)/%.rc)
	@passed=0; failed=0; \
	if [ -z "$(strip $(TESTS))" ]; then \
	  echo "test: no testbench found"; failed=1; \
	fi; \
	for name in $(TEST_ORDER:test-%=%); do \
	  rc=$$(cat $(TEST_LOG)/$$name.rc 2>/dev/null || echo missing); \
	  echo "$$name: ran $$(cat $(TEST_LOG)/$$name.time 2>/dev/null || echo '?') s," \
	    "$$(cat $(TEST_LOG)/$$name.cpu 2>/dev/null || echo '?') s of CPU time"; \
	  line=$$(grep -E "^$$name: [0-9]+ passed, [0-9]+ failed$$" $(TEST_LOG)/$$name.log | tail -n 1 || true); \
	  if [ -z "$$line" ]; then \
	    echo "$$name: no closing line (exit status $$rc)"; \
	    failed=$$((failed + 1)); \
	    continue; \
	  fi; \
	  set -- $$line; \
	  passed=$$((passed + $$2)); \
	  failed=$$((failed + $$4)); \
	  if [ "$$rc" != 0 ] && [ "$$4" = 0 ]; then \
	    echo "$$name: exit status $$rc"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# a shared model that does not build fails the suites that take it, in their own logs
$(TEST_LOG)/shared.done:
	@$(if $(TEST_SHARED),$(MAKE) --no-print-directory -k $(TEST_SHARED) || true)
	@touch $@

$(TEST_LOG)/%.rc: FORCE | $(TEST_LOG)/shared.done
	@start=$$(date +%s); \
	if timeout --kill-after=30 $(TEST_TIMEOUT) $(MAKE) --no-print-directory test-$* > $(TEST_LOG)/$*.log 2>&1; \
	then rc=0; else rc=$$?; fi; \
	echo $$(( $$(date +%s) - start )) > $(TEST_LOG)/$*.time; \
	times > $(TEST_LOG)/$*.times; \
	tail -n 1 $(TEST_LOG)/$*.times \
	  | awk '{ t = 0; for (i = 1; i <= 2; ++i) { split($$i, a, /[ms]/); t += a[1] * 60 + a[2] } printf "%d\n", t }' \
	  > $(TEST_LOG)/$*.cpu; \
	echo $$rc > $@
	@cat $(TEST_LOG)/$*.log

# the models of one suite alone, which the mutant baselines build before their runs
.SECONDEXPANSION:
models-%: $$(TEST_MODELS_test-$$*) ;

# elab, synth, pnr and the gate-level recipes are in tools/synth.mk
elab: $(BUILDS:%=elab-%)

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

FORCE:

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
	for tool in verilator verible-verilog-format slang sby yosys yosys-abc yices-smt2 $(SIM_TOOLS) $(SYNTH_TOOLS); do \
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

# lint
lint: format-check $(BUILDS:%=lint-%)

.PHONY: $(BUILDS:%=lint-%) lint-pnr
$(BUILDS:%=lint-%) lint-pnr: lint-%:
	@status=0; \
	echo "verilator lint, build $*"; \
	verilator --lint-only --quiet -Wall $(DEFINES_$*) $(LINT_WAIVERS) -f $(RTL_F) --top-module $(TOP) || status=1; \
	echo "slang, build $*"; \
	slang --quiet -Werror $(DEFINES_$*) -f $(RTL_F) --top $(TOP) || status=1; \
	if [ $$status -eq 0 ]; then echo "lint-$*: clean"; else echo "lint-$*: FAILED"; fi; \
	exit $$status

# test suites run side by side, each into its own log
TEST_LOG     := $(BUILD)/test
TEST_TIMEOUT ?= 3600

test:
	@rm -rf $(TEST_LOG)
	@mkdir -p $(TEST_LOG)
	@-$(MAKE) --no-print-directory -k -j$(JOBS) $(TESTS:test-%=$(TEST_LOG)/%.rc)
	@passed=0; failed=0; \
	if [ -z "$(strip $(TESTS))" ]; then \
	  echo "test: no testbench found"; failed=1; \
	fi; \
	for name in $(TESTS:test-%=%); do \
	  rc=$$(cat $(TEST_LOG)/$$name.rc 2>/dev/null || echo missing); \
	  echo "$$name: ran $$(cat $(TEST_LOG)/$$name.time 2>/dev/null || echo '?') s"; \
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

$(TEST_LOG)/%.rc: FORCE
	@start=$$(date +%s); \
	if timeout --kill-after=30 $(TEST_TIMEOUT) $(MAKE) --no-print-directory test-$* > $(TEST_LOG)/$*.log 2>&1; \
	then rc=0; else rc=$$?; fi; \
	echo $$(( $$(date +%s) - start )) > $(TEST_LOG)/$*.time; \
	echo $$rc > $@
	@cat $(TEST_LOG)/$*.log

# elab, synth, pnr and the gate-level recipes are in tools/synth.mk
elab: $(BUILDS:%=elab-%)

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

FORCE:

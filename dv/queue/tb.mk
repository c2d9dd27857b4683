# registers, queues and interrupts: unit testbench on the default build, then on the layout's
# reduced configuration, whose validation limits differ. A mutant run (FAIL_FAST) takes the shorter
# reduced run first and stops at the first build that fails.

QUEUE_SEEDS     ?= 20
QUEUE_PNR_SEEDS ?= 4
QUEUE_ARGS_default := +seeds=$(QUEUE_SEEDS)
QUEUE_ARGS_pnr     := +seeds=$(QUEUE_PNR_SEEDS) +short

QUEUE_BUILDS := $(if $(FAIL_FAST),pnr default,default pnr)

# one build: its failures, one count line, and the sums in passed and failed
define QUEUE_RUN
log=$(BUILD)/queue/$(1).log; \
rc=0; \
$(SIM) $(DEFINES_$(1)) -f dv/queue/queue.f --top pcp_queue_tb +seed=1 $(QUEUE_ARGS_$(1)) \
  > $$log 2>&1 || rc=$$?; \
grep -E '^FAIL|FATAL|Error' $$log || true; \
set -- $$(grep -E '^queue: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || echo "queue: 0 passed, 1 failed"); \
if [ $$rc -ne 0 ] && [ $$4 -eq 0 ]; then set -- queue: $$2 passed, 1 failed; fi; \
echo "build $(1): $$2 passed, $$4 failed"; \
passed=$$((passed + $$2)); \
failed=$$((failed + $$4))
endef

.PHONY: test-queue
test-queue:
	@mkdir -p $(BUILD)/queue
	@passed=0; failed=0; \
	$(foreach build,$(QUEUE_BUILDS),if [ -z "$(FAIL_FAST)" ] || [ $$failed -eq 0 ]; then $(call QUEUE_RUN,$(build)); fi;) \
	echo "queue: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TESTS += test-queue

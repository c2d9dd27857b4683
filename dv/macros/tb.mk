MACROS_BUILD := build/macros
MACROS_SRC   := +incdir+rtl rtl/common/pcp_ram_1rw.sv rtl/common/pcp_ram_1r1w.sv \
  dv/macros/fakeram7_256x256.sv dv/macros/fakeregfile_128x64.sv dv/macros/tb.sv

# the wrappers run the same traffic as flops and as macros, each against its own reference, and
# the two read data traces must match cycle by cycle
test-macros:
	@rm -rf $(MACROS_BUILD)
	@mkdir -p $(MACROS_BUILD)/flops $(MACROS_BUILD)/macros
	@passed=0; failed=0; \
	for build in flops macros; do \
	  defines=$$([ $$build = macros ] && echo -DPCP_MACROS || true); \
	  rc=0; \
	  $(SIM) $$defines $(MACROS_SRC) --top tb +trace=$(MACROS_BUILD)/$$build/ \
	    > $(MACROS_BUILD)/$$build.log 2>&1 || rc=$$?; \
	  cat $(MACROS_BUILD)/$$build.log; \
	  line=$$(grep -E "^$$build build: [0-9]+ passed, [0-9]+ failed$$" $(MACROS_BUILD)/$$build.log | tail -n 1 || true); \
	  if [ -z "$$line" ]; then failed=$$((failed + 1)); continue; fi; \
	  set -- $$line; \
	  passed=$$((passed + $$3)); failed=$$((failed + $$5)); \
	  if [ $$rc -ne 0 ] && [ $$5 -eq 0 ]; then failed=$$((failed + 1)); fi; \
	done; \
	traces=$$(ls $(MACROS_BUILD)/flops/*.trace 2>/dev/null | wc -l); \
	if [ $$traces -eq 0 ]; then echo "no read data trace"; failed=$$((failed + 1)); fi; \
	for trace in $(MACROS_BUILD)/flops/*.trace; do \
	  [ -e "$$trace" ] || continue; \
	  other=$(MACROS_BUILD)/macros/$$(basename $$trace); \
	  if [ -s "$$trace" ] && cmp -s "$$trace" "$$other"; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "$$(basename $$trace .trace): read data of the two builds differ"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "macros: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TESTS += test-macros
.PHONY: test-macros

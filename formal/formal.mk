# proofs of small unit configurations, and the same properties as concurrent assertions
# in the simulator under random stimulus

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_JOBS   ?= $(JOBS)
FORMAL_SEED   ?= 1
FORMAL_PROOFS := fifo dma_rr queue_track prof_cache dma_buf dma_rd_ch queue_cpl list llr_fe dma_wr

FORMAL_RTL_fifo        := rtl/common/pcp_fifo.sv
FORMAL_RTL_dma_rr      := rtl/dma/pcp_dma_rr.sv
FORMAL_RTL_queue_track := rtl/regs/pcp_queue_track.sv
FORMAL_RTL_prof_cache  := rtl/prof/pcp_prof_cache.sv
FORMAL_RTL_queue_cpl   := rtl/regs/pcp_queue_cpl.sv
FORMAL_RTL_list        := rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv \
                          rtl/core/pcp_list_order.sv rtl/core/pcp_list.sv
FORMAL_RTL_llr_fe      := rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/fe/pcp_chan_mem.sv \
                          rtl/fe/pcp_comb_wb.sv rtl/fe/pcp_llr_fe.sv
FORMAL_RTL_dma_buf     := rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/dma/pcp_dma_buf.sv
FORMAL_RTL_dma_rd_ch   := rtl/dma/pcp_dma_pkg.sv $(FORMAL_RTL_dma_buf) rtl/dma/pcp_dma_sg.sv \
                          rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rd_ch.sv
FORMAL_RTL_dma_wr      := rtl/dma/pcp_dma_pkg.sv $(FORMAL_RTL_dma_buf) rtl/dma/pcp_dma_sg.sv \
                          rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rr.sv rtl/dma/pcp_dma_wr_ch.sv \
                          rtl/dma/pcp_dma_wr.sv

# the smallest builds: N = 32 with 8 lanes for the list manager, and N = 64 with the 16 lanes
# that the front end needs
FORMAL_DEFS_list   := +define+PCP_N_MAX_LOG2=5 +define+PCP_LANES=8
FORMAL_DEFS_llr_fe := +define+PCP_N_MAX_LOG2=6 +define+PCP_LANES=16

# the list manager proves the survivor order first, and its other properties assume it. The
# leaf-slot operands selected ahead of the candidate load are proved apart, with boolector, which
# closes that proof where yices runs out of time.
FORMAL_TASKS_list := prove_sort prove_paths prove_select cover

# the write side closes only as a bounded proof
FORMAL_TASKS_dma_wr := bmc cover

FORMAL_RESULTS     := $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(or $(FORMAL_TASKS_$(proof)),prove cover), \
                        $(FORMAL_BUILD)/$(proof).$(task).result))
FORMAL_SIM_RESULTS := $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/sim/%.result)

# closing line over the result files of one target; a missing result counts as failed
define FORMAL_SUMMARY
passed=0; failed=0; \
for result in $(2); do \
  if [ -s $$result ]; then cat $$result; else echo "$$result: no result"; fi; \
  if grep -q ': PASS' $$result 2> /dev/null; then passed=$$((passed + 1)); \
  else failed=$$((failed + 1)); fi; \
done; \
echo "$(1): $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

.PHONY: formal formal-sim

formal:
	@rm -rf $(FORMAL_BUILD)/*_prove* $(FORMAL_BUILD)/*_cover* $(FORMAL_RESULTS)
	@mkdir -p $(FORMAL_BUILD)
	@-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_RESULTS)
	@$(call FORMAL_SUMMARY,formal,$(FORMAL_RESULTS))

formal-sim:
	@rm -rf $(FORMAL_BUILD)/sim
	@mkdir -p $(FORMAL_BUILD)/sim
	@-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_SIM_RESULTS)
	@$(call FORMAL_SUMMARY,formal-sim,$(FORMAL_SIM_RESULTS))

# one task of one proof, named PROOF.TASK
$(FORMAL_BUILD)/%.result: FORCE
	@formal/prove.sh $(basename $*) $(patsubst .%,%,$(suffix $*)) $(FORMAL_BUILD) > $@ || true

# a run passes when the simulator exits cleanly after the testbench's closing line
$(FORMAL_BUILD)/sim/%.result: FORCE
	@if $(SIM) +incdir+rtl $(FORMAL_DEFS_$*) rtl/pcp_pkg.sv $(FORMAL_RTL_$*) formal/pcp_$*_props.sv \
	    formal/pcp_$*_props_tb.sv --top pcp_$*_props_tb --seed $(FORMAL_SEED) \
	    > $(FORMAL_BUILD)/sim/$*.log 2>&1 && grep -q '^$*: ' $(FORMAL_BUILD)/sim/$*.log; then \
	  echo "$* sim: PASS, $$(grep '^$*: ' $(FORMAL_BUILD)/sim/$*.log | tail -n 1 | cut -d' ' -f2-)"; \
	else \
	  echo "$* sim: FAIL, see $(FORMAL_BUILD)/sim/$*.log"; \
	  tail -n 20 $(FORMAL_BUILD)/sim/$*.log | sed 's/^/  /'; \
	fi > $@

# proofs of small unit configurations, and the same properties as concurrent assertions
# in the simulator under random stimulus

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_JOBS   ?= $(JOBS)
FORMAL_SEED   ?= 1
FORMAL_PROOFS := fifo dma_rr queue_track prof_cache dma_buf dma_rd_ch queue_cpl list llr_fe llr_rank dma_wr dma

FORMAL_RTL_fifo        := rtl/common/pcp_fifo.sv
FORMAL_RTL_dma_rr      := rtl/dma/pcp_dma_rr.sv
FORMAL_RTL_queue_track := rtl/regs/pcp_queue_track.sv
FORMAL_RTL_prof_cache  := rtl/prof/pcp_prof_cache.sv
FORMAL_RTL_queue_cpl   := rtl/regs/pcp_queue_cpl.sv
FORMAL_RTL_list        := rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_cand.sv rtl/core/pcp_list_prune.sv \
                          rtl/core/pcp_list_order.sv rtl/core/pcp_list_lrb.sv rtl/core/pcp_list_ptr.sv \
                          rtl/core/pcp_list.sv
FORMAL_RTL_llr_fe      := rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/fe/pcp_chan_mem.sv \
                          rtl/fe/pcp_comb_wb.sv rtl/fe/pcp_llr_rank.sv rtl/fe/pcp_llr_split.sv \
                          rtl/fe/pcp_llr_place.sv rtl/fe/pcp_llr_fe.sv
FORMAL_RTL_llr_rank    := rtl/fe/pcp_llr_rank.sv
FORMAL_RTL_dma_buf     := rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/dma/pcp_dma_buf.sv
FORMAL_RTL_dma_rd_ch   := rtl/dma/pcp_dma_pkg.sv $(FORMAL_RTL_dma_buf) rtl/dma/pcp_dma_sg.sv \
                          rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rd_ch.sv
FORMAL_RTL_dma_wr      := rtl/dma/pcp_dma_pkg.sv $(FORMAL_RTL_dma_buf) rtl/dma/pcp_dma_sg.sv \
                          rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rr.sv rtl/dma/pcp_dma_wr_ch.sv \
                          rtl/dma/pcp_dma_wr.sv
FORMAL_RTL_dma         := $(FORMAL_RTL_dma_wr) rtl/dma/pcp_dma_rd_ch.sv rtl/dma/pcp_dma_rd.sv \
                          rtl/dma/pcp_dma.sv

# two clients beside their DMA write channel, with the units' own assertions compiled out because
# every other input is free
FORMAL_PROOFS           += comb_wb_req cpl_beats
FORMAL_RTL_comb_wb_req  := rtl/dma/pcp_dma_pkg.sv $(FORMAL_RTL_dma_buf) rtl/dma/pcp_dma_sg.sv \
                           rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_wr_ch.sv rtl/fe/pcp_comb_wb.sv
FORMAL_RTL_cpl_beats    := rtl/dma/pcp_dma_pkg.sv $(FORMAL_RTL_dma_buf) rtl/dma/pcp_dma_sg.sv \
                           rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_wr_ch.sv rtl/regs/pcp_queue_cpl.sv
FORMAL_DEFS_comb_wb_req := +define+SYNTHESIS
FORMAL_DEFS_cpl_beats   := +define+SYNTHESIS

# the profile walk alone, its end proved at both geometries
FORMAL_PROOFS           += prof_flush
FORMAL_RTL_prof_flush   := rtl/prof/pcp_prof_pkg.sv rtl/common/pcp_fifo.sv rtl/prof/pcp_prof_walk.sv
FORMAL_DEFS_prof_flush  := +define+SYNTHESIS
FORMAL_TASKS_prof_flush := prove prove_pnr cover

# the pattern override alone, read at N = 32 with 16 lanes in a build of N_MAX = 64 so that each
# half is one word. Its induction step is proved with bitwuzla, because yices did not close it
# within 15 minutes.
FORMAL_PROOFS     += chase
FORMAL_RTL_chase  := rtl/core/pcp_core_pkg.sv rtl/core/pcp_chase.sv
FORMAL_DEFS_chase := +define+PCP_N_MAX_LOG2=6 +define+PCP_LANES=16

# the REP and SPC records of the node decoders with 8 lanes, so that packed beats of 2 to 8 frames
# and every slot are reached
FORMAL_PROOFS        += node_rec
FORMAL_RTL_node_rec  := rtl/core/pcp_core_pkg.sv rtl/core/pcp_node_rep.sv rtl/core/pcp_node_spc.sv
FORMAL_DEFS_node_rec := +define+PCP_N_MAX_LOG2=5 +define+PCP_LANES=8

# the slots that each record reaches are proved in full, the values of the records only to a
# depth of 7 cycles with 4 lanes, because the solver had not finished depth 8 after 150 s
FORMAL_TASKS_node_rec := prove bmc cover

# the smallest builds: N = 32 with 8 lanes for the list manager, N = 64 with the 16 lanes that
# the front end needs, and two chunks of N = 32 for the ranking
FORMAL_DEFS_list     := +define+PCP_N_MAX_LOG2=5 +define+PCP_LANES=8
FORMAL_DEFS_llr_fe   := +define+PCP_N_MAX_LOG2=6 +define+PCP_LANES=16
FORMAL_DEFS_llr_rank := +define+PCP_N_MAX_LOG2=5 +define+PCP_LANES=16

# the ranking's induction step is proved with bitwuzla, because yices did not close it within
# 10 minutes

# the list manager at L = 32 and at L = 16, with the sorter's outputs cut and its order assumed;
# the sorter alone keeps the lowest keys, proved on 8 candidates with a list of up to 4
FORMAL_TASKS_list := prove_full prove_half cover
FORMAL_PROOFS          += list_sort
FORMAL_RTL_list_sort   := rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_prune.sv
FORMAL_DEFS_list_sort  := +define+PCP_N_MAX_LOG2=5 +define+PCP_LANES=8
FORMAL_TASKS_list_sort := prove_small cover

# the write side and the hold of combining reads close only as bounded proofs
FORMAL_TASKS_dma_wr := bmc cover
FORMAL_TASKS_dma    := bmc cover

# The longest tasks start first, in the order of their run times with two jobs, so that under -j
# the short ones fill in beside them.
FORMAL_LONGEST     := list_sort.prove_small list.cover list.prove_full llr_rank.prove list.prove_half dma_wr.cover \
                      dma_wr.bmc dma.cover chase.prove dma.bmc
FORMAL_TASKS       := $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(or $(FORMAL_TASKS_$(proof)),prove cover), \
                        $(proof).$(task)))
FORMAL_RESULTS     := $(patsubst %,$(FORMAL_BUILD)/%.result,$(foreach task,$(FORMAL_LONGEST),$(filter $(task),$(FORMAL_TASKS))) \
                        $(filter-out $(FORMAL_LONGEST),$(FORMAL_TASKS)))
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

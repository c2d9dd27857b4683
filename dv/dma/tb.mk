DMA_BUILD   := $(BUILD)/dma
DMA_RTL     := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv \
               $(shell cat rtl/dma/dma.f)
DMA_HARNESS := dv/dma/dma_tb.cpp
DMA_DEPS    := $(DMA_RTL) $(DMA_HARNESS) dv/dma/dma_env.h dv/common/tb.h dv/common/axi_mem.h dv/common/port_bits.h \
               rtl/pcp_assert.svh rtl/dma/dma.f dv/dma/tb.mk
DMA_FLAGS   := --cc --exe --assert -Wno-fatal -Wno-lint -Wno-style +incdir+rtl --top-module pcp_dma

# each run is the simulator or Verilator, on the default build or the build without combining
# clients; the Verilator builds carry coverage, which make coverage takes
DMA_RUNS     := sim-default sim-nocombine vl-default vl-nocombine
DMA_TOOL_sim := $(SIM_VERILATE) --build
DMA_TOOL_vl  := verilator $(VERILATOR_BUILD) $(COV_FLAGS)

.PHONY: test-dma

$(DMA_BUILD)/%/Vpcp_dma: $(DMA_DEPS) $(COV_STAMP)
	@mkdir -p $(DMA_BUILD)/$*
	$(DMA_TOOL_$(firstword $(subst -, ,$*))) $(DMA_FLAGS) $(DEFINES_$(lastword $(subst -, ,$*))) \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/dma $(DEFINES_$(lastword $(subst -, ,$*)))" \
	  --Mdir $(DMA_BUILD)/$*/obj -o ../Vpcp_dma $(DMA_RTL) $(DMA_HARNESS) > $(DMA_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(DMA_BUILD)/$*/build.log; exit 1; }

# CASES names tests to run on the simulator's default build alone
DMA_BUILDS := $(if $(CASES),sim-default,$(DMA_RUNS))
$(foreach run,$(DMA_RUNS),$(eval DMA_MODEL_$(run) := $(DMA_BUILD)/$(run)/Vpcp_dma))
$(foreach run,$(DMA_RUNS),$(eval DMA_ARGS_$(run) = $$(CASES) $$(CASE_ARGS) +coverage_dir=.))
TEST_MODELS_test-dma := $(foreach build,$(DMA_BUILDS),$(DMA_MODEL_$(build)))

test-dma: $(if $(FAIL_FAST),,$(TEST_MODELS_test-dma))
	@$(call run_suite,dma,DMA)

TESTS += test-dma

DMA_BUILD   := $(BUILD)/dma
DMA_COVERAGE ?=
DMA_RTL     := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv \
               $(shell cat rtl/dma/dma.f)
DMA_HARNESS := dv/dma/dma_tb.cpp
DMA_DEPS    := $(DMA_RTL) $(DMA_HARNESS) dv/dma/dma_env.h dv/common/tb.h dv/common/axi_mem.h dv/common/port_bits.h \
               rtl/pcp_assert.svh rtl/dma/dma.f dv/dma/tb.mk
DMA_FLAGS   := --cc --exe --build --assert $(DMA_COVERAGE) -Wno-fatal -Wno-lint -Wno-style +incdir+rtl --top-module pcp_dma

.PHONY: test-dma

$(DMA_BUILD)/%/Vpcp_dma: $(DMA_DEPS)
	@mkdir -p $(DMA_BUILD)/$*
	$(SIM_VERILATE) $(DMA_FLAGS) $(DEFINES_$*) \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/dma $(DEFINES_$*)" --Mdir $(DMA_BUILD)/$*/obj \
	  -o ../Vpcp_dma $(DMA_RTL) $(DMA_HARNESS) > $(DMA_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(DMA_BUILD)/$*/build.log; exit 1; }

# the default build, then the build without combining clients; CASES names tests to run on the
# default build alone
DMA_RUN_BUILDS := $(if $(CASES),default,default nocombine)

test-dma: $(DMA_RUN_BUILDS:%=$(DMA_BUILD)/%/Vpcp_dma)
	@passed=0; failed=0; \
	for b in $(DMA_RUN_BUILDS); do \
	  $(DMA_BUILD)/$$b/Vpcp_dma $(CASES) $(CASE_ARGS) | tee $(DMA_BUILD)/$$b/run.log || true; \
	  set -- $$(grep -E '^dma: [0-9]+ passed, [0-9]+ failed$$' $(DMA_BUILD)/$$b/run.log || echo "dma: 0 passed, 1 failed"); \
	  passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "dma: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TESTS += test-dma

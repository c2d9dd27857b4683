CORE_BUILD    := $(BUILD)/core
CORE_SEED     ?= 1
CORE_COVERAGE ?= $(COV_FLAGS)
CORE_RTL      := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv -f rtl/core/core.f
CORE_TB_CPP   := dv/core/core_tb.cpp dv/model/pcp_model.cpp
CORE_TB_DEPS  := $(CORE_TB_CPP) dv/model/pcp_model.h dv/common/port_bits.h rtl/pcp_pkg.sv rtl/pcp_assert.svh \
  rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/core/core.f $(wildcard rtl/core/*.sv)
CORE_DEFINES_default :=
CORE_DEFINES_pnr     := -DPCP_LANES=16 -DPCP_N_MAX_LOG2=12

core_flags = --cc --exe $(VERILATOR_BUILD) --assert $(CORE_COVERAGE) -Wno-fatal -Wno-lint -Wno-style -Irtl \
  --top-module pcp_dec_core $(CORE_DEFINES_$(1)) $(CORE_RTL) \
  -CFLAGS "-std=c++17 $(CORE_DEFINES_$(1)) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/common" $(VERILATOR_OPT) \
  $(CORE_TB_CPP)

$(CORE_BUILD)/%/vl/Vpcp_dec_core: $(CORE_TB_DEPS) $(COV_STAMP)
	@mkdir -p $(@D)
	verilator $(call core_flags,$*) --Mdir $(@D) -o Vpcp_dec_core

$(CORE_BUILD)/%/sim/Vpcp_dec_core: CORE_COVERAGE :=
$(CORE_BUILD)/%/sim/Vpcp_dec_core: $(CORE_TB_DEPS)
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call core_flags,$*) --Mdir $(@D) -o Vpcp_dec_core

# The default build, then the reduced layout build with a shorter run. A mutant run stops at its
# first failure, because the default run alone takes about 800 s of CPU time. The packed jobs run
# on the same two models as processes of their own beside them.
CORE_BUILDS           := default pnr packed packed_pnr
CORE_MODEL_default    := $(CORE_BUILD)/default/vl/Vpcp_dec_core
CORE_MODEL_pnr        := $(CORE_BUILD)/pnr/vl/Vpcp_dec_core
CORE_MODEL_packed     := $(CORE_MODEL_default)
CORE_MODEL_packed_pnr := $(CORE_MODEL_pnr)
CORE_ARGS_default     := +seed=$(CORE_SEED) $(if $(FAIL_FAST),+fail_fast)
CORE_ARGS_pnr         := +seed=$(CORE_SEED) +quick $(if $(FAIL_FAST),+fail_fast)
CORE_ARGS_packed      := +seed=$(CORE_SEED) +packed $(if $(FAIL_FAST),+fail_fast)
CORE_ARGS_packed_pnr  := +seed=$(CORE_SEED) +quick +packed $(if $(FAIL_FAST),+fail_fast)
TEST_MODELS_test-core := $(sort $(foreach build,$(CORE_BUILDS),$(CORE_MODEL_$(build))))

test-core: $(if $(FAIL_FAST),,$(TEST_MODELS_test-core))
	@$(call run_suite,core,CORE)

test-core-sim: $(CORE_BUILD)/default/sim/Vpcp_dec_core
	$< +seed=$(CORE_SEED) +quick

TESTS += test-core
.PHONY: test-core test-core-sim

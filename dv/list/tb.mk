LIST_BUILD    := $(BUILD)/list
LIST_SEED     ?= 1
LIST_COVERAGE ?= $(COV_FLAGS)
LIST_RTL      := rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv $(sort $(wildcard rtl/core/pcp_list*.sv))
LIST_TB_CPP   := dv/list/list_tb.cpp dv/model/pcp_model.cpp
LIST_TB_DEPS  := $(LIST_TB_CPP) dv/model/pcp_model.h dv/common/port_bits.h rtl/pcp_assert.svh $(LIST_RTL)
LIST_DEFINES_default :=
LIST_DEFINES_pnr     := -DPCP_LANES=16 -DPCP_N_MAX_LOG2=12

$(LIST_BUILD)/%/vl/Vpcp_list: $(LIST_TB_DEPS) $(COV_STAMP)
	@mkdir -p $(@D)
	verilator --cc --exe $(VERILATOR_BUILD) --assert $(LIST_COVERAGE) -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --top-module pcp_list $(LIST_DEFINES_$*) $(LIST_RTL) \
	  -CFLAGS "-std=c++17 $(LIST_DEFINES_$*) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/common" $(VERILATOR_OPT) \
	  $(LIST_TB_CPP) --Mdir $(@D) -o Vpcp_list

# the pointer table alone, from a random register state before its first reset
LIST_PTR_RTL  := rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_list_ptr.sv
LIST_PTR_DEPS := dv/list/ptr_tb.cpp dv/common/port_bits.h rtl/pcp_assert.svh $(LIST_PTR_RTL)

$(LIST_BUILD)/%/ptr/Vpcp_list_ptr: $(LIST_PTR_DEPS) $(COV_STAMP)
	@mkdir -p $(@D)
	verilator --cc --exe $(VERILATOR_BUILD) --assert $(LIST_COVERAGE) --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module pcp_list_ptr $(LIST_DEFINES_$*) $(LIST_PTR_RTL) \
	  -CFLAGS "-std=c++17 $(LIST_DEFINES_$*) -I$(CURDIR)/dv/common" $(call verilator_opt,-O2) \
	  dv/list/ptr_tb.cpp --Mdir $(@D) -o Vpcp_list_ptr

# the list manager, then the pointer table, each in the default build and the reduced layout
# build with a shorter run. CASES names cases of the pointer table testbench, which then runs
# alone in the default build.
LIST_RUNS              := default pnr ptr-default ptr-pnr
LIST_BUILDS            := $(if $(CASES),ptr-default,$(LIST_RUNS))
LIST_MODEL_default     := $(LIST_BUILD)/default/vl/Vpcp_list
LIST_MODEL_pnr         := $(LIST_BUILD)/pnr/vl/Vpcp_list
LIST_MODEL_ptr-default := $(LIST_BUILD)/default/ptr/Vpcp_list_ptr
LIST_MODEL_ptr-pnr     := $(LIST_BUILD)/pnr/ptr/Vpcp_list_ptr
LIST_ARGS_default      := +seed=$(LIST_SEED)
LIST_ARGS_pnr          := +seed=$(LIST_SEED) +quick
LIST_ARGS_ptr-default   = +seed=$(LIST_SEED) $(CASES) $(CASE_ARGS)
LIST_ARGS_ptr-pnr      := +seed=$(LIST_SEED) +quick
TEST_MODELS_test-list := $(foreach build,$(LIST_BUILDS),$(LIST_MODEL_$(build)))

test-list: $(if $(FAIL_FAST),,$(TEST_MODELS_test-list))
	@$(call run_suite,list,LIST)

TESTS += test-list
.PHONY: test-list

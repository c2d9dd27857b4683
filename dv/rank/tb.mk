RANK_BUILD   := $(BUILD)/rank
RANK_SEED    ?= 1
RANK_RTL     := rtl/pcp_pkg.sv rtl/fe/pcp_llr_rank.sv
RANK_TB_DEPS := dv/rank/rank_tb.cpp dv/rank/tb.mk dv/common/port_bits.h rtl/pcp_assert.svh $(RANK_RTL)
RANK_DEFINES_default :=
RANK_DEFINES_pnr     := -DPCP_LANES=16 -DPCP_N_MAX_LOG2=12

$(RANK_BUILD)/%/vl/Vpcp_llr_rank: $(RANK_TB_DEPS)
	@mkdir -p $(@D)
	verilator --cc --exe $(VERILATOR_BUILD) --assert -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module pcp_llr_rank \
	  $(RANK_DEFINES_$*) $(RANK_RTL) -CFLAGS "-std=c++17 -O2 $(RANK_DEFINES_$*) -I$(CURDIR)/dv/common" \
	  dv/rank/rank_tb.cpp --Mdir $(@D) -o Vpcp_llr_rank

# the default build, then the reduced layout build
RANK_BUILDS        := default pnr
RANK_MODEL_default := $(RANK_BUILD)/default/vl/Vpcp_llr_rank
RANK_MODEL_pnr     := $(RANK_BUILD)/pnr/vl/Vpcp_llr_rank
RANK_ARGS_default  := +seed=$(RANK_SEED)
RANK_ARGS_pnr      := +seed=$(RANK_SEED)
TEST_MODELS_test-rank := $(foreach build,$(RANK_BUILDS),$(RANK_MODEL_$(build)))

test-rank: $(if $(FAIL_FAST),,$(TEST_MODELS_test-rank))
	@$(call run_suite,rank,RANK)

TESTS += test-rank
.PHONY: test-rank

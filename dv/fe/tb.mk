FE_BUILD   := $(BUILD)/fe
FE_SEED    ?= 1
FE_RTL     := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/fe/pcp_chan_mem.sv \
              rtl/fe/pcp_comb_wb.sv rtl/fe/pcp_llr_rank.sv rtl/fe/pcp_llr_split.sv rtl/fe/pcp_llr_place.sv \
              rtl/fe/pcp_llr_fe.sv dv/fe/pcp_llr_fe_bench.sv
FE_TB_DEPS := dv/fe/fe_tb.cpp dv/fe/tb.mk dv/common/port_bits.h dv/model/pcp_model.cpp dv/model/pcp_model.h \
              rtl/pcp_assert.svh $(FE_RTL)
FE_DEFINES_default :=
FE_DEFINES_pnr     := $(DEFINES_pnr)

$(FE_BUILD)/%/vl/Vpcp_llr_fe_bench: $(FE_TB_DEPS) $(COV_STAMP)
	@mkdir -p $(@D)
	verilator --cc --exe $(VERILATOR_BUILD) --assert $(COV_FLAGS) -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --top-module pcp_llr_fe_bench $(FE_DEFINES_$*) $(FE_RTL) $(VERILATOR_OPT) \
	  -CFLAGS "-std=c++17 $(FE_DEFINES_$*) -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model" \
	  dv/fe/fe_tb.cpp dv/model/pcp_model.cpp --Mdir $(@D) -o Vpcp_llr_fe_bench > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }

# the default build, then the reduced layout build
FE_BUILDS        := default pnr
FE_MODEL_default := $(FE_BUILD)/default/vl/Vpcp_llr_fe_bench
FE_MODEL_pnr     := $(FE_BUILD)/pnr/vl/Vpcp_llr_fe_bench
FE_ARGS_default  := +seed=$(FE_SEED)
FE_ARGS_pnr      := +seed=$(FE_SEED)
TEST_MODELS_test-fe := $(foreach build,$(FE_BUILDS),$(FE_MODEL_$(build)))

test-fe: $(if $(FAIL_FAST),,$(TEST_MODELS_test-fe))
	@$(call run_suite,fe,FE)

TESTS += test-fe
.PHONY: test-fe

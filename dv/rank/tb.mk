RANK_BUILD   := $(BUILD)/rank
RANK_SEED    ?= 1
RANK_RTL     := rtl/pcp_pkg.sv rtl/fe/pcp_llr_rank.sv
RANK_TB_DEPS := dv/rank/rank_tb.cpp dv/rank/tb.mk dv/common/port_bits.h rtl/pcp_assert.svh $(RANK_RTL)
RANK_DEFINES_default :=
RANK_DEFINES_pnr     := -DPCP_LANES=16 -DPCP_N_MAX_LOG2=12

$(RANK_BUILD)/%/vl/Vpcp_llr_rank: $(RANK_TB_DEPS)
	@mkdir -p $(@D)
	verilator --cc --exe --build -j 2 --assert -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module pcp_llr_rank \
	  $(RANK_DEFINES_$*) $(RANK_RTL) -CFLAGS "-std=c++17 -O2 $(RANK_DEFINES_$*) -I$(CURDIR)/dv/common" \
	  dv/rank/rank_tb.cpp --Mdir $(@D) -o Vpcp_llr_rank

# the default build, then the reduced layout build
test-rank: $(RANK_BUILD)/default/vl/Vpcp_llr_rank $(RANK_BUILD)/pnr/vl/Vpcp_llr_rank
	@status=0; \
	$(RANK_BUILD)/default/vl/Vpcp_llr_rank +seed=$(RANK_SEED) > $(RANK_BUILD)/default.log 2>&1 || status=1; \
	$(RANK_BUILD)/pnr/vl/Vpcp_llr_rank +seed=$(RANK_SEED) > $(RANK_BUILD)/pnr.log 2>&1 || status=1; \
	cat $(RANK_BUILD)/default.log $(RANK_BUILD)/pnr.log; \
	awk '/^rank: [0-9]+ passed, [0-9]+ failed$$/ { p += $$2; f += $$4; n++ } \
	  END { if (n != 2) f += 1; printf "rank: %d passed, %d failed\n", p, f; exit f > 0 }' \
	  $(RANK_BUILD)/default.log $(RANK_BUILD)/pnr.log && [ $$status -eq 0 ]

TESTS += test-rank
.PHONY: test-rank

ENC_BUILD := $(BUILD)/enc
ENC_SEED ?= 1
ENC_COVERAGE ?= $(COV_FLAGS)
VERILATOR ?= verilator

ENC_RTL := rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/common/pcp_crc_par.sv \
  $(shell cat rtl/enc/enc.f)
ENC_DEPS := $(ENC_RTL) rtl/pcp_assert.svh rtl/enc/enc.f dv/enc/tb.mk dv/common/port_bits.h dv/model/pcp_model.cpp dv/model/pcp_model.h
ENC_VFLAGS := --cc --exe $(VERILATOR_BUILD) --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Irtl
# state that reset does not clear starts random
ENC_RUN_FLAGS = +seed=$(ENC_SEED) +verilator+rand+reset+2 +verilator+seed+$(ENC_SEED) $(if $(FAIL_FAST),+fail_fast)

# encoder at the default and the layout geometry, crc engine at both widths
ENC_CONFIGS := 64_15 16_12

# $(1) is the compiler, $(2) the configuration LANES_NLOG2, $(3) the coverage flags
enc_geometry = -DPCP_LANES=$(word 1,$(subst _, ,$(1))) -DPCP_N_MAX_LOG2=$(word 2,$(subst _, ,$(1)))
define enc_build
	@mkdir -p $(dir $@)
	$(1) $(ENC_VFLAGS) $(3) $(call enc_geometry,$(2)) --top-module pcp_enc $(ENC_RTL) dv/enc/enc_tb.cpp \
	  $(CURDIR)/dv/model/pcp_model.cpp -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/common $(call enc_geometry,$(2))" \
	  --Mdir $(dir $@) -o Venc >/dev/null
endef

# the encoder builds that make test runs carry coverage, which make coverage takes
$(ENC_BUILD)/enc_%/Venc: $(ENC_DEPS) dv/enc/enc_tb.cpp $(COV_STAMP)
	$(call enc_build,$(VERILATOR),$*,$(ENC_COVERAGE))

$(ENC_BUILD)/sim_enc_%/Venc: $(ENC_DEPS) dv/enc/enc_tb.cpp
	$(call enc_build,$(SIM_VERILATE),$*)

$(ENC_BUILD)/crc_%/Vcrc: rtl/pcp_pkg.sv rtl/common/pcp_crc_par.sv rtl/pcp_assert.svh dv/enc/crc_tb.cpp
	@mkdir -p $(dir $@)
	$(VERILATOR) $(ENC_VFLAGS) -DPCP_LANES=$* --top-module pcp_crc_par rtl/pcp_pkg.sv rtl/common/pcp_crc_par.sv \
	  dv/enc/crc_tb.cpp -CFLAGS "-std=c++17 -O1 -DWIDTH=$*" --Mdir $(ENC_BUILD)/crc_$* -o Vcrc >/dev/null

# every binary runs in its own folder
ENC_BUILDS := $(ENC_CONFIGS) crc_64 crc_16
$(foreach config,$(ENC_CONFIGS),$(eval ENC_MODEL_$(config) := $(ENC_BUILD)/enc_$(config)/Venc))
ENC_MODEL_crc_64 := $(ENC_BUILD)/crc_64/Vcrc
ENC_MODEL_crc_16 := $(ENC_BUILD)/crc_16/Vcrc
$(foreach build,$(ENC_BUILDS),$(eval ENC_ARGS_$(build) = $$(ENC_RUN_FLAGS)))
TEST_MODELS_test-enc := $(foreach build,$(ENC_BUILDS),$(ENC_MODEL_$(build)))

ENC_SIM_BINS := $(ENC_CONFIGS:%=$(ENC_BUILD)/sim_enc_%/Venc)

test-enc: $(if $(FAIL_FAST),,$(TEST_MODELS_test-enc))
	@$(call run_suite,enc,ENC)

# the same encoder under the simulator: each binary's closing line is its last, and a binary that
# stops early counts as failed
test-enc-sim: $(ENC_SIM_BINS)
	@passed=0; failed=0; \
	for bin in $^; do \
	  $$bin $(ENC_RUN_FLAGS) | tee $(ENC_BUILD)/last.log || true; \
	  line=$$(tail -n 1 $(ENC_BUILD)/last.log); \
	  p=$$(echo "$$line" | sed -n 's/.*: \([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	  f=$$(echo "$$line" | sed -n 's/.*: \([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	  if [ -z "$$p" ]; then p=0; f=1; fi; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "enc: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TESTS += test-enc
.PHONY: test-enc test-enc-sim

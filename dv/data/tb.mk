DATA_BUILD   := $(BUILD)/data
DATA_SEED    ?= 1
DATA_DEFINES ?=
DATA_COVERAGE ?=
DATA_PYTHON  ?= python3
VERILATOR    ?= verilator

DATA_CPP    := $(wildcard dv/data/*.cpp) dv/model/pcp_model.cpp
DATA_DEPS   := $(DATA_CPP) $(wildcard dv/data/*.h dv/common/*.h dv/top/top_env.h) dv/model/pcp_model.h \
  sw/pcp_regs.h $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/*/*.sv rtl/*/*.f)
DATA_CFLAGS := -std=c++17 -O1 $(DATA_DEFINES) -I$(CURDIR)/dv/data -I$(CURDIR)/dv/top -I$(CURDIR)/dv/common \
  -I$(CURDIR)/dv/model -I$(CURDIR)/sw
DATA_FLAGS  := --cc --exe --build -j 0 --assert -O3 $(DATA_COVERAGE) -Wno-fatal -Wno-lint -Wno-style --top-module pcp_top \
  $(DATA_DEFINES) -f rtl/pcp.f -CFLAGS "$(DATA_CFLAGS)" $(DATA_CPP)

$(DATA_BUILD)/vl/Vpcp_top: $(DATA_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(DATA_FLAGS) --Mdir $(DATA_BUILD)/vl -o Vpcp_top

# the encoder outputs of the block are checked with galois as well, so the python path is passed on
.PHONY: test-data perf
test-data: $(DATA_BUILD)/vl/Vpcp_top
	PCP_PYTHON=$(DATA_PYTHON) PCP_DATA_BUILD=$(DATA_BUILD) $< +seed=$(DATA_SEED) $(if $(FAIL_FAST),+fail_fast)

# outside make test: the performance runs
perf: $(DATA_BUILD)/vl/Vpcp_top
	PCP_DATA_BUILD=$(DATA_BUILD) $< --perf +seed=$(DATA_SEED)

TESTS += test-data

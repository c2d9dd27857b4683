NODES_BUILD := $(BUILD)/nodes
NODES_SEED  ?= 1
NODES_RTL   := rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_node_lrb.sv rtl/core/pcp_node_pen.sv \
  rtl/core/pcp_node_list.sv
NODES_DEPS  := $(NODES_RTL) rtl/pcp_assert.svh dv/common/port_bits.h dv/nodes/nodes_tb.cpp dv/nodes/tb.mk
NODES_DEFINES_default :=
NODES_DEFINES_pnr     := -DPCP_LANES=16 -DPCP_N_MAX_LOG2=12

nodes_flags = --cc --exe $(VERILATOR_BUILD) --assert --x-assign unique --x-initial unique -Wno-fatal \
  -Wno-lint -Wno-style -Irtl --top-module pcp_node_list $(NODES_DEFINES_$(1)) $(NODES_RTL) \
  -CFLAGS "-std=c++17 -O2 $(NODES_DEFINES_$(1)) -I$(CURDIR)/dv/common" dv/nodes/nodes_tb.cpp

$(NODES_BUILD)/%/vl/Vpcp_node_list: $(NODES_DEPS)
	@mkdir -p $(@D)
	verilator $(call nodes_flags,$*) --Mdir $(@D) -o Vpcp_node_list

$(NODES_BUILD)/%/sim/Vpcp_node_list: $(NODES_DEPS)
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call nodes_flags,$*) --Mdir $(@D) -o Vpcp_node_list

# the L = 1 node decoders on a testbench of their own
NODES_L1_RTL  := rtl/pcp_pkg.sv rtl/core/pcp_core_pkg.sv rtl/core/pcp_node_rep.sv rtl/core/pcp_node_spc.sv \
  rtl/core/pcp_node_repspc.sv rtl/core/pcp_node_rate1.sv rtl/core/pcp_node_leaf_if.sv dv/nodes/pcp_node_l1_tb.sv
NODES_L1_DEPS := $(NODES_L1_RTL) rtl/pcp_assert.svh dv/common/port_bits.h dv/nodes/node_l1_tb.cpp dv/nodes/tb.mk

nodes_l1_flags = --cc --exe $(VERILATOR_BUILD) --assert --x-assign unique --x-initial unique -Wno-fatal \
  -Wno-lint -Wno-style -Irtl --top-module pcp_node_l1_tb $(NODES_DEFINES_$(1)) $(NODES_L1_RTL) \
  -CFLAGS "-std=c++17 -O2 $(NODES_DEFINES_$(1)) -I$(CURDIR)/dv/common" dv/nodes/node_l1_tb.cpp

$(NODES_BUILD)/%/l1/Vpcp_node_l1_tb: $(NODES_L1_DEPS)
	@mkdir -p $(@D)
	verilator $(call nodes_l1_flags,$*) --Mdir $(@D) -o Vpcp_node_l1_tb

$(NODES_BUILD)/%/l1sim/Vpcp_node_l1_tb: $(NODES_L1_DEPS)
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call nodes_l1_flags,$*) --Mdir $(@D) -o Vpcp_node_l1_tb

# state that reset does not clear starts random
nodes_run = +seed=$(NODES_SEED) +verilator+rand+reset+2 +verilator+seed+$(NODES_SEED)

# the default build, then the reduced layout build, each for the list and the L = 1 decoders
NODES_BUILDS        := default pnr l1 l1_pnr
NODES_MODEL_default := $(NODES_BUILD)/default/vl/Vpcp_node_list
NODES_MODEL_pnr     := $(NODES_BUILD)/pnr/vl/Vpcp_node_list
NODES_MODEL_l1      := $(NODES_BUILD)/default/l1/Vpcp_node_l1_tb
NODES_MODEL_l1_pnr  := $(NODES_BUILD)/pnr/l1/Vpcp_node_l1_tb
NODES_ARGS_default  := $(nodes_run)
NODES_ARGS_pnr      := $(nodes_run)
NODES_ARGS_l1       := $(nodes_run)
NODES_ARGS_l1_pnr   := $(nodes_run)
TEST_MODELS_test-nodes := $(foreach build,$(NODES_BUILDS),$(NODES_MODEL_$(build)))

test-nodes: $(if $(FAIL_FAST),,$(TEST_MODELS_test-nodes))
	@$(call run_suite,nodes,NODES)

test-nodes-sim: $(NODES_BUILD)/default/sim/Vpcp_node_list $(NODES_BUILD)/default/l1sim/Vpcp_node_l1_tb
	$< $(nodes_run) +quick
	$(word 2,$^) $(nodes_run)

TESTS += test-nodes
.PHONY: test-nodes test-nodes-sim

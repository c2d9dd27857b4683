MODEL_DIR      := dv/model
MODEL_BUILD    := $(BUILD)/model
MODEL_CXX      ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR) -Idv/common
MODEL_PYTHON   ?= python3
MODEL_SOURCES  := $(MODEL_DIR)/pcp_model.cpp $(MODEL_DIR)/pcp_model.h

$(MODEL_BUILD)/model_test: $(MODEL_DIR)/model_test.cpp $(MODEL_SOURCES) dv/common/rings.h
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_DIR)/pcp_model.cpp

$(MODEL_BUILD)/model_tool: $(MODEL_DIR)/model_tool.cpp $(MODEL_SOURCES)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_DIR)/pcp_model.cpp

# a failed reference run leaves no case file, which the model test counts as a failure
.PHONY: test-model accuracy
test-model: $(MODEL_BUILD)/model_test
	@rm -f $(MODEL_BUILD)/gf2_cases.txt
	-$(MODEL_PYTHON) $(MODEL_DIR)/gf2_reference.py cases $(MODEL_BUILD)/gf2_cases.txt 1
	$(MODEL_BUILD)/model_test $(MODEL_BUILD)/gf2_cases.txt

ACCURACY_FRAMES ?= 10000
ACCURACY_ROWS   ?= all
ACCURACY_JOBS   ?= $(JOBS)

# outside make test: one worker process a row, longest first, up to ACCURACY_JOBS at once.
# ACCURACY_ROWS is all or a comma-separated list of check, plain (L = 1 and 4), chase and large
# (L = 16 and 32).
accuracy: $(MODEL_BUILD)/model_tool
	$(MODEL_PYTHON) $(MODEL_DIR)/accuracy.py --jobs $(ACCURACY_JOBS) $(MODEL_BUILD)/model_tool \
	  $(MODEL_BUILD)/accuracy $(ACCURACY_FRAMES) $(ACCURACY_ROWS)

# outside make test: the Eb/N0 of the adaptive performance run, FER 1e-2 at L = 1 with its CRC (about 35 seconds)
.PHONY: adaptive-ebn0
adaptive-ebn0: $(MODEL_BUILD)/model_tool
	$< fer-point 11 1723 4.25 8 10000 1 11 0x621 0.01 3.75 4.75

TESTS += test-model

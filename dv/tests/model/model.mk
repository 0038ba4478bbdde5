PRS_MODEL_SOURCES = $(wildcard dv/model/prs_model*.cpp)
PRS_MODEL_HEADERS = dv/model/prs_model.h include/prs_regs.h $(wildcard dv/model/prs_dfe_coef.h)
PRS_MODEL_CXXFLAGS = -std=c++17 -O2 -Idv/model -Iinclude

MODEL_BUILD := $(BUILD)/model
MODEL_SELFTEST := $(MODEL_BUILD)/model_selftest

$(MODEL_SELFTEST): $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS) dv/model/selftest/model_selftest.cpp
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(PRS_MODEL_CXXFLAGS) -Wall -Wextra -o $@ $(PRS_MODEL_SOURCES) dv/model/selftest/model_selftest.cpp

.PHONY: test-model
test-model: $(MODEL_SELFTEST)
	rm -rf $(MODEL_BUILD)/data
	mkdir -p $(MODEL_BUILD)/data
	$(MODEL_SELFTEST) $(MODEL_BUILD)/data
	$(PYTHON) dv/model/selftest/compare.py $(MODEL_BUILD)/data

TEST_TARGETS += test-model

PRS_MODEL_SOURCES = $(wildcard dv/model/prs_model*.cpp)
PRS_MODEL_HEADERS = dv/model/prs_model.h include/prs_regs.h $(wildcard dv/model/prs_dfe_coef.h)
PRS_MODEL_CXXFLAGS = -std=c++17 -O2 -Idv/model -Iinclude

MODEL_BUILD := $(BUILD)/model
MODEL_SELFTEST := $(MODEL_BUILD)/model_selftest

$(MODEL_SELFTEST): $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS) dv/model/selftest/model_selftest.cpp
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(PRS_MODEL_CXXFLAGS) -Wall -Wextra -o $@ $(PRS_MODEL_SOURCES) dv/model/selftest/model_selftest.cpp

.PHONY: test-model model-build
# the self-test binary serves two targets, so one builds it and the other waits
model-build:
	mkdir -p $(BUILD)
	flock $(MODEL_BUILD).lock $(MAKE) --no-print-directory $(MODEL_SELFTEST)

test-model: model-build
	rm -rf $(MODEL_BUILD)/data
	mkdir -p $(MODEL_BUILD)/data
	$(MODEL_SELFTEST) $(MODEL_BUILD)/data
	$(PYTHON) dv/model/selftest/compare.py $(MODEL_BUILD)/data

# a DDM frame of twelve transmitters at dop_shift = dop_log2, which misses the 60 dB figure
.PHONY: test-model-ddm_headroom
test-model-ddm_headroom: model-build
	rm -rf $(MODEL_BUILD)/headroom
	mkdir -p $(MODEL_BUILD)/headroom
	$(MODEL_SELFTEST) $(MODEL_BUILD)/headroom ddm_headroom
	$(PYTHON) dv/model/selftest/compare.py $(MODEL_BUILD)/headroom ddm_frame_checks

TEST_TARGETS += test-model test-model-ddm_headroom

# the scene generator includes the harness header, so its check waits for the verilated model
SCENE_CHECK := $(MODEL_BUILD)/scene_check

$(SCENE_CHECK): $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS) dv/tb/prs_scene.cpp dv/tb/prs_scene.h dv/tests/model/scene_check.cpp $(VTOP_STAMP)
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(VTOP_CXXFLAGS) -Idv/model -Iinclude -Idv/tb -o $@ $(PRS_MODEL_SOURCES) dv/tb/prs_scene.cpp \
	  dv/tests/model/scene_check.cpp

.PHONY: test-model-scene
test-model-scene:
	$(VTOP_ONCE)
	$(MAKE) --no-print-directory $(SCENE_CHECK)
	$(SCENE_CHECK) $(MODEL_BUILD)

TEST_TARGETS += test-model-scene

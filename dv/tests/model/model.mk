PRS_MODEL_SOURCES = $(wildcard dv/model/prs_model*.cpp)
PRS_MODEL_HEADERS = dv/model/prs_model.h include/prs_regs.h $(wildcard dv/model/prs_dfe_coef.h)
PRS_MODEL_CXXFLAGS = -std=c++17 -O2 -Idv/model -Iinclude

# The model is compiled once into an archive that the testbenches link. Testbenches build side by side under
# make test, so the archive is made under a lock by a make of its own, which finds it up to date when another
# has just made it.
PRS_MODEL_LIB := $(BUILD)/model/lib/libprs_model.a
PRS_MODEL_LIB_OBJS := $(patsubst dv/model/%.cpp,$(BUILD)/model/lib/%.o,$(PRS_MODEL_SOURCES))

ifeq ($(PRS_MODEL_LIB_LOCKED),1)
$(PRS_MODEL_LIB): $(PRS_MODEL_LIB_OBJS)
	rm -f $@
	ar rcs $@ $^

$(BUILD)/model/lib/%.o: dv/model/%.cpp $(PRS_MODEL_HEADERS)
	$(CXX) $(PRS_MODEL_CXXFLAGS) -c -o $@ $<
else
$(PRS_MODEL_LIB): $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS)
	mkdir -p $(@D)
	flock $(@D).lock $(MAKE) --no-print-directory PRS_MODEL_LIB_LOCKED=1 $@
endif

MODEL_BUILD := $(BUILD)/model
MODEL_SELFTEST := $(MODEL_BUILD)/model_selftest

$(MODEL_SELFTEST): $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) dv/model/selftest/model_selftest.cpp
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(PRS_MODEL_CXXFLAGS) -Wall -Wextra -o $@ dv/model/selftest/model_selftest.cpp $(PRS_MODEL_LIB)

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

$(SCENE_CHECK): $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) dv/tb/prs_scene.cpp dv/tb/prs_scene.h dv/tests/model/scene_check.cpp $(VTOP_STAMP)
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(VTOP_CXXFLAGS) -Idv/model -Iinclude -Idv/tb -o $@ dv/tb/prs_scene.cpp dv/tests/model/scene_check.cpp \
	  $(PRS_MODEL_LIB)

.PHONY: test-model-scene
test-model-scene:
	$(VTOP_ONCE)
	$(MAKE) --no-print-directory $(SCENE_CHECK)
	$(SCENE_CHECK) $(MODEL_BUILD)

TEST_TARGETS += test-model-scene

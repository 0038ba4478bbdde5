E2E_BUILD := $(BUILD)/e2e
E2E_OBJ := $(E2E_BUILD)/obj
E2E_BIN := $(E2E_BUILD)/prs_e2e_tests
E2E_SEED ?= 1
E2E_CASES := ring_basic ring_empty ring_lastbins ring_sizes ring_overlap ring_single ring_full axi_error steer_crc \
  accuracy_sqnr accuracy_detect mimo_tdm12_fast mimo_tdm4_padded mimo_tdm8_padded mimo_ddm12_k16 mimo_ddm4_k8 \
  mimo_ddm_arm_limit mimo_ddm_to_tdm accuracy_mimo

E2E_CPP := $(wildcard dv/tb/*.cpp) $(wildcard dv/model/prs_model*.cpp) dv/tests/e2e/e2e_bench.cpp dv/tests/e2e/e2e_cases.cpp \
  dv/tests/e2e/e2e_mimo.cpp
E2E_HEADERS := $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h) include/prs_regs.h dv/tests/e2e/e2e_bench.h
E2E_OBJS := $(patsubst %.cpp,$(E2E_BUILD)/o/%.o,$(filter-out $(PRS_MODEL_SOURCES),$(E2E_CPP)))
E2E_INCLUDES := -I$(CURDIR)/dv/model -I$(CURDIR)/include -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/tests/e2e

$(E2E_BUILD)/o/%.o: %.cpp $(E2E_HEADERS) $(VTOP_STAMP)
	mkdir -p $(dir $@)
	$(CXX) $(VTOP_CXXFLAGS) $(E2E_INCLUDES) -c -o $@ $<

$(E2E_BIN): $(E2E_OBJS) $(PRS_MODEL_LIB) $(VTOP_STAMP)
	$(CXX) -o $@ $(E2E_OBJS) $(PRS_MODEL_LIB) $(VTOP_LIBS) $(VTOP_LDLIBS)

.PHONY: e2e-build latency $(addprefix test-e2e-,$(E2E_CASES))

e2e-build:
	$(E2E_BUILD_ONCE)

# the cases run in parallel under make test, so one of them builds and the others wait
E2E_BUILD_ONCE = $(VTOP_ONCE) && mkdir -p $(E2E_BUILD) \
  && flock $(E2E_BUILD).lock $(MAKE) --no-print-directory $(E2E_BIN)

$(addprefix test-e2e-,$(filter-out accuracy_sqnr,$(E2E_CASES))): test-e2e-%:
	$(E2E_BUILD_ONCE)
	timeout 600 $(E2E_BIN) $* $(E2E_SEED)

test-e2e-accuracy_sqnr:
	$(E2E_BUILD_ONCE)
	rm -rf $(E2E_BUILD)/sqnr
	mkdir -p $(E2E_BUILD)/sqnr
	timeout 600 $(E2E_BIN) accuracy_sqnr $(E2E_SEED) $(E2E_BUILD)/sqnr
	$(PYTHON) dv/tests/e2e/accuracy.py $(E2E_BUILD)/sqnr

# the requirements' frame-latency and detection-accuracy runs take longer than the test budget, so they run outside
# make test; each closes with its figure
.PHONY: accuracy
latency:
	$(E2E_BUILD_ONCE)
	set -o pipefail; timeout 3600 $(E2E_BIN) latency $(E2E_SEED) | tee $(E2E_BUILD)/latency.log; rc=$$?; \
	  grep '^frame latency:' $(E2E_BUILD)/latency.log || echo "frame latency: no figure"; exit $$rc

# seeds run side by side and their targets are summed; each seed runs all four profiles ACCURACY_FRAMES times, and
# the single-transmitter run repeats accuracy_detect at its full size. At most ACCURACY_PARALLEL runs go at once, and
# GNU xargs takes one more for every SIGUSR1, so a shared machine can widen the pool as other runs end.
ACCURACY_SEEDS ?= 2 3 4 5 6 7
ACCURACY_FRAMES ?= 4
ACCURACY_PARALLEL ?= 7
DETECT_FRAMES ?= 16
DETECT_TARGETS ?= 25

accuracy:
	$(E2E_BUILD_ONCE)
	rm -rf $(E2E_BUILD)/accuracy
	mkdir -p $(E2E_BUILD)/accuracy
	printf '%s\n' detect $(ACCURACY_SEEDS) | xargs -P $(ACCURACY_PARALLEL) -I{} sh -c 'if [ {} = detect ]; then \
	  E2E_DETECT_FRAMES=$(DETECT_FRAMES) E2E_DETECT_TARGETS=$(DETECT_TARGETS) timeout 3600 $(E2E_BIN) accuracy_detect \
	  $(E2E_SEED) > $(E2E_BUILD)/accuracy/detect.log 2>&1; echo "detect exit $$?" >> $(E2E_BUILD)/accuracy/detect.log; \
	  else E2E_ACCURACY_FRAMES=$(ACCURACY_FRAMES) E2E_ACCURACY_TARGETS=0 E2E_ACCURACY_PROFILES=0123 timeout 7200 \
	  $(E2E_BIN) accuracy_mimo {} > $(E2E_BUILD)/accuracy/seed{}.log 2>&1; \
	  echo "seed {} exit $$?" >> $(E2E_BUILD)/accuracy/seed{}.log; fi'
	grep -h -E '^  miss|^FAIL|exit' $(E2E_BUILD)/accuracy/seed*.log $(E2E_BUILD)/accuracy/detect.log; true
	grep -h -E 'targets 3 dB or more above threshold, ' $(E2E_BUILD)/accuracy/detect.log
	$(PYTHON) dv/tests/e2e/accuracy_sum.py $(E2E_BUILD)/accuracy $(words $(ACCURACY_SEEDS))
	! grep -q -E 'exit [^0]' $(E2E_BUILD)/accuracy/detect.log

TEST_TARGETS += $(addprefix test-e2e-,$(E2E_CASES))

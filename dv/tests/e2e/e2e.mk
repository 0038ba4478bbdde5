E2E_BUILD := $(BUILD)/e2e
E2E_OBJ := $(E2E_BUILD)/obj
E2E_BIN := $(E2E_OBJ)/Ve2e
E2E_SEED ?= 1
E2E_CASES := ring_basic ring_empty ring_lastbins ring_sizes ring_overlap ring_single ring_full axi_error steer_crc \
  accuracy_sqnr accuracy_detect

# bind files come after the checker modules they instantiate
E2E_CHECKER_FILES := $(wildcard dv/checkers/*.sv)
E2E_BIND_FILES := $(filter %_bind.sv %_binds.sv,$(E2E_CHECKER_FILES))
E2E_CHECKERS := $(filter-out $(E2E_BIND_FILES),$(E2E_CHECKER_FILES)) $(E2E_BIND_FILES)
E2E_RTL := $(wildcard rtl/*.f rtl/*.sv rtl/prim/*.f rtl/prim/*.sv rtl/units/*/*.f rtl/units/*/*.sv)
E2E_CPP := $(wildcard dv/tb/*.cpp) $(wildcard dv/model/prs_model*.cpp) dv/tests/e2e/e2e_bench.cpp \
  dv/tests/e2e/e2e_cases.cpp
E2E_HEADERS := $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h) include/prs_regs.h dv/tests/e2e/e2e_bench.h

$(E2E_BIN): $(E2E_RTL) $(wildcard $(MODEL_DIR)/*.sv) $(E2E_CHECKERS) $(E2E_CPP) $(E2E_HEADERS)
	mkdir -p $(E2E_OBJ)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module prs_top -Mdir $(E2E_OBJ) -o Ve2e \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath include) -I$(abspath dv/tb) -I$(abspath dv/tests/e2e)" \
	  -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) $(E2E_CHECKERS) $(abspath $(E2E_CPP)) \
	  > $(E2E_BUILD)/build.log 2>&1 || (tail -40 $(E2E_BUILD)/build.log; exit 1)

.PHONY: e2e-build latency $(addprefix test-e2e-,$(E2E_CASES))

e2e-build: $(E2E_BIN)

# the cases run in parallel under make test, so one of them builds and the others wait
E2E_BUILD_ONCE = mkdir -p $(E2E_BUILD) && flock $(E2E_BUILD)/build.lock $(MAKE) --no-print-directory $(E2E_BIN)

$(addprefix test-e2e-,$(filter-out accuracy_sqnr,$(E2E_CASES))): test-e2e-%:
	$(E2E_BUILD_ONCE)
	timeout 600 $(E2E_BIN) $* $(E2E_SEED)

test-e2e-accuracy_sqnr:
	$(E2E_BUILD_ONCE)
	rm -rf $(E2E_BUILD)/sqnr
	mkdir -p $(E2E_BUILD)/sqnr
	timeout 600 $(E2E_BIN) accuracy_sqnr $(E2E_SEED) $(E2E_BUILD)/sqnr
	$(PYTHON) dv/tests/e2e/accuracy.py $(E2E_BUILD)/sqnr

# the requirements' frame-latency case takes longer than the test budget, so it runs outside make test
latency:
	$(E2E_BUILD_ONCE)
	timeout 3600 $(E2E_BIN) latency $(E2E_SEED)

TEST_TARGETS += $(addprefix test-e2e-,$(E2E_CASES))

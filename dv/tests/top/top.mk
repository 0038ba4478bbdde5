TOP_BUILD := $(BUILD)/top
TOP_SEED ?= 1
TOP_BIN := $(TOP_BUILD)/obj/Vprs_top
TOP_CASES := apb commit capture_128 capture_512 capture_1024 capture_dec2 capture_dec4 capture_blank \
  sizes drain framing resets fullrate pipeline

# checkers first, then the files that bind them
TOP_CHECKERS = $(filter-out %_bind.sv %_binds.sv,$(wildcard dv/checkers/*.sv)) \
  $(filter %_bind.sv %_binds.sv,$(wildcard dv/checkers/*.sv))
TOP_CPP = $(wildcard dv/tb/*.cpp) $(wildcard dv/tests/top/*.cpp)
TOP_DEPS = $(shell find rtl -name '*.sv' -o -name '*.f') $(wildcard $(MODEL_DIR)/*.sv) $(TOP_CHECKERS) $(TOP_CPP) \
  $(wildcard dv/tb/*.h) $(wildcard dv/tests/top/*.h) $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS)
TOP_INCLUDES = -I$(CURDIR)/dv/model -I$(CURDIR)/include -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/tests/top

.PHONY: build-top $(addprefix test-top-,$(TOP_CASES))

build-top: $(TOP_BIN)

$(TOP_BIN): $(TOP_DEPS)
	mkdir -p $(TOP_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Wno-lint -Wno-style --top-module prs_top -Mdir $(TOP_BUILD)/obj -o Vprs_top \
	  -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) $(TOP_CHECKERS) $(TOP_CPP) $(PRS_MODEL_SOURCES) \
	  -CFLAGS "-std=c++17 -O2 $(TOP_INCLUDES)" > $(TOP_BUILD)/build.log 2>&1 \
	  || (grep -E '%Error|error:' $(TOP_BUILD)/build.log | head -40; exit 1)

$(addprefix test-top-,$(TOP_CASES)): test-top-%: $(TOP_BIN)
	timeout 600 $(TOP_BIN) --case $* --seed $(TOP_SEED)

TEST_TARGETS += $(addprefix test-top-,$(TOP_CASES))

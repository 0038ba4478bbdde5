SHELL := /bin/bash
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build
JOBS ?= 4

TOP_FILELIST := rtl/prs_top.f
MODEL_DIR := dv/models

TEST_TARGETS :=
LINT_FILELISTS :=

.PHONY: all ci lint lint-verilator lint-slang lint-format test elab formal mutants clean

all: lint test elab

# lint first; elaboration and the mutants run beside the tests; the test summary closes the log
ci:
	$(MAKE) --no-print-directory lint
	mkdir -p $(BUILD)
	( $(MAKE) --no-print-directory elab > $(BUILD)/ci_elab.log 2>&1; echo $$? > $(BUILD)/ci_elab.rc ) & \
	( $(MAKE) --no-print-directory mutants > $(BUILD)/ci_mutants.log 2>&1; echo $$? > $(BUILD)/ci_mutants.rc ) & \
	$(MAKE) --no-print-directory test | tee $(BUILD)/ci_test.log; test_rc=$${PIPESTATUS[0]}; wait; \
	echo "---- elab"; tail -5 $(BUILD)/ci_elab.log; echo "---- mutants"; cat $(BUILD)/ci_mutants.log; \
	echo "---- result"; tail -1 $(BUILD)/ci_test.log; \
	[ $$test_rc -eq 0 ] && [ "$$(cat $(BUILD)/ci_elab.rc)" = 0 ] && [ "$$(cat $(BUILD)/ci_mutants.rc)" = 0 ]

# one verilated model of the top level, shared by every top-level test binary
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
VTOP_DIR := $(BUILD)/vtop
VTOP_OBJ := $(VTOP_DIR)/obj
VTOP_STAMP := $(VTOP_DIR)/stamp
VTOP_LIBS := $(VTOP_OBJ)/Vprs_top__ALL.a $(VTOP_OBJ)/libverilated.a
VTOP_CHECKERS := $(filter-out %_bind.sv %_binds.sv,$(wildcard dv/checkers/*.sv)) \
  $(filter %_bind.sv %_binds.sv,$(wildcard dv/checkers/*.sv))
VTOP_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f') $(wildcard $(MODEL_DIR)/*.sv) $(VTOP_CHECKERS)
VTOP_CXXFLAGS := -std=c++17 -O2 -faligned-new -I$(abspath $(VTOP_OBJ)) -I$(VERILATOR_ROOT_DIR)/include \
  -I$(VERILATOR_ROOT_DIR)/include/vltstd -DVERILATOR=1 -DVM_COVERAGE=0 -DVM_SC=0 -DVM_TIMING=0 \
  -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0
VTOP_LDLIBS := -pthread -lpthread -latomic -ldl

# small split files and light optimization keep the build of the large model short
$(VTOP_STAMP): $(VTOP_SOURCES)
	mkdir -p $(VTOP_DIR)
	rm -rf $(VTOP_OBJ)
	$(VERILATOR) --cc --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module prs_top --output-split 4000 --output-split-cfuncs 4000 -Mdir $(VTOP_OBJ) \
	  -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) $(VTOP_CHECKERS) > $(VTOP_DIR)/verilate.log 2>&1 \
	  || (grep -E '%Error' $(VTOP_DIR)/verilate.log | head -40; exit 1)
	$(MAKE) --no-print-directory -C $(VTOP_OBJ) -f Vprs_top.mk -j $(JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 \
	  OPT_GLOBAL=-O1 Vprs_top__ALL.a libverilated.a > $(VTOP_DIR)/compile.log 2>&1 \
	  || (grep -E 'error' $(VTOP_DIR)/compile.log | head -40; exit 1)
	touch $@

.PHONY: vtop
vtop:
	mkdir -p $(BUILD)
	flock $(BUILD)/vtop.lock $(MAKE) --no-print-directory $(VTOP_STAMP)

include $(sort $(wildcard dv/tests/*/*.mk))
include $(sort $(wildcard syn/*.mk))

lint: lint-verilator lint-slang lint-format

# the fakeram models stand in for the ASAP7 macros in every simulation build
lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module prs_top -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) syn/lint_waivers.vlt

# every RTL file as Verible formats it with the committed flags
lint-format:
	@status=0; for file in $(shell find rtl -name '*.sv' | sort); do \
	  verible-verilog-format --flagfile=syn/verible.flags --verify $$file > /dev/null 2>&1 \
	    || { echo "lint-format: $$file needs formatting"; status=1; }; \
	done; [ $$status -eq 0 ] && echo "lint-format: passed"; exit $$status

lint-slang:
	$(SLANG) --top prs_top -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) --error-limit 50

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: passed"

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) $(TEST_TARGETS)

# each proof is a file and task under dv/formal, two at a time; anything but PASS fails
FORMAL_PROOFS := prs_async_fifo/prove prs_seq_frames/bmc prs_cfar_fifo/bmc prs_post_ring/bmc \
  prs_cfar_policy/prove prs_seq_frames/prove prs_seq_commit/prove prs_axi_rd/bmc prs_axi_wr/bmc \
  prs_axi_arb/read prs_axi_arb/write

formal:
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	-printf '%s\n' $(FORMAL_PROOFS) | TMPDIR=/tmp xargs -P 2 -I {} sh -c 'cd dv/formal && sby -f \
	  -d $(abspath $(BUILD))/formal/$$(echo {} | tr / _) $$(dirname {}).sby $$(basename {}) \
	  > $(abspath $(BUILD))/formal/$$(echo {} | tr / _).log 2>&1'
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(BUILD)/formal/$$(echo $$proof | tr / _)/status 2>/dev/null | cut -d' ' -f1); \
	  echo "formal: $$proof $${result:-NO RESULT}"; [ "$$result" = PASS ] || status=1; \
	done; exit $$status

# deliberate test bugs, each applied to a copy of the repository
mutants:
	$(PYTHON) dv/mutants/mutants.py run --build $(BUILD) --parallel 3 --jobs 2

clean:
	rm -rf $(BUILD)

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
MUTANT_TARGETS :=

.PHONY: all ci lint lint-verilator lint-slang test elab mutants clean

all: lint test elab

ci: lint elab test mutants

include $(sort $(wildcard dv/tests/*/*.mk))

lint: lint-verilator lint-slang

# the fakeram models stand in for the ASAP7 macros in every simulation build
lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module prs_top -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) syn/lint_waivers.vlt

lint-slang:
	$(SLANG) --top prs_top -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) --error-limit 50

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: passed"

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) $(TEST_TARGETS)

mutants: $(MUTANT_TARGETS)

clean:
	rm -rf $(BUILD)

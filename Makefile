VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build
JOBS ?= 4

TEST_TARGETS :=
LINT_FILELISTS :=
MUTANT_TARGETS :=

.PHONY: all lint test elab clean

all: lint test elab

include $(sort $(wildcard dv/tests/*/*.mk))

test: $(TEST_TARGETS)

clean:
	rm -rf $(BUILD)

SHELL := /bin/bash
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build
JOBS ?= 4
COVERAGE ?= 0

TOP_FILELIST := rtl/prs_top.f
MODEL_DIR := dv/models

# the words of a file list, read by make itself rather than by a shell at every parse
filelist = $(filter-out -f,$(strip $(file <$(1))))

TEST_TARGETS :=

# unit testbenches: the evaluation code optimized, the one-time set-up code not, so that a build
# takes minutes on one core. With coverage, test-dfft at -O1 ran its 2,419,802 cycles in 124 CPU seconds
# against 151 at -O2, and it builds faster.
VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
LINT_FILELISTS :=

.PHONY: all ci lint lint-verilator lint-slang lint-format test elab formal mutants coverage clean

all: lint test elab

# The top-level model build starts at once, with lint and elaboration beside it. The mutants start once that
# model is built, so that their own top-level build and long rows overlap the suite instead of running alone at
# its end. The coverage report and the formal proofs follow the suite, because the proofs have wall-clock limits.
CI_TAIL := $(BUILD)/ci_tail

ci:
	mkdir -p $(BUILD)
	rm -f $(CI_TAIL) $(BUILD)/ci_lint.rc $(BUILD)/ci_elab.rc $(BUILD)/ci_mutants.rc
	( $(MAKE) --no-print-directory lint > $(BUILD)/ci_lint.log 2>&1; echo $$? > $(BUILD)/ci_lint.rc; \
	  $(MAKE) --no-print-directory elab > $(BUILD)/ci_elab.log 2>&1; echo $$? > $(BUILD)/ci_elab.rc ) & \
	( while [ ! -e $(VTOP_STAMP) ] && [ ! -e $(CI_TAIL) ]; do sleep 5; done; \
	  $(MAKE) --no-print-directory mutants COVERAGE=0 > $(BUILD)/ci_mutants.log 2>&1; \
	  echo $$? > $(BUILD)/ci_mutants.rc ) & \
	$(MAKE) --no-print-directory test COVERAGE=1 TEST_TAIL=$(CI_TAIL) | tee $(BUILD)/ci_test.log; \
	test_rc=$${PIPESTATUS[0]}; touch $(CI_TAIL); \
	$(MAKE) --no-print-directory coverage COVERAGE=1 > $(BUILD)/ci_coverage.log 2>&1; coverage_rc=$$?; \
	$(MAKE) --no-print-directory formal > $(BUILD)/ci_formal.log 2>&1; formal_rc=$$?; \
	wait; \
	echo "---- lint"; cat $(BUILD)/ci_lint.log; echo "---- elab"; tail -5 $(BUILD)/ci_elab.log; \
	echo "---- coverage"; cat $(BUILD)/ci_coverage.log; \
	echo "---- formal"; grep '^formal:' $(BUILD)/ci_formal.log; echo "---- mutants"; cat $(BUILD)/ci_mutants.log; \
	echo "---- result"; grep -E '^cpu time:' $(BUILD)/ci_test.log; tail -1 $(BUILD)/ci_test.log; \
	[ $$test_rc -eq 0 ] && [ $$coverage_rc -eq 0 ] && [ $$formal_rc -eq 0 ] \
	  && [ "$$(cat $(BUILD)/ci_lint.rc)" = 0 ] && [ "$$(cat $(BUILD)/ci_elab.rc)" = 0 ] \
	  && [ "$$(cat $(BUILD)/ci_mutants.rc)" = 0 ]

# coverage switch
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_MODE := $(BUILD)/coverage.mode
COVERAGE_CONFIG := dv/coverage/prs_coverage.vlt
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt

# Every simulation build depends on the mode file, which is rewritten only when the setting changes, so a build
# made under the other setting is rebuilt.
.PHONY: coverage-mode
$(COVERAGE_MODE): coverage-mode
	@mkdir -p $(BUILD)
	@echo $(COVERAGE) | cmp -s - $@ || echo $(COVERAGE) > $@

ifeq ($(COVERAGE),1)
COVERAGE_VFLAGS := --coverage-line --coverage-user $(CURDIR)/$(COVERAGE_CONFIG)
# the binaries that Verilator gives a main of its own name their data file by plusarg
COVERAGE_PLUSARGS := +verilator+coverage+file+$${PRS_COVERAGE_PREFIX:-coverage}.$$$$.dat
else
COVERAGE_VFLAGS :=
COVERAGE_PLUSARGS :=
endif

# cover points of the named units, also compiled into the unit testbenches of a coverage build
COVERAGE_POINTS := $(wildcard dv/checkers/prs_*_cov.sv dv/checkers/prs_*_cov_bind.sv)
coverage_points = $(if $(filter 1,$(COVERAGE)),$(foreach unit,$(1),dv/checkers/prs_$(unit)_cov.sv \
  dv/checkers/prs_$(unit)_cov_bind.sv))

# Verilator's run-time library, compiled once for the unit testbenches built without --timing (plain) and once for
# those built with it (timing), instead of once in every build folder. A coverage build has archives of its own. Each
# is made by the generated makefile of a small design, so its compile flags and object list are Verilator's own. The
# timing archive takes a testbench with delays, because Verilator leaves the timing support out of a design without
# them.
VLIB_DIR := $(BUILD)/verilated
vlib = $(VLIB_DIR)/$(1)$(if $(filter 1,$(COVERAGE)),_coverage)/libverilated.a
VLIB_DESIGN_plain := --top-module prs_sync rtl/prim/prs_sync.sv
VLIB_DESIGN_timing := --timing --top-module prim_merge_tb -f rtl/prim/prs_prim.f dv/tests/prim/prim_merge_tb.sv

# Verilator options of a unit build that links the archive of the given kind. Emptying the global object lists keeps
# the build from compiling its own copy. A build on one job compiles its model in one fast and one slow file, so a
# precompiled header would be made for a single use and costs more than it saves; the header step is cut down to a
# preprocessor pass whose output is not read.
vlib_link = -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW= VK_PCH_I_FAST= VK_PCH_I_SLOW=" \
  -MAKEFLAGS "CFG_CXXFLAGS_PCH='-E -x c++-header'" -LDFLAGS $(abspath $(call vlib,$(1)))

ifeq ($(VLIB_LOCKED),1)
$(VLIB_DIR)/%/libverilated.a:
	rm -rf $(@D)
	mkdir -p $(@D)
	$(VERILATOR) --cc $(if $(filter 1,$(COVERAGE)),--coverage-line) --prefix Vlib -Mdir $(@D) \
	  $(VLIB_DESIGN_$(firstword $(subst _, ,$*))) > $(@D)/build.log 2>&1 || (tail -20 $(@D)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(@D) -f Vlib.mk OPT_GLOBAL=-O1 libverilated.a >> $(@D)/build.log 2>&1 \
	  || (tail -20 $(@D)/build.log; exit 1)
else
$(VLIB_DIR)/%/libverilated.a:
	mkdir -p $(VLIB_DIR)
	flock $(VLIB_DIR).lock $(MAKE) --no-print-directory VLIB_LOCKED=1 $@
endif

# one verilated model of the top level, shared by every top-level test binary
# The query starts a Perl interpreter, so it runs once and the recursive makes take the result from the
# environment.
ifndef VERILATOR_ROOT_DIR
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
endif
export VERILATOR_ROOT_DIR
VTOP_DIR := $(BUILD)/vtop
VTOP_OBJ := $(VTOP_DIR)/obj
VTOP_STAMP := $(VTOP_DIR)/stamp
VTOP_LIBS := $(VTOP_OBJ)/Vprs_top__ALL.a $(VTOP_OBJ)/libverilated.a
VTOP_CHECKERS := $(filter-out %_bind.sv %_binds.sv,$(wildcard dv/checkers/*.sv)) \
  $(filter %_bind.sv %_binds.sv,$(wildcard dv/checkers/*.sv))
VTOP_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f') $(wildcard $(MODEL_DIR)/*.sv) $(VTOP_CHECKERS) \
  $(COVERAGE_MODE) $(COVERAGE_CONFIG)
# compile settings, lowered by the mutant builds. The model stays at -O1 because -O2 ran the commit and
# capture_128 cases about a fifth slower with coverage, and its build took longer.
TOP_CXX_OPT ?= -O2
VTOP_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# With files of 20,000 statements make vtop COVERAGE=1 JOBS=1 took 325 CPU seconds, against 391 with files of
# 4,000. The functions stay split at 4,000.
VTOP_SPLIT ?= --output-split 20000 --output-split-cfuncs 4000
VTOP_CXXFLAGS := -std=c++17 $(TOP_CXX_OPT) -faligned-new -I$(abspath $(VTOP_OBJ)) -I$(VERILATOR_ROOT_DIR)/include \
  -I$(VERILATOR_ROOT_DIR)/include/vltstd -DVERILATOR=1 -DVM_COVERAGE=$(COVERAGE) -DVM_SC=0 -DVM_TIMING=0 \
  -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0
VTOP_LDLIBS := -pthread -lpthread -latomic -ldl

# split files and light optimization keep the build of the large model short
$(VTOP_STAMP): $(VTOP_SOURCES)
	mkdir -p $(VTOP_DIR)
	rm -rf $(VTOP_OBJ)
	$(VERILATOR) --cc --assert --x-assign unique --x-initial unique -Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style \
	  $(COVERAGE_VFLAGS) \
	  --top-module prs_top $(VTOP_SPLIT) -Mdir $(VTOP_OBJ) \
	  -f $(TOP_FILELIST) $(wildcard $(MODEL_DIR)/*.sv) $(VTOP_CHECKERS) > $(VTOP_DIR)/verilate.log 2>&1 \
	  || (grep -E '%Error' $(VTOP_DIR)/verilate.log | head -40; exit 1)
	$(MAKE) --no-print-directory -C $(VTOP_OBJ) -f Vprs_top.mk -j $(JOBS) $(VTOP_OPT) \
	  Vprs_top__ALL.a libverilated.a > $(VTOP_DIR)/compile.log 2>&1 \
	  || (grep -E 'error' $(VTOP_DIR)/compile.log | head -40; exit 1)
	touch $@

# the recipe line of every target that needs the model, so that a test starts no make of its own for it
VTOP_ONCE = mkdir -p $(BUILD) && flock $(BUILD)/vtop.lock $(MAKE) --no-print-directory $(VTOP_STAMP)

.PHONY: vtop
vtop:
	$(VTOP_ONCE)

# the model's source list first, because other lists name it in prerequisites
include dv/tests/model/model.mk
include $(sort $(filter-out dv/tests/model/model.mk,$(wildcard dv/tests/*/*.mk)))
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
	$(PYTHON) dv/run_tests.py --build $(BUILD) $(if $(filter 1,$(COVERAGE)),--coverage $(COVERAGE_DATA)) \
	  $(if $(TEST_TAIL),--tail-file $(TEST_TAIL)) $(if $(TEST_PARALLEL),--parallel $(TEST_PARALLEL)) $(TEST_TARGETS)

# unit builds follow the coverage setting
$(DFE_SIM) $(RFFT_SIM) $(ANGLE_SIM) $(AXI_BUILD)/Vprs_axi_tb $(DFFT_BUILD)/Vprs_dfft_tb $(SEQ_BUILD)/Vseq_tb: \
  $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(COVERAGE_POINTS)
$(PRIM_BUILD)/secded/Vprim_secded_tb $(PRIM_BUILD)/ram/Vprim_ram_tb $(PRIM_BUILD)/fifo/Vprim_fifo_tb \
  $(PRIM_BUILD)/merge/Vprim_merge_tb: $(COVERAGE_MODE) $(COVERAGE_CONFIG)

# the model's own tests simulate no RTL, so they leave no coverage data
COVERAGE_NO_RTL := $(filter test-model%,$(TEST_TARGETS))

coverage:
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_DATA) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --cover-files 'dv/checkers/prs_*_cov.sv' --no-rtl $(COVERAGE_NO_RTL) --out $(COVERAGE_DIR) \
	  --known-unhit dv/coverage/known_unhit.txt

# each proof is a file and task under dv/formal, two at a time; anything but PASS fails
FORMAL_PROOFS := prs_async_fifo/prove prs_seq_frames/bmc prs_cfar_fifo/prove prs_cfar_fifo_place/prove prs_post_ring/bmc \
  prs_cfar_policy/prove prs_seq_frames/prove prs_seq_commit/prove prs_axi_rd/bmc prs_axi_wr/bmc \
  prs_axi_arb/read prs_axi_arb/write prs_cfar_fifo_frame/prove prs_cfar_fifo_frame/cover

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

# deliberate test bugs: one copy and one build per testbench, every row of it behind a selector read at run time,
# one testbench per core
MUTANT_PARALLEL ?= $(shell nproc)
mutants:
	$(PYTHON) dv/mutants/mutants.py run --build $(BUILD) --parallel $(MUTANT_PARALLEL) --jobs 1 --timeout 1800

clean:
	rm -rf $(BUILD)

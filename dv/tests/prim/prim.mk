VERILATOR ?= verilator
BUILD ?= build

PRIM_BUILD := $(BUILD)/prim
PRIM_RTL := $(wildcard rtl/prim/*.sv) rtl/prim/prs_prim.f
PRIM_MODELS := $(wildcard dv/models/fakeram7_*.sv dv/models/fakeregfile_*.sv)
PRIM_CHECKERS := dv/checkers/prs_ram_chk.sv dv/checkers/prs_async_fifo_chk.sv \
	dv/checkers/prs_prim_binds.sv dv/checkers/prs_async_fifo_prop.sv dv/checkers/prs_prop_binds.sv
PRIM_SEED ?= 17
PRIM_RUN := +verilator+rand+reset+2 +verilator+seed+$(PRIM_SEED) $(COVERAGE_PLUSARGS)

# SYNCASYNCNET: the checkers sample the asynchronous resets in disable iff
# each simulation runs for about a second, so the C++ is compiled without optimization to keep the builds short
PRIM_VFLAGS := -Wall -Wno-SYNCASYNCNET $(COVERAGE_VFLAGS) --assert --x-assign unique --x-initial unique -j $(JOBS) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -f rtl/prim/prs_prim.f -y dv/models
# every delay in the testbenches is non-zero at run time
PRIM_SIM_FLAGS := --binary --timing --no-sched-zero-delay --timescale 1ps/1ps $(call vlib_link,timing)

TEST_TARGETS += test-prim
LINT_FILELISTS += rtl/prim/prs_prim.f

.PHONY: test-prim test-prim-secded test-prim-ram test-prim-fifo test-prim-merge

test-prim: test-prim-secded test-prim-ram test-prim-fifo test-prim-merge

$(PRIM_BUILD)/secded/Vprim_secded_tb: $(PRIM_RTL) dv/tests/prim/prim_secded_tb.sv \
		dv/tests/prim/prim_secded_main.cpp $(call vlib,plain)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build $(PRIM_VFLAGS) $(call vlib_link,plain) --Mdir $(@D) --top-module prim_secded_tb \
		-o Vprim_secded_tb dv/tests/prim/prim_secded_tb.sv dv/tests/prim/prim_secded_main.cpp \
		> $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(PRIM_BUILD)/ram/Vprim_ram_tb: $(PRIM_RTL) $(PRIM_MODELS) $(PRIM_CHECKERS) \
		dv/tests/prim/prim_ram_tb.sv dv/tests/prim/prim_ram_1p_agent.sv \
		dv/tests/prim/prim_ram_1r1w_agent.sv $(call vlib,timing)
	@mkdir -p $(@D)
	$(VERILATOR) $(PRIM_SIM_FLAGS) $(PRIM_VFLAGS) --Mdir $(@D) --top-module prim_ram_tb \
		-o Vprim_ram_tb $(PRIM_CHECKERS) dv/tests/prim/prim_ram_1p_agent.sv \
		dv/tests/prim/prim_ram_1r1w_agent.sv dv/tests/prim/prim_ram_tb.sv \
		> $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(PRIM_BUILD)/fifo/Vprim_fifo_tb: $(PRIM_RTL) $(PRIM_CHECKERS) dv/tests/prim/prim_fifo_tb.sv $(call vlib,timing)
	@mkdir -p $(@D)
	$(VERILATOR) $(PRIM_SIM_FLAGS) $(PRIM_VFLAGS) --Mdir $(@D) --top-module prim_fifo_tb \
		-o Vprim_fifo_tb $(PRIM_CHECKERS) dv/tests/prim/prim_fifo_tb.sv \
		> $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(PRIM_BUILD)/merge/Vprim_merge_tb: $(PRIM_RTL) dv/tests/prim/prim_merge_tb.sv $(call vlib,timing)
	@mkdir -p $(@D)
	$(VERILATOR) $(PRIM_SIM_FLAGS) $(PRIM_VFLAGS) --Mdir $(@D) --top-module prim_merge_tb \
		-o Vprim_merge_tb dv/tests/prim/prim_merge_tb.sv \
		> $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

test-prim-merge: $(PRIM_BUILD)/merge/Vprim_merge_tb
	$< $(PRIM_RUN)

test-prim-secded: $(PRIM_BUILD)/secded/Vprim_secded_tb
	$< $(PRIM_RUN)

test-prim-ram: $(PRIM_BUILD)/ram/Vprim_ram_tb
	$< $(PRIM_RUN)

test-prim-fifo: $(PRIM_BUILD)/fifo/Vprim_fifo_tb
	$< $(PRIM_RUN)
	$< $(PRIM_RUN) +swap_clocks

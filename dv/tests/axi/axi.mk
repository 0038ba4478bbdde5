AXI_BUILD := $(BUILD)/axi
AXI_SEED ?= 1
AXI_SOURCES := $(call filelist,rtl/prim/prs_prim.f) rtl/prs_pkg.sv \
  $(wildcard $(MODEL_DIR)/*.sv) $(call filelist,rtl/units/axi/prs_axi.f) \
  dv/checkers/prs_axi_chk.sv dv/checkers/prs_axi_bind.sv dv/checkers/prs_axi_ids_prop.sv \
  dv/checkers/prs_axi_arb_prop.sv dv/checkers/prs_prop_binds.sv dv/tests/axi/prs_axi_tb.sv

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
AXI_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-axi

$(AXI_BUILD)/Vprs_axi_tb: $(AXI_SOURCES) dv/tests/axi/axi_main.cpp $(call vlib,plain)
	mkdir -p $(AXI_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_VFLAGS) --top-module prs_axi_tb -Mdir $(AXI_BUILD) -o Vprs_axi_tb \
	  $(AXI_VERILATOR_OPT) $(call vlib_link,plain) -CFLAGS "-std=c++17" $(AXI_SOURCES) $(call coverage_points,axi) dv/tests/axi/axi_main.cpp > $(AXI_BUILD)/build.log 2>&1 \
	  || (tail -40 $(AXI_BUILD)/build.log; exit 1)

test-axi: $(AXI_BUILD)/Vprs_axi_tb
	timeout 600 $(AXI_BUILD)/Vprs_axi_tb +verilator+rand+reset+2 +verilator+seed+$(AXI_SEED) +seed=$(AXI_SEED)

TEST_TARGETS += test-axi
LINT_FILELISTS += rtl/units/axi/prs_axi.f

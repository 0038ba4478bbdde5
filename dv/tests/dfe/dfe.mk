DFE_BUILD := $(BUILD)/dfe
DFE_SIM := $(DFE_BUILD)/Vprs_dfe_tb
DFE_FILELISTS := rtl/prim/prs_prim.f rtl/units/ingress/prs_ingress.f rtl/units/dfe/prs_dfe.f
DFE_CHECKERS := dv/checkers/prs_async_fifo_chk.sv dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv \
    dv/checkers/prs_ingress_chk.sv dv/checkers/prs_ingress_bind.sv \
    dv/checkers/prs_dfe_chk.sv dv/checkers/prs_dfe_bind.sv \
    dv/checkers/prs_async_fifo_prop.sv dv/checkers/prs_prop_binds.sv
DFE_MODEL := $(wildcard dv/model/prs_model*.cpp)
DFE_SOURCES := $(DFE_FILELISTS) $(foreach list,$(DFE_FILELISTS),$(call filelist,$(list))) rtl/prs_pkg.sv $(DFE_CHECKERS) \
    dv/tests/dfe/prs_dfe_tb.sv dv/tests/dfe/dfe_main.cpp dv/model/prs_dfe_coef.h dv/model/prs_model.h $(DFE_MODEL)

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
DFE_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# the checkers sample the asynchronous resets in disable iff
$(DFE_SIM): $(DFE_SOURCES) $(PRS_MODEL_LIB) $(call vlib,plain)
	@mkdir -p $(DFE_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET $(COVERAGE_VFLAGS) --top-module prs_dfe_tb -Mdir $(DFE_BUILD) \
	    $(DFE_VERILATOR_OPT) $(call vlib_link,plain) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	    -f rtl/prim/prs_prim.f rtl/prs_pkg.sv -f rtl/units/ingress/prs_ingress.f -f rtl/units/dfe/prs_dfe.f \
	    $(DFE_CHECKERS) dv/tests/dfe/prs_dfe_tb.sv $(call coverage_points,dfe) $(CURDIR)/dv/tests/dfe/dfe_main.cpp \
	    $(abspath $(PRS_MODEL_LIB)) -o Vprs_dfe_tb \
	    > $(DFE_BUILD)/build.log 2>&1 || (tail -40 $(DFE_BUILD)/build.log; exit 1)

.PHONY: test-dfe
test-dfe: $(DFE_SIM)
	$(DFE_SIM) +verilator+rand+reset+2 +verilator+seed+11

TEST_TARGETS += test-dfe
LINT_FILELISTS += rtl/units/ingress/prs_ingress.f rtl/units/dfe/prs_dfe.f

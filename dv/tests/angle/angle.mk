ANGLE_BUILD := $(BUILD)/angle
ANGLE_SIM := $(ANGLE_BUILD)/Vprs_angle_tb
ANGLE_SEED ?= 1
ANGLE_RTL := $(shell cat rtl/prim/prs_prim.f) rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv $(shell cat rtl/units/angle/prs_angle.f) \
    $(shell cat rtl/units/post/prs_post.f)
ANGLE_DV := $(wildcard $(MODEL_DIR)/*.sv) dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv \
    $(filter-out %_bind.sv,$(wildcard dv/checkers/prs_angle_*.sv)) dv/checkers/prs_angle_bind.sv \
    dv/checkers/prs_post_chk.sv dv/checkers/prs_post_bind.sv dv/checkers/prs_post_prop.sv \
    dv/checkers/prs_prop_binds.sv dv/tests/angle/prs_angle_tb.sv

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
ANGLE_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

$(ANGLE_SIM): $(ANGLE_RTL) $(ANGLE_DV) dv/tests/angle/angle_main.cpp $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS)
	mkdir -p $(ANGLE_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) -O2 --assert --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_VFLAGS) --top-module prs_angle_tb -Mdir $(ANGLE_BUILD) \
	    $(ANGLE_VERILATOR_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	    $(ANGLE_RTL) $(ANGLE_DV) $(CURDIR)/dv/tests/angle/angle_main.cpp \
	    $(addprefix $(CURDIR)/,$(PRS_MODEL_SOURCES)) -o Vprs_angle_tb > $(ANGLE_BUILD)/build.log 2>&1 \
	    || (tail -40 $(ANGLE_BUILD)/build.log; exit 1)

.PHONY: test-angle
test-angle: $(ANGLE_SIM)
	timeout 600 $(ANGLE_SIM) +verilator+rand+reset+2 +verilator+seed+$(ANGLE_SEED) +seed=$(ANGLE_SEED)

TEST_TARGETS += test-angle
LINT_FILELISTS += rtl/units/angle/prs_angle.f rtl/units/post/prs_post.f

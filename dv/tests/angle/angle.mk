ANGLE_BUILD := $(BUILD)/angle
ANGLE_SIM := $(ANGLE_BUILD)/Vprs_angle_tb
ANGLE_SEED ?= 1
ANGLE_RTL := $(call filelist,rtl/prim/prs_prim.f) rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv \
    $(call filelist,rtl/units/angle/prs_angle.f) $(call filelist,rtl/units/post/prs_post.f)
ANGLE_DV := $(wildcard $(MODEL_DIR)/*.sv) dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv \
    $(filter-out %_bind.sv,$(wildcard dv/checkers/prs_angle_*.sv)) dv/checkers/prs_angle_bind.sv \
    dv/checkers/prs_post_chk.sv dv/checkers/prs_post_bind.sv dv/checkers/prs_post_prop.sv \
    dv/checkers/prs_prop_binds.sv dv/tests/angle/prs_angle_tb.sv

# reduced size of prs_angle for layout, as parameter values of the testbench
ANGLE_REDUCED ?= MAC_LANES=2 MAX_BEAMS=16
ANGLE_REDUCED_BUILD := $(BUILD)/angle_reduced
ANGLE_REDUCED_SIM := $(ANGLE_REDUCED_BUILD)/Vprs_angle_tb

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
ANGLE_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# An illegal size stops the build, because the parameter checks of prs_angle call $fatal and the
# other warnings are not fatal here.
angle_verilate = mkdir -p $(1) && $(VERILATOR) --cc --exe --build -j $(JOBS) -O2 --assert --x-assign unique \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Werror-USERFATAL $(addprefix -G,$(2)) $(COVERAGE_VFLAGS) \
    --top-module prs_angle_tb -Mdir $(1) $(ANGLE_VERILATOR_OPT) $(call vlib_link,plain) \
    -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
    $(ANGLE_RTL) $(ANGLE_DV) $(CURDIR)/dv/tests/angle/angle_main.cpp \
    $(abspath $(PRS_MODEL_LIB)) -o Vprs_angle_tb > $(1)/build.log 2>&1 \
    || (tail -40 $(1)/build.log; exit 1)

ANGLE_DEPS := $(ANGLE_RTL) $(ANGLE_DV) dv/tests/angle/angle_main.cpp $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) \
  $(call vlib,plain)

$(ANGLE_SIM): $(ANGLE_DEPS)
	$(call angle_verilate,$(ANGLE_BUILD),)

# the reduced build is made again when its size changes
.PHONY: angle-reduced-size
$(ANGLE_REDUCED_BUILD)/size: angle-reduced-size
	@mkdir -p $(@D)
	@echo '$(ANGLE_REDUCED)' | cmp -s - $@ || echo '$(ANGLE_REDUCED)' > $@

$(ANGLE_REDUCED_SIM): $(ANGLE_DEPS) $(ANGLE_REDUCED_BUILD)/size $(COVERAGE_MODE) $(COVERAGE_CONFIG) \
  $(COVERAGE_POINTS)
	$(call angle_verilate,$(ANGLE_REDUCED_BUILD),$(ANGLE_REDUCED))

.PHONY: test-angle test-angle-reduced
test-angle: $(ANGLE_SIM)
	timeout 600 $(ANGLE_SIM) +verilator+rand+reset+2 +verilator+seed+$(ANGLE_SEED) +seed=$(ANGLE_SEED)

# the frame list of test-angle with the profiles cut to the beam count, every beam count of the build,
# then the ecc cases
test-angle-reduced: $(ANGLE_REDUCED_SIM)
	timeout 600 $(ANGLE_REDUCED_SIM) +verilator+rand+reset+2 +verilator+seed+$(ANGLE_SEED) +seed=$(ANGLE_SEED) \
	  +beam_sweep +ecc

TEST_TARGETS += test-angle test-angle-reduced
LINT_FILELISTS += rtl/units/angle/prs_angle.f rtl/units/post/prs_post.f

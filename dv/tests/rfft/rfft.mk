RFFT_BUILD := $(BUILD)/rfft
RFFT_SIM := $(RFFT_BUILD)/Vprs_rfft_tb
RFFT_SOURCES := rtl/prim/prs_prim.f rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv rtl/units/rfft/prs_rfft.f \
    $(call filelist,rtl/units/rfft/prs_rfft.f) $(wildcard rtl/prim/*.sv) $(wildcard $(MODEL_DIR)/*.sv) \
    dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv dv/checkers/prs_ecc_hold_chk.sv dv/checkers/prs_ecc_hold_bind.sv \
    dv/checkers/prs_rfft_chk.sv dv/checkers/prs_rfft_line_chk.sv dv/checkers/prs_rfft_bind.sv \
    dv/tests/rfft/prs_rfft_tb.sv dv/tests/rfft/rfft_main.cpp

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
RFFT_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# $(1) build folder, $(2) extra Verilator options
rfft_verilate = mkdir -p $(1) && $(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style $(COVERAGE_VFLAGS) --top-module prs_rfft_tb -Mdir $(1) $(2) \
    $(RFFT_VERILATOR_OPT) $(call vlib_link,plain) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
    -f rtl/prim/prs_prim.f rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv -f rtl/units/rfft/prs_rfft.f \
    $(wildcard $(MODEL_DIR)/*.sv) dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv dv/checkers/prs_ecc_hold_chk.sv dv/checkers/prs_ecc_hold_bind.sv \
    dv/checkers/prs_rfft_chk.sv dv/checkers/prs_rfft_line_chk.sv dv/checkers/prs_rfft_bind.sv dv/tests/rfft/prs_rfft_tb.sv \
    $(CURDIR)/dv/tests/rfft/rfft_main.cpp $(abspath $(PRS_MODEL_LIB)) \
    -o Vprs_rfft_tb

$(RFFT_SIM): $(RFFT_SOURCES) $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) $(call vlib,plain)
	$(call rfft_verilate,$(RFFT_BUILD),)

.PHONY: test-rfft
test-rfft: $(RFFT_SIM)
	$(RFFT_SIM) +verilator+rand+reset+2 +verilator+seed+7 $(RFFT_BUILD)/rfft_tones.txt
	$(PYTHON) dv/tests/rfft/rfft_sqnr.py $(RFFT_BUILD)/rfft_tones.txt

TEST_TARGETS += test-rfft

# the unit at the reduced size of its layout, every profile limited to 128 points
RFFT_REDUCED_LOG2 ?= 7
RFFT_REDUCED_BUILD := $(BUILD)/rfft_reduced_$(RFFT_REDUCED_LOG2)
RFFT_REDUCED_SIM := $(RFFT_REDUCED_BUILD)/Vprs_rfft_tb

$(RFFT_REDUCED_SIM): $(RFFT_SOURCES) $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) $(COVERAGE_MODE) $(COVERAGE_CONFIG) \
  $(COVERAGE_POINTS) $(call vlib,plain)
	$(call rfft_verilate,$(RFFT_REDUCED_BUILD),-GMAX_RANGE_LOG2=$(RFFT_REDUCED_LOG2))

.PHONY: test-rfft-reduced
test-rfft-reduced: $(RFFT_REDUCED_SIM)
	$(RFFT_REDUCED_SIM) +verilator+rand+reset+2 +verilator+seed+7 $(RFFT_REDUCED_BUILD)/rfft_tones.txt
	$(PYTHON) dv/tests/rfft/rfft_sqnr.py $(RFFT_REDUCED_BUILD)/rfft_tones.txt $$((1 << $(RFFT_REDUCED_LOG2)))

TEST_TARGETS += test-rfft-reduced
LINT_FILELISTS += rtl/units/rfft/prs_rfft.f

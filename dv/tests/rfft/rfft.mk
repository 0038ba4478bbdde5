RFFT_BUILD := $(BUILD)/rfft
RFFT_SIM := $(RFFT_BUILD)/Vprs_rfft_tb
RFFT_SOURCES := rtl/prim/prs_prim.f rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv rtl/units/rfft/prs_rfft.f \
    $(shell cat rtl/units/rfft/prs_rfft.f) $(wildcard rtl/prim/*.sv) $(wildcard $(MODEL_DIR)/*.sv) \
    dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv dv/checkers/prs_ecc_hold_chk.sv dv/checkers/prs_ecc_hold_bind.sv \
    dv/checkers/prs_rfft_chk.sv dv/checkers/prs_rfft_line_chk.sv dv/checkers/prs_rfft_bind.sv \
    dv/tests/rfft/prs_rfft_tb.sv dv/tests/rfft/rfft_main.cpp

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
RFFT_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

$(RFFT_SIM): $(RFFT_SOURCES) $(PRS_MODEL_SOURCES) $(PRS_MODEL_HEADERS)
	mkdir -p $(RFFT_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_VFLAGS) --top-module prs_rfft_tb -Mdir $(RFFT_BUILD) \
	    $(RFFT_VERILATOR_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	    -f rtl/prim/prs_prim.f rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv -f rtl/units/rfft/prs_rfft.f \
	    $(wildcard $(MODEL_DIR)/*.sv) dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv dv/checkers/prs_ecc_hold_chk.sv dv/checkers/prs_ecc_hold_bind.sv \
	    dv/checkers/prs_rfft_chk.sv dv/checkers/prs_rfft_line_chk.sv dv/checkers/prs_rfft_bind.sv dv/tests/rfft/prs_rfft_tb.sv \
	    $(CURDIR)/dv/tests/rfft/rfft_main.cpp $(addprefix $(CURDIR)/,$(PRS_MODEL_SOURCES)) \
	    -o Vprs_rfft_tb

.PHONY: test-rfft
test-rfft: $(RFFT_SIM)
	$(RFFT_SIM) +verilator+rand+reset+2 +verilator+seed+7 $(RFFT_BUILD)/rfft_tones.txt
	$(PYTHON) dv/tests/rfft/rfft_sqnr.py $(RFFT_BUILD)/rfft_tones.txt

TEST_TARGETS += test-rfft
LINT_FILELISTS += rtl/units/rfft/prs_rfft.f

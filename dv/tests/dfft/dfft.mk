DFFT_BUILD := $(BUILD)/dfft
DFFT_SEED ?= 1
DFFT_SOURCES = $(call filelist,rtl/prim/prs_prim.f) rtl/prs_pkg.sv rtl/prs_twiddle_pkg.sv \
  $(wildcard $(MODEL_DIR)/*.sv) $(call filelist,rtl/units/dfft/prs_dfft.f) $(call filelist,rtl/units/cfar/prs_cfar.f) \
  dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv dv/checkers/prs_ecc_hold_chk.sv dv/checkers/prs_ecc_hold_bind.sv \
  dv/checkers/prs_dfft_chk.sv dv/checkers/prs_dfft_bind.sv \
  dv/checkers/prs_cfar_chk.sv dv/checkers/prs_cfar_bind.sv dv/checkers/prs_cfar_prop.sv \
  dv/checkers/prs_cfar_fifo_prop.sv dv/checkers/prs_cfar_fifo_frame_chk.sv dv/checkers/prs_prop_binds.sv \
  dv/tests/dfft/prs_dfft_tb.sv

.PHONY: test-dfft test-dfft-abort_next dfft-build dfft-full dfft-same-cycle dfft-band-sweep test-dfft-reduced

# one build folder and extra Verilator arguments
dfft_verilate = mkdir -p $(1) && $(VERILATOR) --cc --exe --build -j $(JOBS) -O2 --assert --x-assign unique \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(2) --top-module prs_dfft_tb -Mdir $(1) -o Vprs_dfft_tb \
  $(VERILATOR_OPT) $(call vlib_link,plain) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
  $(DFFT_SOURCES) $(3) dv/tests/dfft/dfft_main.cpp $(abspath $(PRS_MODEL_LIB)) \
  > $(1)/build.log 2>&1 || (tail -40 $(1)/build.log; exit 1)

$(DFFT_BUILD)/Vprs_dfft_tb: $(DFFT_SOURCES) dv/tests/dfft/dfft_main.cpp $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) \
  $(call vlib,plain)
	$(call dfft_verilate,$(DFFT_BUILD),$(COVERAGE_VFLAGS),$(call coverage_points,cfar))

# the unit at the reduced size of its layout (32-point FFTs at most) on its own case list, without coverage
DFFT_REDUCED_BUILD := $(BUILD)/dfft_reduced

$(DFFT_REDUCED_BUILD)/Vprs_dfft_tb: $(DFFT_SOURCES) dv/tests/dfft/dfft_main.cpp $(PRS_MODEL_LIB) \
  $(PRS_MODEL_HEADERS) $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(call vlib,plain)
	$(call dfft_verilate,$(DFFT_REDUCED_BUILD),$(COVERAGE_VFLAGS) -Werror-USERFATAL -GMAX_DOP_LOG2=5,$(call coverage_points,cfar))

test-dfft-reduced: $(DFFT_REDUCED_BUILD)/Vprs_dfft_tb
	timeout 1200 $(DFFT_REDUCED_BUILD)/Vprs_dfft_tb +verilator+rand+reset+2 +verilator+seed+$(DFFT_SEED) \
	  +seed=$(DFFT_SEED)

# both targets run from one build, so the first to start builds it and the other waits
dfft-build:
	mkdir -p $(BUILD)
	flock $(DFFT_BUILD).lock $(MAKE) --no-print-directory $(DFFT_BUILD)/Vprs_dfft_tb

test-dfft: dfft-build
	timeout 1200 $(DFFT_BUILD)/Vprs_dfft_tb +verilator+rand+reset+2 +verilator+seed+$(DFFT_SEED) +seed=$(DFFT_SEED)

test-dfft-abort_next: dfft-build
	timeout 1200 $(DFFT_BUILD)/Vprs_dfft_tb +verilator+rand+reset+2 +verilator+seed+$(DFFT_SEED) +seed=$(DFFT_SEED) \
	  +only=abort_next

# the whole case list at its original sizes, outside make test
dfft-full: dfft-build
	timeout 3600 $(DFFT_BUILD)/Vprs_dfft_tb +verilator+rand+reset+2 +verilator+seed+$(DFFT_SEED) +seed=$(DFFT_SEED) +full

# the same-cycle report groups alone, and the double-bit band-line injection into all 16 banks
dfft-same-cycle: dfft-build
	timeout 1200 $(DFFT_BUILD)/Vprs_dfft_tb +verilator+rand+reset+2 +verilator+seed+$(DFFT_SEED) +seed=$(DFFT_SEED) \
	  +only=same_cycle

dfft-band-sweep: dfft-build
	timeout 1200 $(DFFT_BUILD)/Vprs_dfft_tb +verilator+rand+reset+2 +verilator+seed+$(DFFT_SEED) +seed=$(DFFT_SEED) \
	  +only=band_sweep

TEST_TARGETS += test-dfft test-dfft-abort_next test-dfft-reduced
LINT_FILELISTS += rtl/units/dfft/prs_dfft.f rtl/units/cfar/prs_cfar.f

CFAR_BUILD := $(BUILD)/cfar
CFAR_SEED ?= 1
CFAR_SOURCES = $(call filelist,rtl/prim/prs_prim.f) rtl/prs_pkg.sv $(wildcard $(MODEL_DIR)/*.sv) \
  $(call filelist,rtl/units/cfar/prs_cfar.f) dv/checkers/prs_ram_chk.sv dv/checkers/prs_prim_binds.sv \
  dv/checkers/prs_cfar_chk.sv dv/checkers/prs_cfar_bind.sv dv/checkers/prs_cfar_prop.sv \
  dv/checkers/prs_cfar_fifo_prop.sv dv/checkers/prs_cfar_fifo_frame_chk.sv dv/checkers/prs_prop_binds.sv

# every delay in the testbench is non-zero at run time
CFAR_VFLAGS := --binary --timing --no-sched-zero-delay --timescale 1ns/1ps --assert --x-assign unique \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_VFLAGS) -j $(JOBS) \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" $(call vlib_link,timing)

.PHONY: test-cfar test-cfar-fifo_frame test-cfar-fifo_frame_reduced test-cfar-fifo_fail

$(CFAR_BUILD)/fifo_frame/Vcfar_fifo_frame_tb: $(CFAR_SOURCES) dv/tests/cfar/cfar_fifo_frame_tb.sv \
  $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(COVERAGE_POINTS) $(call vlib,timing)
	mkdir -p $(@D)
	$(VERILATOR) $(CFAR_VFLAGS) --top-module cfar_fifo_frame_tb -Mdir $(@D) -o Vcfar_fifo_frame_tb \
	  $(CFAR_SOURCES) $(call coverage_points,cfar) dv/tests/cfar/cfar_fifo_frame_tb.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-cfar-fifo_frame: $(CFAR_BUILD)/fifo_frame/Vcfar_fifo_frame_tb
	timeout 300 $< +verilator+rand+reset+2 +verilator+seed+$(CFAR_SEED) $(COVERAGE_PLUSARGS)

# the same test on the reduced size of the layout (32-point Doppler lines), outside make test
$(CFAR_BUILD)/fifo_frame_reduced/Vcfar_fifo_frame_tb: $(CFAR_SOURCES) dv/tests/cfar/cfar_fifo_frame_tb.sv \
  $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(COVERAGE_POINTS) $(call vlib,timing)
	mkdir -p $(@D)
	$(VERILATOR) $(CFAR_VFLAGS) --top-module cfar_fifo_frame_tb -GMAX_DOP_LOG2=5 -Mdir $(@D) -o Vcfar_fifo_frame_tb \
	  $(CFAR_SOURCES) $(call coverage_points,cfar) dv/tests/cfar/cfar_fifo_frame_tb.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-cfar-fifo_frame_reduced: $(CFAR_BUILD)/fifo_frame_reduced/Vcfar_fifo_frame_tb
	timeout 300 $< +verilator+rand+reset+2 +verilator+seed+$(CFAR_SEED) $(COVERAGE_PLUSARGS)

# failed words of every kind in the detection FIFO, with a corrupt kind, tag, half, status or reason
$(CFAR_BUILD)/fifo_fail/Vcfar_fifo_fail_tb: $(CFAR_SOURCES) dv/tests/cfar/cfar_fifo_fail_tb.sv \
  $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(COVERAGE_POINTS) $(call vlib,timing)
	mkdir -p $(@D)
	$(VERILATOR) $(CFAR_VFLAGS) --top-module cfar_fifo_fail_tb -Mdir $(@D) -o Vcfar_fifo_fail_tb \
	  $(CFAR_SOURCES) $(call coverage_points,cfar) dv/tests/cfar/cfar_fifo_fail_tb.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-cfar-fifo_fail: $(CFAR_BUILD)/fifo_fail/Vcfar_fifo_fail_tb
	timeout 300 $< +verilator+rand+reset+2 +verilator+seed+$(CFAR_SEED) $(COVERAGE_PLUSARGS)

test-cfar: test-cfar-fifo_frame test-cfar-fifo_fail

TEST_TARGETS += test-cfar-fifo_frame test-cfar-fifo_fail

SEQ_BUILD := $(BUILD)/seq
SEQ_SEED ?= 1
SEQ_SOURCES := $(call filelist,rtl/prim/prs_prim.f) rtl/prs_pkg.sv \
  $(wildcard $(MODEL_DIR)/*.sv) $(call filelist,rtl/units/seq/prs_seq.f) $(call filelist,rtl/units/safe_regs/prs_safe_regs.f) \
  dv/checkers/prs_ram_chk.sv dv/checkers/prs_async_fifo_chk.sv dv/checkers/prs_prim_binds.sv \
  dv/checkers/prs_seq_chk.sv dv/checkers/prs_seq_bind.sv \
  dv/checkers/prs_safe_regs_chk.sv dv/checkers/prs_safe_regs_bind.sv \
  dv/checkers/prs_async_fifo_prop.sv dv/checkers/prs_seq_frames_prop.sv dv/checkers/prs_seq_commit_prop.sv \
  dv/checkers/prs_prop_binds.sv dv/tests/seq/seq_tb.sv
SEQ_CPP := dv/tests/seq/seq_main.cpp $(wildcard dv/model/prs_model*.cpp)

# the run takes seconds against minutes of build, so the evaluation code is compiled at -O1
SEQ_VERILATOR_OPT := --output-split 4000 --output-split-cfuncs 4000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-seq

# one testbench build per folder, the second argument giving the sizes of the sequencer. A size check
# that fails stops the build, which -Wno-fatal alone would let through as a warning.
define seq_build
	mkdir -p $(dir $(1))
	$(VERILATOR) --cc --exe --build -j $(JOBS) -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style $(COVERAGE_VFLAGS) --top-module seq_tb -Mdir $(dir $(1)) \
	  -o Vseq_tb $(2) $(SEQ_VERILATOR_OPT) $(call vlib_link,plain) \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath include)" \
	  $(SEQ_SOURCES) $(call coverage_points,seq safe_regs) dv/tests/seq/seq_main.cpp $(abspath $(PRS_MODEL_LIB)) \
	  > $(dir $(1))build.log 2>&1 \
	  || (tail -40 $(dir $(1))build.log; exit 1)
endef

$(SEQ_BUILD)/Vseq_tb: $(SEQ_SOURCES) $(SEQ_CPP) $(PRS_MODEL_LIB) dv/model/prs_model.h include/prs_regs.h \
  $(call vlib,plain)
	$(call seq_build,$@)

test-seq: $(SEQ_BUILD)/Vseq_tb
	timeout 300 $(SEQ_BUILD)/Vseq_tb +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) +seed=$(SEQ_SEED)

TEST_TARGETS += test-seq

# The commit check of a sequencer built at reduced sizes. MAX_DETS is reduced here too, although the block's
# reduced build keeps 1,024, so that its limit is exercised.
SEQ_REDUCED_BUILD := $(BUILD)/seq_reduced
SEQ_REDUCED_SIZES ?= -GMAX_RANGE_LOG2=7 -GMAX_DOP_LOG2=5 -GMAX_BEAMS=16 -GMAX_DETS=64

.PHONY: test-seq-reduced

$(SEQ_REDUCED_BUILD)/Vseq_tb: $(SEQ_SOURCES) $(SEQ_CPP) $(PRS_MODEL_LIB) dv/model/prs_model.h include/prs_regs.h \
  $(call vlib,plain)
	$(call seq_build,$@,$(SEQ_REDUCED_SIZES))

$(SEQ_REDUCED_BUILD)/Vseq_tb: $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(COVERAGE_POINTS)

test-seq-reduced: $(SEQ_REDUCED_BUILD)/Vseq_tb
	timeout 300 $(SEQ_REDUCED_BUILD)/Vseq_tb +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) +seed=$(SEQ_SEED) \
	  +sizes_only

TEST_TARGETS += test-seq-reduced
LINT_FILELISTS += rtl/units/seq/prs_seq.f rtl/units/safe_regs/prs_safe_regs.f

# every CFAR mode against the reference model, on prs_cfar at the reduced size of its layout
CFAR_MODES_REDUCED_BUILD := $(CFAR_BUILD)/modes_reduced
CFAR_MODES_SOURCES = $(CFAR_SOURCES) dv/tests/cfar/cfar_modes_tb.sv
CFAR_MODES_CPP = $(CURDIR)/dv/tests/cfar/cfar_modes_model.cpp $(abspath $(PRS_MODEL_LIB))

# name and value pairs of syn/reduced.mk as parameter overrides
cfar_modes_gflags = $(if $(1),-G$(word 1,$(1))=$(word 2,$(1)) $(call cfar_modes_gflags,$(wordlist 3,$(words $(1)),$(1))))

.PHONY: test-cfar-modes_reduced

$(CFAR_MODES_REDUCED_BUILD)/Vcfar_modes_tb: $(CFAR_MODES_SOURCES) dv/tests/cfar/cfar_modes_model.cpp \
  syn/reduced.mk $(PRS_MODEL_LIB) $(PRS_MODEL_HEADERS) $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(COVERAGE_POINTS) \
  $(call vlib,timing)
	mkdir -p $(@D)
	$(VERILATOR) $(CFAR_VFLAGS) --top-module cfar_modes_tb \
	  $(call cfar_modes_gflags,$(REDUCED_PARAMS_prs_cfar)) \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/include" -Mdir $(@D) -o Vcfar_modes_tb \
	  $(CFAR_MODES_SOURCES) $(call coverage_points,cfar) $(CFAR_MODES_CPP) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-cfar-modes_reduced: $(CFAR_MODES_REDUCED_BUILD)/Vcfar_modes_tb
	timeout 300 $< +verilator+rand+reset+2 +verilator+seed+$(CFAR_SEED) +seed=$(CFAR_SEED) $(COVERAGE_PLUSARGS)

TEST_TARGETS += test-cfar-modes_reduced

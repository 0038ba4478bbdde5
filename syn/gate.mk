IVERILOG ?= iverilog
VVP ?= vvp
GATE_WORK ?= $(BUILD)/gate
# the whole-block netlist of make synth-prs_top by default; any netlist and top can be named
GATE_TOP ?= prs_top
GATE_NETLIST ?= $(SYNTH_RESULTS)/$(GATE_TOP)/base/1_2_yosys.v
GATE_DIR = $(GATE_WORK)/$(GATE_TOP)
# input and output name patterns, the script's own when empty
GATE_X_INPUTS ?=
GATE_CONTROL ?=
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gate-xreset

# the netlist from unknown state in Icarus, each reset alone, every control output known
gate-xreset: synth-flow-home
	@test -f "$(GATE_NETLIST)" || { echo "gate-xreset: netlist $(GATE_NETLIST) missing"; exit 1; }
	@test -n "$(strip $(GATE_CELLS))" || { echo "gate-xreset: no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }
	mkdir -p $(GATE_DIR)
	$(PYTHON) syn/gate_harness.py $(GATE_NETLIST) $(GATE_TOP) $(GATE_DIR)/harness.v \
	  $(if $(GATE_X_INPUTS),--x-inputs '$(GATE_X_INPUTS)') $(if $(GATE_CONTROL),--control '$(GATE_CONTROL)')
	$(IVERILOG) -g2012 -o $(GATE_DIR)/xreset.vvp -s prs_gate_xreset_tb dv/gate/prs_gate_xreset_tb.sv \
	  $(GATE_DIR)/harness.v $(GATE_NETLIST) $(GATE_CELLS) $(wildcard $(MODEL_DIR)/*.sv) \
	  > $(GATE_DIR)/compile.log 2>&1 || { tail -20 $(GATE_DIR)/compile.log; exit 1; }
	$(VVP) -n $(GATE_DIR)/xreset.vvp > $(GATE_DIR)/xreset.log 2>&1; status=$$?; \
	  grep '^xreset:' $(GATE_DIR)/xreset.log; \
	  [ $$status -eq 0 ] && grep -qx 'xreset: passed' $(GATE_DIR)/xreset.log

# Gate models for Verilator. Yosys reads the ASAP7 Liberty files, so that every cell becomes a
# module of its function, and writes the flattened netlist as generic gates. The memory macros
# stay instances of the models in dv/models. A wrapper with the RTL header of the unit takes
# the place of its RTL in prs_top and in the unit testbenches.
GATE_MODEL_UNITS = prs_seq prs_post prs_axi prs_safe_regs prs_ingress prs_cube_wr
GATE_MODEL_WORK ?= $(BUILD)/gate-model
gate_model_netlist = $(or $(GATE_NETLIST_$(1)),$(SYNTH_RESULTS)/$(1)/base/1_2_yosys.v)
gate_model_source = rtl/units/$(patsubst prs_%,%,$(1))/$(1).sv
gate_model_files = $(foreach unit,$(1),$(GATE_MODEL_WORK)/$(unit)/$(unit).sv $(GATE_MODEL_WORK)/$(unit)/$(unit)_gate.v)
GATE_MODEL_FLOW_PRINT = $(SYNTH_FLOW) PRS_UNIT=$* print-$(1) | sed -n 's/^$(1): //p'

.PHONY: gate-model gate-models gate-model-force $(addprefix gate-model-,$(GATE_MODEL_UNITS))

# one unit, GATE_TOP, from GATE_NETLIST
gate-model:
	@test -n "$(filter $(GATE_TOP),$(GATE_MODEL_UNITS))" \
	  || { echo "gate-model: GATE_TOP must be one of $(GATE_MODEL_UNITS)"; exit 1; }
	$(MAKE) --no-print-directory gate-model-$(GATE_TOP) GATE_NETLIST_$(GATE_TOP)=$(GATE_NETLIST)

gate-models: $(addprefix gate-model-,$(GATE_MODEL_UNITS))

$(addprefix gate-model-,$(GATE_MODEL_UNITS)): gate-model-%: $(GATE_MODEL_WORK)/%/stamp
	@sed -n 's/^ *\([0-9]*\) *cells$$/gate-model: $* has \1 generic cells/p' $(GATE_MODEL_WORK)/$*/stat.txt | head -1

# a model is written again when the netlist named for it, or its date, changes
$(GATE_MODEL_WORK)/%/source: gate-model-force | synth-flow-home
	@mkdir -p $(dir $@)
	@test -f "$(call gate_model_netlist,$*)" \
	  || { echo "gate-model: netlist $(call gate_model_netlist,$*) missing, see make synth-$*"; exit 1; }
	@echo "$(call gate_model_netlist,$*) $$(stat -c %Y $(call gate_model_netlist,$*))" | cmp -s - $@ \
	  || echo "$(call gate_model_netlist,$*) $$(stat -c %Y $(call gate_model_netlist,$*))" > $@

.PRECIOUS: $(GATE_MODEL_WORK)/%/source
$(foreach unit,$(GATE_MODEL_UNITS),$(eval $(GATE_MODEL_WORK)/$(unit)/stamp: $(call gate_model_source,$(unit))))

$(GATE_MODEL_WORK)/%/stamp: $(GATE_MODEL_WORK)/%/source dv/gate/gate_model.tcl dv/gate/gate_wrapper.py
	rm -f $@
	UNIT=$* NETLIST=$(call gate_model_netlist,$*) OUTPUT=$(dir $@)$*_gate.v STAT=$(dir $@)stat.txt \
	  CELL_LIBS="$$($(call GATE_MODEL_FLOW_PRINT,WC_NLDM_LIB_FILES))" \
	  MACRO_LIBS="$$($(call GATE_MODEL_FLOW_PRINT,ADDITIONAL_LIBS))" \
	  TMPDIR=/tmp $(YOSYS) -q -l $(dir $@)yosys.log -c dv/gate/gate_model.tcl > /dev/null \
	  || { grep -E 'ERROR|Assertion' $(dir $@)yosys.log | head -20; exit 1; }
	$(PYTHON) dv/gate/gate_wrapper.py $(call gate_model_source,$*) $* $(dir $@)$*_gate.v $*_gate $(dir $@)$*.sv
	touch $@

# Unit testbenches on gate models, run as test-seq and test-axi run, without coverage and outside
# make test. The binds that reach inside a gate model are left out and printed.
gate_unit_files = $(foreach unit,$(1),$(shell cat rtl/units/$(patsubst prs_%,%,$(unit))/$(unit).f))
gate_unit_stamps = $(foreach unit,$(1),$(GATE_MODEL_WORK)/$(unit)/stamp)

# $(1) build folder, $(2) gate units, $(3) sources of the RTL testbench, $(4) testbench top, $(5) C++ flags
define gate_unit_build
	rm -rf $(1) && mkdir -p $(1)
	$(PYTHON) dv/gate/gate_binds.py $(1)/binds $(addprefix --unit ,$(2)) $(filter %_bind.sv %_binds.sv,$(3)) \
	  | tee $(1)/binds.txt
	/usr/bin/time -f 'build: %U s user, %S s system, %M KB peak' -o $(1)/build_time.txt \
	  $(VERILATOR) --cc --exe --build -j $(JOBS) -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style --top-module $(4) -Mdir $(1) -o V$(4) \
	  --output-split 4000 --output-split-cfuncs 4000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  -CFLAGS "$(5)" $(filter-out $(call gate_unit_files,$(2)) %_bind.sv %_binds.sv,$(3)) \
	  $(call gate_model_files,$(2)) $(addprefix $(1)/binds/,$(notdir $(filter %_bind.sv %_binds.sv,$(3)))) \
	  > $(1)/build.log 2>&1 || (grep -E '%Error|error:' $(1)/build.log | head -40; exit 1)
	cat $(1)/build_time.txt
endef

SEQ_GATE_UNITS ?= prs_seq prs_safe_regs
SEQ_GATE_BUILD := $(BUILD)/seq_gate
ANGLE_GATE_BUILD := $(BUILD)/angle_gate
DFE_GATE_BUILD := $(BUILD)/dfe_gate
GATE_MODEL_CFLAGS = -std=c++17 -I$(abspath dv/model) -I$(abspath include)
AXI_GATE_BUILD := $(BUILD)/axi_gate

.PHONY: test-seq-gate test-axi-gate test-angle-gate test-dfe-gate

$(SEQ_GATE_BUILD)/Vseq_tb: $(SEQ_SOURCES) $(SEQ_CPP) dv/model/prs_model.h include/prs_regs.h \
  $(call gate_unit_stamps,$(SEQ_GATE_UNITS)) dv/gate/gate_binds.py
	$(call gate_unit_build,$(SEQ_GATE_BUILD),$(SEQ_GATE_UNITS),$(SEQ_SOURCES) $(SEQ_CPP),seq_tb,$(GATE_MODEL_CFLAGS))

test-seq-gate:
	$(MAKE) --no-print-directory $(addprefix gate-model-,$(SEQ_GATE_UNITS))
	$(MAKE) --no-print-directory $(SEQ_GATE_BUILD)/Vseq_tb
	@echo "seq-gate: gate models $(SEQ_GATE_UNITS)"
	timeout 3600 $(SEQ_GATE_BUILD)/Vseq_tb +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) +seed=$(SEQ_SEED)

$(AXI_GATE_BUILD)/Vprs_axi_tb: $(AXI_SOURCES) dv/tests/axi/axi_main.cpp $(call gate_unit_stamps,prs_axi) \
  dv/gate/gate_binds.py
	$(call gate_unit_build,$(AXI_GATE_BUILD),prs_axi,$(AXI_SOURCES) dv/tests/axi/axi_main.cpp,prs_axi_tb,-std=c++17)

test-axi-gate:
	$(MAKE) --no-print-directory gate-model-prs_axi
	$(MAKE) --no-print-directory $(AXI_GATE_BUILD)/Vprs_axi_tb
	@echo "axi-gate: gate model prs_axi"
	timeout 3600 $(AXI_GATE_BUILD)/Vprs_axi_tb +verilator+rand+reset+2 +verilator+seed+$(AXI_SEED) +seed=$(AXI_SEED)

# prs_post inside the prs_angle testbench, and prs_ingress inside the prs_dfe testbench
$(ANGLE_GATE_BUILD)/Vprs_angle_tb: $(ANGLE_DEPS) $(call gate_unit_stamps,prs_post) dv/gate/gate_binds.py
	$(call gate_unit_build,$(ANGLE_GATE_BUILD),prs_post,$(ANGLE_RTL) $(ANGLE_DV) dv/tests/angle/angle_main.cpp \
	  $(PRS_MODEL_SOURCES),prs_angle_tb,$(GATE_MODEL_CFLAGS))

test-angle-gate:
	$(MAKE) --no-print-directory gate-model-prs_post
	$(MAKE) --no-print-directory $(ANGLE_GATE_BUILD)/Vprs_angle_tb
	@echo "angle-gate: gate model prs_post"
	timeout 3600 $(ANGLE_GATE_BUILD)/Vprs_angle_tb +verilator+rand+reset+2 +verilator+seed+$(ANGLE_SEED) +seed=$(ANGLE_SEED)

$(DFE_GATE_BUILD)/Vprs_dfe_tb: $(DFE_SOURCES) $(call gate_unit_stamps,prs_ingress) dv/gate/gate_binds.py
	$(call gate_unit_build,$(DFE_GATE_BUILD),prs_ingress,rtl/prs_pkg.sv $(shell cat $(DFE_FILELISTS)) \
	  $(DFE_CHECKERS) dv/tests/dfe/prs_dfe_tb.sv dv/tests/dfe/dfe_main.cpp $(DFE_MODEL),prs_dfe_tb,$(GATE_MODEL_CFLAGS))

test-dfe-gate:
	$(MAKE) --no-print-directory gate-model-prs_ingress
	$(MAKE) --no-print-directory $(DFE_GATE_BUILD)/Vprs_dfe_tb
	@echo "dfe-gate: gate model prs_ingress"
	timeout 3600 $(DFE_GATE_BUILD)/Vprs_dfe_tb +verilator+rand+reset+2 +verilator+seed+11

# prs_top with the control units as gate models (make gate-models) and the large units as RTL, at product size.
# It runs outside make test and CI, because it needs the flow's Liberty files and a synthesis of each unit.
# TOP_GATE_UNITS can name fewer units, to find which gate model a failure follows.
TOP_GATE_UNITS ?= prs_seq prs_post prs_axi prs_safe_regs prs_ingress prs_cube_wr
TOP_GATE_CASES ?= apb capture_128 drain meet_commit_abort abort_capture meet_regs
TOP_GATE_DIR := $(BUILD)/top_gate
TOP_GATE_OBJ := $(TOP_GATE_DIR)/obj
TOP_GATE_STAMP := $(TOP_GATE_DIR)/stamp
TOP_GATE_BIN := $(TOP_GATE_DIR)/prs_top_tests
GATE_MODEL_WORK ?= $(BUILD)/gate-model
TOP_GATE_MODELS = $(foreach unit,$(TOP_GATE_UNITS),$(GATE_MODEL_WORK)/$(unit)/stamp)
TOP_GATE_MODEL_FILES = $(foreach unit,$(TOP_GATE_UNITS),$(GATE_MODEL_WORK)/$(unit)/$(unit).sv \
  $(GATE_MODEL_WORK)/$(unit)/$(unit)_gate.v)
TOP_GATE_BINDS := $(filter %_bind.sv %_binds.sv,$(VTOP_CHECKERS))
TOP_GATE_CHECKERS = $(filter-out %_bind.sv %_binds.sv,$(VTOP_CHECKERS)) \
  $(addprefix $(TOP_GATE_DIR)/binds/,$(notdir $(TOP_GATE_BINDS)))
TOP_GATE_OBJS = $(patsubst %.cpp,$(TOP_GATE_DIR)/o/%.o,$(TOP_CPP))
TOP_GATE_INCLUDE = $(subst $(abspath $(VTOP_OBJ)),$(abspath $(TOP_GATE_OBJ)),$(VTOP_CXXFLAGS))
TOP_GATE_CXXFLAGS = $(subst -DVM_COVERAGE=$(COVERAGE),-DVM_COVERAGE=0,$(TOP_GATE_INCLUDE)) \
  $(if $(filter prs_ingress,$(TOP_GATE_UNITS)),-DPRS_GATE_INGRESS)

# the unit list is part of the build, so another list rebuilds the model
.PHONY: top-gate-units
$(TOP_GATE_DIR)/units: top-gate-units
	@mkdir -p $(TOP_GATE_DIR)
	@echo $(sort $(TOP_GATE_UNITS)) | cmp -s - $@ || echo $(sort $(TOP_GATE_UNITS)) > $@

# The units' own file lists are dropped from that of prs_top, and binds that reach inside a gate model are left
# out, each one printed. Verilator memory and build CPU time are kept in build_time.txt.
$(TOP_GATE_STAMP): $(VTOP_SOURCES) $(TOP_GATE_MODELS) $(TOP_GATE_DIR)/units dv/gate/gate_binds.py
	mkdir -p $(TOP_GATE_DIR)
	rm -rf $(TOP_GATE_OBJ) $(TOP_GATE_DIR)/binds
	grep -v $(foreach unit,$(TOP_GATE_UNITS),-e '^-f rtl/units/$(patsubst prs_%,%,$(unit))/$(unit)\.f$$') \
	  $(TOP_FILELIST) > $(TOP_GATE_DIR)/prs_top.f
	$(PYTHON) dv/gate/gate_binds.py $(TOP_GATE_DIR)/binds $(addprefix --unit ,$(TOP_GATE_UNITS)) $(TOP_GATE_BINDS) \
	  | tee $(TOP_GATE_DIR)/binds.txt
	/usr/bin/time -f 'verilator: %U s user, %S s system, %M KB peak' -o $(TOP_GATE_DIR)/build_time.txt \
	  $(VERILATOR) --cc --assert --x-assign unique --x-initial unique -Wno-fatal -Werror-USERFATAL -Wno-lint \
	  -Wno-style --top-module prs_top $(VTOP_SPLIT) -Mdir $(TOP_GATE_OBJ) \
	  -f $(TOP_GATE_DIR)/prs_top.f $(TOP_GATE_MODEL_FILES) $(wildcard $(MODEL_DIR)/*.sv) $(TOP_GATE_CHECKERS) \
	  > $(TOP_GATE_DIR)/verilate.log 2>&1 || (grep -E '%Error' $(TOP_GATE_DIR)/verilate.log | head -40; exit 1)
	/usr/bin/time -f 'c++: %U s user, %S s system, %M KB peak per process' -a -o $(TOP_GATE_DIR)/build_time.txt \
	  $(MAKE) --no-print-directory -C $(TOP_GATE_OBJ) -f Vprs_top.mk -j $(JOBS) $(VTOP_OPT) \
	  Vprs_top__ALL.a libverilated.a > $(TOP_GATE_DIR)/compile.log 2>&1 \
	  || (grep -E 'error' $(TOP_GATE_DIR)/compile.log | head -40; exit 1)
	cat $(TOP_GATE_DIR)/build_time.txt
	touch $@

$(TOP_GATE_DIR)/o/dv/tests/top/%.o: TOP_CASE_OPT := -O1

$(TOP_GATE_DIR)/o/%.o: %.cpp $(TOP_HEADERS) $(TOP_GATE_STAMP)
	mkdir -p $(dir $@)
	$(CXX) $(TOP_GATE_CXXFLAGS) $(TOP_CASE_OPT) $(TOP_INCLUDES) -c -o $@ $<

$(TOP_GATE_BIN): $(TOP_GATE_OBJS) $(TOP_GATE_STAMP)
	$(CXX) -o $@ $(TOP_GATE_OBJS) $(TOP_GATE_OBJ)/Vprs_top__ALL.a $(TOP_GATE_OBJ)/libverilated.a $(VTOP_LDLIBS)

.PHONY: build-top-gate test-top-gate

build-top-gate:
	$(MAKE) --no-print-directory $(addprefix gate-model-,$(TOP_GATE_UNITS))
	mkdir -p $(TOP_GATE_DIR)
	flock $(TOP_GATE_DIR).lock $(MAKE) --no-print-directory $(TOP_GATE_BIN)

# every case runs, and the target fails if any of them fails
test-top-gate: build-top-gate
	@echo "top-gate: gate models $(TOP_GATE_UNITS), RTL for the other units"
	@status=0; for name in $(TOP_GATE_CASES); do \
	  /usr/bin/time -f "$$name: %U s user" -o $(TOP_GATE_DIR)/$$name.time \
	    timeout 3600 $(TOP_GATE_BIN) --case $$name --seed $(TOP_SEED) > $(TOP_GATE_DIR)/$$name.log 2>&1; \
	  result=$$?; tail -3 $(TOP_GATE_DIR)/$$name.log; cat $(TOP_GATE_DIR)/$$name.time; \
	  echo "top-gate: $$name exit $$result"; [ $$result = 0 ] || status=1; \
	done; exit $$status

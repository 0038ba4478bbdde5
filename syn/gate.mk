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

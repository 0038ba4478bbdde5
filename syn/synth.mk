SYNTH_WORK ?= $(BUILD)/synth
SYNTH_CORES ?= 3
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYNTH_WORK)) NUM_CORES=$(SYNTH_CORES)

.PHONY: synth

# full-size synthesis and timing of the netlist at the slow corner
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	mkdir -p $(SYNTH_WORK)
	rm -f $(SYNTH_WORK)/reports/asap7/prs_top/base/synth_timing.rpt
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) OPENROAD_HIERARCHICAL=0 run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=synth_timing > /dev/null
	$(PYTHON) syn/synth_summary.py $(SYNTH_WORK)/reports/asap7/prs_top/base \
	  $(SYNTH_WORK)/results/asap7/prs_top/base

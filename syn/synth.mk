SYNTH_WORK ?= $(BUILD)/synth
SYNTH_CORES ?= 3
SYNTH_UNITS = prs_ingress prs_dfe prs_rfft prs_cube_wr prs_dfft prs_cfar prs_angle prs_post prs_axi \
  prs_seq prs_safe_regs
SYNTH_RUNS ?= $(SYNTH_UNITS)
# the flow runs serially, because its two-target synthesis rule would run twice at once under -j
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) -j 1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYNTH_WORK)) NUM_CORES=1
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7

.PHONY: synth synth-flow-home $(addprefix synth-,$(SYNTH_UNITS) prs_top)

# every unit alone as top, side by side, then one summary. The whole block (synth-prs_top) is
# kept for larger machines, because its timing run (4.7 million cells) was killed on 24 GB.
synth: synth-flow-home
	$(MAKE) --no-print-directory -j $(SYNTH_CORES) $(addprefix synth-,$(SYNTH_RUNS))
	$(PYTHON) syn/synth_summary.py $(foreach run,$(SYNTH_RUNS),$(SYNTH_REPORTS)/$(run)/base \
	  $(SYNTH_RESULTS)/$(run)/base)

synth-flow-home:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }

# synthesis and slow-corner timing of one design, the whole block being synth-prs_top
$(addprefix synth-,$(SYNTH_UNITS) prs_top): synth-%: synth-flow-home
	mkdir -p $(SYNTH_WORK)/logs
	rm -f $(SYNTH_REPORTS)/$*/base/synth_timing.rpt
	$(SYNTH_FLOW) PRS_UNIT=$* synth > $(SYNTH_WORK)/logs/$*.log 2>&1 \
	  || { tail -20 $(SYNTH_WORK)/logs/$*.log; exit 1; }
	$(SYNTH_FLOW) PRS_UNIT=$* OPENROAD_HIERARCHICAL=0 run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) \
	  RUN_LOG_NAME_STEM=synth_timing >> $(SYNTH_WORK)/logs/$*.log 2>&1 \
	  || { tail -20 $(SYNTH_WORK)/logs/$*.log; exit 1; }
	@echo "synth: $* done"

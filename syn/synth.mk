SYNTH_WORK ?= $(BUILD)/synth
SYNTH_CORES ?= 3
SYNTH_UNITS = prs_ingress prs_dfe prs_rfft prs_cube_wr prs_dfft prs_cfar prs_angle prs_post prs_axi \
  prs_seq prs_safe_regs
SYNTH_RUNS ?= $(SYNTH_UNITS)
# the units of over 300,000 cells, whose runs take 3 to 7 GB each, longest first
SYNTH_LARGE = prs_angle prs_dfft prs_cfar prs_rfft prs_dfe
SYNTH_LARGE_JOBS ?= 2
# the flow runs serially, because its two-target synthesis rule would run twice at once under -j
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) -j 1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYNTH_WORK)) NUM_CORES=1
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7
STA ?= sta

# designs timed by OpenSTA alone on the netlist, because the flow's timing step needs more
# memory than the machine has for them
SYNTH_LEAN ?= prs_top prs_dfft prs_cfar prs_angle
# address-space cap in GB on each step, so that a run which outgrows the machine is the one stopped
SYNTH_MEMORY ?= 16
SYNTH_LIMIT = prlimit --as=$$(($(SYNTH_MEMORY) * 1024 * 1024 * 1024)) env

.PHONY: synth synth-flow-home $(addprefix synth-,$(SYNTH_UNITS) prs_top)

# prs_rfft is synthesized in parts (synth-prs_rfft-parts), because Yosys outgrows the machine on
# the whole unit
synth_target = $(if $(filter prs_rfft,$(1)),synth-prs_rfft-parts,synth-$(1))
synth_reports = $(if $(filter prs_rfft,$(1)),$(RFFT_REPORTS) $(RFFT_RESULTS)/parts,$(SYNTH_REPORTS)/$(1)/base \
  $(SYNTH_RESULTS)/$(1)/base)

# every unit alone as top, the large ones first and two at a time, then the paths between units on
# the units' netlists (synth-prs_top-stitched) and one summary, which fails on negative slack. A
# whole-block synthesis (synth-prs_top) is left out, because it needs more memory than 24 GB.
synth: synth-flow-home
	$(MAKE) --no-print-directory -j $(SYNTH_LARGE_JOBS) \
	  $(foreach unit,$(filter $(SYNTH_RUNS),$(SYNTH_LARGE)),$(call synth_target,$(unit)))
	$(MAKE) --no-print-directory -j $(SYNTH_CORES) \
	  $(foreach unit,$(filter-out $(SYNTH_LARGE),$(SYNTH_RUNS)),$(call synth_target,$(unit)))
	$(if $(filter-out $(SYNTH_RUNS),$(SYNTH_UNITS)),,$(MAKE) --no-print-directory synth-prs_top-stitched)
	$(PYTHON) syn/synth_summary.py $(foreach run,$(SYNTH_RUNS),$(call synth_reports,$(run))) \
	  $(if $(filter-out $(SYNTH_RUNS),$(SYNTH_UNITS)),,--stitched $(STITCH_WORK)/synth_timing.rpt)

synth-flow-home:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }

# synthesis and slow-corner timing of one design, the whole block being synth-prs_top
$(addprefix synth-,$(SYNTH_UNITS) prs_top): synth-%: synth-flow-home
	mkdir -p $(SYNTH_WORK)/logs
	rm -f $(SYNTH_REPORTS)/$*/base/synth_timing.rpt
	$(SYNTH_LIMIT) $(SYNTH_FLOW) PRS_UNIT=$* \
	  $(if $(filter $*,$(SYNTH_LEAN)),$(abspath $(SYNTH_RESULTS))/$*/base/1_2_yosys.v,synth) \
	  > $(SYNTH_WORK)/logs/$*.log 2>&1 || { tail -20 $(SYNTH_WORK)/logs/$*.log; exit 1; }
	$(if $(filter $*,$(SYNTH_LEAN)),$(SYNTH_LEAN_TIMING),$(SYNTH_FLOW_TIMING)) >> $(SYNTH_WORK)/logs/$*.log 2>&1 \
	  || { tail -20 $(SYNTH_WORK)/logs/$*.log; exit 1; }
	@echo "synth: $* done"

SYNTH_FLOW_TIMING = $(SYNTH_LIMIT) $(SYNTH_FLOW) PRS_UNIT=$* OPENROAD_HIERARCHICAL=0 run \
  RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=synth_timing
SYNTH_LEAN_TIMING = $(SYNTH_LIMIT) DESIGN_NAME=$* SDC_FILE=$(abspath syn/constraints.sdc) \
  CROSSINGS=$(if $(filter prs_top,$*),1,0) \
  NETLIST=$(SYNTH_RESULTS)/$*/base/1_2_yosys.v REPORTS_DIR=$(SYNTH_REPORTS)/$*/base \
  LIB_FILES="$$($(SYNTH_FLOW) PRS_UNIT=$* print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
  $(if $(filter $*,$(SYNTH_BUFFERED)),$(SYNTH_BUFFERED_TOOL),$(STA)) -no_init -no_splash -exit \
  syn/sta_block.tcl

# lean designs whose high-fanout nets are buffered by OpenROAD's repair_design before timing
SYNTH_BUFFERED ?= prs_dfft prs_cfar prs_angle
OPENROAD ?= openroad
SYNTH_BUFFERED_TOOL = BUFFERED=1 LEF_FILES="$$(for name in TECH_LEF SC_LEF ADDITIONAL_LEFS; do \
  $(SYNTH_FLOW) PRS_UNIT=$(or $*,prs_top) print-$$name | sed -n "s/^$$name: //p"; done)" $(OPENROAD) -threads 1

# prs_rfft in parts, because Yosys outgrows the machine in technology mapping on the whole unit.
# One range pipeline (prs_rfft_sdf, the same module in all four lanes) is synthesized alone, the
# rest of the unit with the pipelines as black boxes, and the two netlists are joined into one
# hierarchical netlist of the unit, which is timed like a buffered lean unit.
RFFT_RESULTS = $(SYNTH_RESULTS)/prs_rfft
RFFT_NETLIST = $(RFFT_RESULTS)/parts/1_2_yosys.v
RFFT_REPORTS = $(SYNTH_REPORTS)/prs_rfft/parts

.PHONY: synth-prs_rfft-parts

synth-prs_rfft-parts: synth-flow-home
	mkdir -p $(SYNTH_WORK)/logs $(RFFT_RESULTS)/parts $(RFFT_REPORTS)
	rm -f $(RFFT_REPORTS)/synth_timing.rpt
	$(SYNTH_LIMIT) $(SYNTH_FLOW) PRS_UNIT=prs_rfft DESIGN_NAME=prs_rfft_sdf FLOW_VARIANT=sdf \
	  $(abspath $(RFFT_RESULTS))/sdf/1_2_yosys.v > $(SYNTH_WORK)/logs/prs_rfft-sdf.log 2>&1 \
	  || { tail -20 $(SYNTH_WORK)/logs/prs_rfft-sdf.log; exit 1; }
	$(SYNTH_LIMIT) $(SYNTH_FLOW) PRS_UNIT=prs_rfft FLOW_VARIANT=shell SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES=prs_rfft_sdf $(abspath $(RFFT_RESULTS))/shell/1_2_yosys.v \
	  > $(SYNTH_WORK)/logs/prs_rfft-shell.log 2>&1 || { tail -20 $(SYNTH_WORK)/logs/prs_rfft-shell.log; exit 1; }
	perl -0pe 's/ #\(\n(?:    \..*\n)*  \) / /g' $(RFFT_RESULTS)/shell/1_2_yosys.v \
	  | cat - $(RFFT_RESULTS)/sdf/1_2_yosys.v > $(RFFT_NETLIST)
	cat $(SYNTH_REPORTS)/prs_rfft/shell/synth_stat.txt $(SYNTH_REPORTS)/prs_rfft/sdf/synth_stat.txt \
	  > $(RFFT_REPORTS)/synth_stat.txt
	$(PYTHON) syn/synth_join.py $(RFFT_RESULTS)/shell/mem.json $(RFFT_RESULTS)/sdf/mem.json \
	  $(RFFT_RESULTS)/parts/mem.json
	$(SYNTH_LIMIT) DESIGN_NAME=prs_rfft SDC_FILE=$(abspath syn/constraints.sdc) CROSSINGS=1 \
	  NETLIST=$(RFFT_NETLIST) REPORTS_DIR=$(RFFT_REPORTS) LIB_FILES="$(STITCH_LIBS)" \
	  $(SYNTH_BUFFERED_TOOL) -no_init -no_splash -exit syn/sta_block.tcl \
	  > $(SYNTH_WORK)/logs/prs_rfft-parts.log 2>&1 || { tail -20 $(SYNTH_WORK)/logs/prs_rfft-parts.log; exit 1; }
	sed -n '/^section units/,$$p' $(RFFT_REPORTS)/synth_timing.rpt

# flop memories, register arrays and macros per unit, written to doc/storage.rst
.PHONY: storage
storage:
	mkdir -p $(BUILD)/storage
	$(SYNTH_LIMIT) TMPDIR=/tmp STORAGE_JSON=$(BUILD)/storage/storage.json \
	  $(YOSYS) -q -l $(BUILD)/storage/yosys.log -c syn/storage.tcl
	$(PYTHON) syn/storage_list.py $(BUILD)/storage/storage.json doc/storage.rst

# whole-block timing of the paths between units, from each unit's own netlist (another build's
# with STITCH_NETLIST_<unit>) around the glue of prs_top synthesized with the units as black boxes.
# The parameters that the black-box instances carry are dropped, because OpenSTA does not read them.
# A unit left out of STITCH_UNITS is removed from the glue, and no path through it is timed.
STITCH_WORK = $(SYNTH_WORK)/stitch
STITCH_UNITS ?= $(SYNTH_UNITS)
STITCH_CUT ?= 1
STITCH_BUFFERED ?= 1
STITCH_LEFT_OUT = $(filter-out $(STITCH_UNITS),$(SYNTH_UNITS))
STITCH_UNIT_NETLISTS = $(foreach unit,$(STITCH_UNITS),$(STITCH_WORK)/$(unit).v)
STITCH_LIBS = $$($(SYNTH_FLOW) PRS_UNIT=prs_top print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

# prs_rfft comes from synth-prs_rfft-parts, which must have run, unless another netlist is named
STITCH_NETLIST_prs_rfft ?= $(RFFT_NETLIST)
STITCH_NETLIST = $(or $(STITCH_NETLIST_$(1)),$(SYNTH_RESULTS)/$(1)/base/1_2_yosys.v)

.PHONY: synth-prs_top-stitched stitch-glue stitch-force

synth-prs_top-stitched: $(STITCH_UNIT_NETLISTS) stitch-glue
	perl -0pe 's/ #\(\n(?:    \..*\n)*  \) / /g; $(foreach unit,$(STITCH_LEFT_OUT),s/(  \(\*[^\n]*\n)*  $(unit) [^\n]*\n.*?\n  \);\n//s;)' \
	  $(SYNTH_RESULTS)/prs_top/glue/1_2_yosys.v > $(STITCH_WORK)/glue.v
	$(SYNTH_LIMIT) DESIGN_NAME=prs_top SDC_FILE=$(abspath syn/constraints.sdc) CROSSINGS=1 \
	  NETLIST="$(STITCH_WORK)/glue.v $(STITCH_UNIT_NETLISTS)" REPORTS_DIR=$(STITCH_WORK) LIB_FILES="$(STITCH_LIBS)" \
	  $(if $(filter 1,$(STITCH_BUFFERED)),$(SYNTH_BUFFERED_TOOL),$(STA)) \
	  -no_init -no_splash -exit syn/sta_block.tcl > $(STITCH_WORK)/timing.log 2>&1 \
	  || { tail -20 $(STITCH_WORK)/timing.log; exit 1; }
	grep -h '^cut' $(foreach unit,$(STITCH_UNITS),$(STITCH_WORK)/$(unit).log)
	sed -n '/^section clocks/,$$p' $(STITCH_WORK)/synth_timing.rpt
	$(if $(STITCH_LEFT_OUT),@echo "synth: left out $(STITCH_LEFT_OUT)")

stitch-glue: synth-flow-home
	mkdir -p $(STITCH_WORK)
	$(SYNTH_LIMIT) $(SYNTH_FLOW) PRS_UNIT=prs_top FLOW_VARIANT=glue SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES="$(SYNTH_UNITS)" $(abspath $(SYNTH_RESULTS))/prs_top/glue/1_2_yosys.v \
	  > $(STITCH_WORK)/glue.log 2>&1 || { tail -20 $(STITCH_WORK)/glue.log; exit 1; }

# a unit is cut again when its netlist, the netlist named for it or the cut changes
$(STITCH_WORK)/%.source: stitch-force
	mkdir -p $(STITCH_WORK)
	echo "$(call STITCH_NETLIST,$*) $(STITCH_CUT)" | cmp -s - $@ || echo "$(call STITCH_NETLIST,$*) $(STITCH_CUT)" > $@

.PRECIOUS: $(STITCH_WORK)/%.source
.SECONDEXPANSION:
$(STITCH_WORK)/%.v: $(STITCH_WORK)/%.source $$(call STITCH_NETLIST,$$*) syn/stitch_unit.tcl | synth-flow-home
	$(SYNTH_LIMIT) UNIT=$* CUT=$(STITCH_CUT) OUTPUT=$@.part LIB_FILES="$(STITCH_LIBS)" \
	  NETLIST=$(call STITCH_NETLIST,$*) $(STA) -no_init -no_splash -exit syn/stitch_unit.tcl \
	  > $(STITCH_WORK)/$*.log 2>&1 || { tail -20 $(STITCH_WORK)/$*.log; exit 1; }
	mv $@.part $@

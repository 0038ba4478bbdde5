PNR_WORK ?= $(BUILD)/pnr
PNR_CORES ?= 2
# units laid out whole: the control units, and prs_dfe, which has no reduced size
PNR_UNITS = prs_ingress prs_safe_regs prs_cube_wr prs_axi prs_seq prs_post prs_dfe
# the other large units, laid out at their reduced sizes (syn/reduced.mk)
PNR_REDUCED = prs_rfft prs_dfft prs_cfar prs_angle
PNR_RUNS ?= $(PNR_UNITS) $(addsuffix -reduced,$(PNR_REDUCED))
# units whose routers fit beside each other on a 24 GB machine; the others run one at a time
PNR_SMALL = prs_ingress prs_safe_regs prs_cube_wr
# detailed routing on one thread, because a second thread doubled its memory growth per tile
PNR_ROUTE_CORES ?= 1
# Detailed routing on one thread holds about 27 MB for each routing tile (4 um square) of the batch
# in work, as measured on prs_axi, the least of the layouts made. A batch is every second tile in
# each direction, at most 1,024 tiles.
PNR_TILE_MB ?= 27
PNR_FLOW = TMPDIR=/tmp $(MAKE) -j 1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_WORK))
PNR_LOG = $(PNR_WORK)/logs/$*.log
PNR_FAIL = { tail -20 $(PNR_LOG); exit 1; }
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$*/base

pnr_report_dir = $(if $(filter %-reduced,$(1)),$(REDUCED_PNR_WORK)/reports/asap7/$(patsubst %-reduced,%,$(1))/base,$(PNR_WORK)/reports/asap7/$(1)/base)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# the small units side by side, then every other run alone, then one summary that fails on a
# missing or failing layout
pnr: synth-flow-home
	$(MAKE) --no-print-directory -j 3 -k $(addprefix pnr-,$(filter $(PNR_SMALL),$(PNR_RUNS))); \
	$(MAKE) --no-print-directory -j 1 -k $(addprefix pnr-,$(filter-out $(PNR_SMALL),$(PNR_RUNS))); \
	$(PYTHON) syn/pnr_summary.py $(foreach run,$(PNR_RUNS),$(call pnr_report_dir,$(run)))

# synthesis, the router memory check, then global route, detailed route, the final report and
# the unit's own check. A unit whose die would need more router memory than the machine has is
# stopped after synthesis rather than after hours of placement.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: synth-flow-home
	mkdir -p $(PNR_WORK)/logs
	rm -f $(PNR_REPORTS)/pnr_check.rpt $(PNR_REPORTS)/pnr_stop.rpt
	$(SYNTH_LIMIT) $(PNR_FLOW) NUM_CORES=$(PNR_CORES) PRS_UNIT=$* synth > $(PNR_LOG) 2>&1 || $(PNR_FAIL)
	@area=$$(sed -n 's/^ *Chip area for \(top \)\?module .*: *\([0-9.]*\)$$/\2/p' $(PNR_REPORTS)/synth_stat.txt | tail -1); \
	utilization=$$($(PNR_FLOW) PRS_UNIT=$* print-CORE_UTILIZATION | sed -n 's/^CORE_UTILIZATION: //p'); \
	memory=$$(awk '/^MemTotal:/ { print $$2 / 1048576 }' /proc/meminfo); \
	[ -n "$$area" ] && [ -n "$$utilization" ] && [ -n "$$memory" ] \
	  || { echo "pnr: $* has no synthesized area, utilization or machine memory"; exit 1; }; \
	awk -v unit=$* -v area=$$area -v utilization=$$utilization -v memory=$$memory -v tile=$(PNR_TILE_MB) \
	  'BEGIN { die = area * 100 / utilization; batch = die / 16 / 4; if (batch > 1024) batch = 1024; \
	    need = batch * tile / 1024; \
	    line = sprintf("%s area %.0f um2 die %.0f um2 router %.1f GB machine %.1f GB", unit, area, die, need, memory); \
	    if (need > memory) { print "stopped " line; exit 1 } print "fits " line }' \
	  | tee $(PNR_REPORTS)/pnr_fit.rpt; \
	if grep -q '^stopped' $(PNR_REPORTS)/pnr_fit.rpt; then mv $(PNR_REPORTS)/pnr_fit.rpt $(PNR_REPORTS)/pnr_stop.rpt; \
	  echo "pnr: $* not laid out, its detailed routing needs more memory than the machine has"; exit 1; fi
	$(PNR_FLOW) NUM_CORES=$(PNR_CORES) PRS_UNIT=$* grt >> $(PNR_LOG) 2>&1 || $(PNR_FAIL)
	$(PNR_FLOW) NUM_CORES=$(PNR_ROUTE_CORES) PRS_UNIT=$* \
	  $(abspath $(PNR_WORK))/results/asap7/$*/base/5_2_route.odb >> $(PNR_LOG) 2>&1 || $(PNR_FAIL)
	$(PNR_FLOW) NUM_CORES=$(PNR_CORES) PRS_UNIT=$* >> $(PNR_LOG) 2>&1 || $(PNR_FAIL)
	$(PNR_FLOW) NUM_CORES=$(PNR_CORES) PRS_UNIT=$* run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	  RUN_LOG_NAME_STEM=pnr_check >> $(PNR_LOG) 2>&1 || $(PNR_FAIL)
	$(PYTHON) syn/pnr_summary.py $(PNR_REPORTS)

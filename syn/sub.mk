PNR_SUB_WORK ?= $(BUILD)/pnr-sub

# repeated sub-blocks of the large units, each laid out alone for use as a hard macro of its
# unit, with the unit whose file list holds it
PNR_SUB_BLOCKS = prs_angle_lane prs_dfft_rotate prs_dfe_fir
PNR_SUB_UNIT_prs_angle_lane = prs_angle
PNR_SUB_UNIT_prs_dfft_rotate = prs_dfft
PNR_SUB_UNIT_prs_dfe_fir = prs_dfe

# blocks whose clock port is clk take the same rules under their own port name
PNR_SUB_SDC_prs_dfft_rotate = syn/sub_constraints.sdc
PNR_SUB_SDC_prs_dfe_fir = syn/sub_constraints.sdc

# core utilization against the synthesized area, macros included, chosen so that the die stays
# at or below about 10,000 um2, because detailed-routing memory follows the die area
PNR_SUB_UTILIZATION_prs_angle_lane = 58
PNR_SUB_DENSITY_prs_angle_lane = 0.62
PNR_SUB_UTILIZATION_prs_dfft_rotate = 55
PNR_SUB_DENSITY_prs_dfft_rotate = 0.62
PNR_SUB_UTILIZATION_prs_dfe_fir = 63
PNR_SUB_DENSITY_prs_dfe_fir = 0.68
PNR_SUB_UTILIZATION = $(or $(PNR_SUB_UTILIZATION_$*),40)
PNR_SUB_DENSITY = $(or $(PNR_SUB_DENSITY_$*),0.55)

PNR_SUB_FLOW = TMPDIR=/tmp $(MAKE) -j 1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_SUB_WORK)) \
  PRS_UNIT=$(PNR_SUB_UNIT_$*) DESIGN_NAME=$* DESIGN_NICKNAME=$* \
  SDC_FILE=$(abspath $(or $(PNR_SUB_SDC_$*),syn/constraints.sdc)) \
  CORE_UTILIZATION=$(PNR_SUB_UTILIZATION) PLACE_DENSITY=$(PNR_SUB_DENSITY)
PNR_SUB_LOG = $(PNR_SUB_WORK)/logs/$*.log
PNR_SUB_FAIL = { tail -20 $(PNR_SUB_LOG); exit 1; }
PNR_SUB_RESULTS = $(abspath $(PNR_SUB_WORK))/results/asap7/$*/base

.PHONY: pnr-sub $(addprefix pnr-sub-,$(PNR_SUB_BLOCKS))

pnr-sub: synth-flow-home
	$(MAKE) --no-print-directory -j 1 -k $(addprefix pnr-sub-,$(PNR_SUB_BLOCKS)); \
	$(PYTHON) syn/pnr_summary.py $(foreach block,$(PNR_SUB_BLOCKS),$(PNR_SUB_WORK)/reports/asap7/$(block)/base)

# one block through the steps of pnr-<unit>, then its abstract (LEF and a Liberty model per
# corner) for the unit-level assembly
$(addprefix pnr-sub-,$(PNR_SUB_BLOCKS)): pnr-sub-%: synth-flow-home
	mkdir -p $(PNR_SUB_WORK)/logs
	rm -f $(PNR_SUB_WORK)/reports/asap7/$*/base/pnr_check.rpt \
	  $(addprefix $(PNR_SUB_RESULTS)/,$*.lef $*_WC.lib $*_BC.lib)
	$(PNR_SUB_FLOW) NUM_CORES=$(PNR_CORES) grt > $(PNR_SUB_LOG) 2>&1 || $(PNR_SUB_FAIL)
	$(PNR_SUB_FLOW) NUM_CORES=$(PNR_ROUTE_CORES) $(PNR_SUB_RESULTS)/5_2_route.odb >> $(PNR_SUB_LOG) 2>&1 \
	  || $(PNR_SUB_FAIL)
	$(PNR_SUB_FLOW) NUM_CORES=$(PNR_CORES) >> $(PNR_SUB_LOG) 2>&1 || $(PNR_SUB_FAIL)
	$(PNR_SUB_FLOW) NUM_CORES=$(PNR_CORES) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	  RUN_LOG_NAME_STEM=pnr_check >> $(PNR_SUB_LOG) 2>&1 || $(PNR_SUB_FAIL)
	$(PNR_SUB_FLOW) NUM_CORES=$(PNR_CORES) generate_abstract >> $(PNR_SUB_LOG) 2>&1 || $(PNR_SUB_FAIL)
	@for view in $*.lef $(foreach corner,WC BC,$*_$(corner).lib); do \
	  test -s $(PNR_SUB_RESULTS)/$$view || { echo "pnr-sub: $$view missing"; exit 1; }; done
	$(PYTHON) syn/pnr_summary.py $(PNR_SUB_WORK)/reports/asap7/$*/base

INGRESS_BUILD := $(BUILD)/ingress
INGRESS_SEED ?= 5
# the synchronizer of the product is left out for the testbench's own stand-in
INGRESS_RTL := rtl/prs_pkg.sv $(filter-out rtl/prim/prs_sync.sv,$(shell sed -e 's/^-f //' rtl/prim/prs_prim.f)) \
  $(shell cat rtl/units/ingress/prs_ingress.f)
# The bound checkers are left out too: the testbench sets flops of its two copies, which their
# reference models do not follow.
INGRESS_SOURCES := $(INGRESS_RTL) dv/tests/ingress/prs_sync_meta.sv dv/tests/ingress/ingress_copy.sv \
  dv/tests/ingress/ingress_tb.sv

TEST_TARGETS += test-ingress-resets

.PHONY: test-ingress-resets

$(INGRESS_BUILD)/Vingress_tb: $(INGRESS_SOURCES) $(COVERAGE_MODE) $(COVERAGE_CONFIG) $(call vlib,timing)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --no-sched-zero-delay --timescale 1ps/1ps --assert -Wno-fatal -Wno-lint \
	  -Wno-style -j $(JOBS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(call vlib_link,timing) $(COVERAGE_VFLAGS) -y dv/models \
	  --Mdir $(@D) --top-module ingress_tb -o Vingress_tb $(INGRESS_SOURCES) > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

# ingress resets on core_clk edges, core resets on ing_clk edges and short core resets between the
# edges of both clocks, with every synchronizer taking a change one cycle late at random
test-ingress-resets: $(INGRESS_BUILD)/Vingress_tb
	$< +verilator+rand+reset+2 +verilator+seed+$(INGRESS_SEED) $(COVERAGE_PLUSARGS)

export PLATFORM    = asap7
# the whole block, or one unit alone as top under the same rules
PRS_UNIT ?= prs_top
export DESIGN_NAME = $(PRS_UNIT)
export DESIGN_NICKNAME = $(PRS_UNIT)

PRS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# sources in file-list order, nested lists expanded. A unit run reads the shared packages and
# primitives and its own list only, so another unit's change does not start it again.
PRS_LIST = rtl/units/$(patsubst prs_%,%,$(PRS_UNIT))/$(PRS_UNIT).f
PRS_EXPAND := expand() { while read -r first second; do case "x$$first" in x|x//*) ;; x-f) expand < "$$second" ;; *) echo "$(PRS_ROOT)/$$first" ;; esac; done; }; \
  cd $(PRS_ROOT) && if [ $(PRS_UNIT) = prs_top ]; then expand < rtl/prs_top.f; \
  else grep -v "^-f rtl/units/\|^rtl/prs_top.sv" rtl/prs_top.f | expand; expand < $(PRS_LIST); fi
export VERILOG_FILES := $(shell bash -c '$(PRS_EXPAND)')
export SDC_FILE = $(PRS_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# one delay-driven ABC map pass against the clock period. The stock speed script repeats its
# mapping rounds and did not finish the whole block in 1.5 hours on one core; with one pass the
# whole block (4.7 million cells) still takes about 90 minutes.
export ABC_AREA = 1
export OPENROAD_HIERARCHICAL = 1

# memory macros, mapped by the RAM wrappers in rtl/prim
PRS_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
# the twiddle tables (1,024 x 16 bits) are constants and map to logic, so the limit on
# inferred memories is raised to their size; synth_summary.py still refuses any writable
# memory over 4,096 bits that did not go through the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 16384

export ADDITIONAL_LEFS = $(foreach macro,$(PRS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PRS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# slow corner first, so single-corner steps time the worst case
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the platform's adder map gives ripple chains, so the generic mapping is used
export ADDER_MAP_FILE =

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# detailed routing keeps the DRC data of a quarter of the die's routing tiles at once, about
# 27 MB per tile of 16 um2, so its memory follows the die area rather than the cell count. A unit
# whose area is mostly macros gets a denser core, so its die stays near that of prs_axi, and
# prs_post, larger than prs_axi in cells, is packed tighter to keep its die below that of prs_axi.
# prs_seq is set by its four 166.6 um high macros, which take two thirds of its area, so its core
# is packed to just above their height and its cells to 0.72 of the space left to them.
PNR_UTILIZATION_prs_seq = 75
PNR_DENSITY_prs_seq = 0.72
PNR_UTILIZATION_prs_post = 55
PNR_DENSITY_prs_post = 0.65
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PRS_UNIT)),40)
export PLACE_DENSITY = $(or $(PNR_DENSITY_$(PRS_UNIT)),0.55)

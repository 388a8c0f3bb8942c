PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_REPO := $(abspath $(PNR_CONFIG_DIR)/../..)
# the flow expands every variable once for its issue report, so an empty call
# must not run the script
pnr_sources = $(if $(1),$(shell cd $(PNR_REPO) && python3 scripts/flist.py --absolute $(1)))

export PLATFORM = asap7
export SDC_FILE = $(PNR_CONFIG_DIR)/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# signed off at the slow corner, hold checked at the fast one as well
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# every macro shape the RAM wrappers can pick
PNR_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_128x64 \
  fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2

# Hold is repaired to 20 ps above zero, because detailed routing moved the
# fast-corner hold slack of vb_dma_rd from the repaired value to -8.0 ps.
export HOLD_SLACK_MARGIN ?= 20

# worst setup and hold slack of each corner after routing
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/corners.tcl

# vb_dma_records keeps its 160 record entries in flip-flops, because three ports
# read them in the same cycle and every entry updates its status alone. The
# flow counts that array as 256 rows of 23 bits, above its default of 4,096.
export SYNTH_MEMORY_MAX_BITS = 8192

# the fake macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# the platform adder map is left out so that adders go through the flow's own
# mapping
export ADDER_MAP_FILE :=

# units with wide configuration buses are pin-limited and give DIE_AREA and
# CORE_AREA instead
ifeq ($(DIE_AREA),)
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60

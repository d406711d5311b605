# one layout configuration for every block; the caller sets PNR_BLOCK, PNR_NETLIST, PNR_SDC and PNR_MACROS
export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_BLOCK)
export DESIGN_NICKNAME = $(PNR_BLOCK)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# corners
export CORNERS      = WC BC
export CORNER       = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
# The fakeram views have one timing corner and no GDS, so both corners read the same
# Liberty file and the merge accepts the empty cells.
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION  ?= 40
# The register block has 3,754 port bits on 15,000 cells, so its die is sized for the pins.
ifeq ($(PNR_BLOCK),ldb_regs)
export CORE_UTILIZATION   = 30
endif
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# timing repair
# Hold is repaired with a margin at the fast corner, because the input ports carry
# a minimum delay of zero against a propagated clock.
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100

export POST_CTS_TCL       = $(PNR_HOME)/hold.tcl

# per-corner and reset checks after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/report.tcl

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
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PNR_RAM_LIBS) $(PNR_BC_BLOCK_LIBS)

# RAM macros
# The fakeram views have one timing corner and no GDS, so both corners read the same
# Liberty file and the merge accepts the empty cells.
PNR_RAM_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(PNR_RAM_LIBS)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# laid-out blocks as macros
# PNR_BLOCK_VIEWS holds the results folder and name of each block (folder/name), whose
# abstract gives name.lef, name_WC.lib and name_BC.lib, and whose GDS is merged in.
ifneq ($(strip $(PNR_BLOCK_VIEWS)),)
export ADDITIONAL_LEFS += $(addsuffix .lef,$(PNR_BLOCK_VIEWS))
export ADDITIONAL_LIBS += $(addsuffix _WC.lib,$(PNR_BLOCK_VIEWS))
export ADDITIONAL_GDS   = $(foreach view,$(PNR_BLOCK_VIEWS),$(dir $(view))6_final.gds)
export PNR_BLOCK_NAMES  = $(notdir $(PNR_BLOCK_VIEWS))
export PDN_TCL          = $(PNR_HOME)/pdn_parent.tcl
# The first ldb_dbp_fir run stopped in global routing (GRT-0232) with the lanes 2 um apart,
# so the parent leaves wider channels between its blocks.
export MACRO_PLACE_HALO  = 10 10
export CORE_UTILIZATION  = 30
endif
PNR_BC_BLOCK_LIBS = $(addsuffix _BC.lib,$(PNR_BLOCK_VIEWS))

# At 30 % the FIR lanes spread over a 778 um die, where the routes between the lanes and the
# ports missed the clock, and the repair after global routing added 258,000 buffers and ran
# past the time limit. A denser die keeps the lanes together, and the timing repair of the
# clock tree stage is the last one.
ifeq ($(PNR_BLOCK),ldb_dbp_fir)
export CORE_UTILIZATION       = 50
export SKIP_INCREMENTAL_REPAIR = 1
endif

# a block placed as a macro by its parent
# Its wires stay at M5 and below, because the abstract blocks every layer that the block
# uses, and the parent's M6 straps must reach the M5 power pins across the block.
ifeq ($(PNR_ABSTRACT),1)
export PDN_TCL = $(PNR_HOME)/pdn_block.tcl
export MAX_ROUTING_LAYER = M5
endif

# floorplan
export CORE_UTILIZATION  ?= 40
# The register block has 3,754 port bits on 15,000 cells, so its die is sized for the pins.
ifeq ($(PNR_BLOCK),ldb_regs)
export CORE_UTILIZATION   = 30
endif
# The 68 laid-out blocks of the equalizer take most of its core, and at 30 % its own logic
# would spread over a die of 1.3 mm on a side.
ifeq ($(PNR_BLOCK),ldb_mimo_eq)
export CORE_UTILIZATION   = 50
endif
# The macro placer spread the lanes of ldb_cd_bulk over the die, so they are placed by hand.
ifeq ($(PNR_BLOCK),ldb_cd_bulk)
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macro_cd_bulk.tcl
export CORE_UTILIZATION    = 35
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

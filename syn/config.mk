# =============================================================================
# config.mk : layout settings of every unit on ASAP7
# =============================================================================

# The caller gives the unit's top, its synthesized netlist and the macros that
# it holds, so every unit is laid out from these same settings.
ifeq ($(LAYOUT_TOP),)
  $(error LAYOUT_TOP is not set)
endif
ifeq ($(LAYOUT_NETLIST),)
  $(error LAYOUT_NETLIST is not set)
endif

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(LAYOUT_TOP)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE            = $(abspath $(LAYOUT_DIR)constraints.sdc)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macro libraries are in nanoseconds, so they follow the standard cells,
# whose first file sets the time unit of picoseconds.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The register files have over 200 pins on one 33.6 um edge. At a halo of 2 um
# the macro placer packs them 2.1 um apart with the pins facing the next macro,
# and the router is left with thousands of spacing faults there, so units that
# hold them get a wider channel. Their pins also sit 0.024 um from the macro's
# own M4 rails, so the placed macros are moved onto track offsets at which the
# router reaches every pin from outside the macro.
ifneq ($(filter fakeregfile%,$(LAYOUT_MACROS)),)
  export MACRO_PLACE_HALO     = 6 6
  export POST_MACRO_PLACE_TCL = $(abspath $(LAYOUT_DIR)macro_snap.tcl)
endif

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# oc_seq has some 1,600 cells behind over 2,300 ports, so its die is sized by
# the pin positions that its edges must offer rather than by its cells.
ifeq ($(LAYOUT_TOP),oc_seq)
  export CORE_UTILIZATION = 5
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Repair aims a little past zero at both checks, because the routed wires are
# extracted after the last repair, which only saw global routes.
export SETUP_SLACK_MARGIN = 30
export HOLD_SLACK_MARGIN  = 25

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)layout_report.tcl)

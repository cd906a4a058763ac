# =============================================================================
# config.mk
# Layout settings shared by every unit, ASAP7
# =============================================================================

# The caller sets PNR_TOP (module), PNR_NETLIST (synthesized netlist) and
# PNR_SDC (the block's constraints) for the unit in hand.

export PLATFORM         = asap7
export DESIGN_NAME      = $(PNR_TOP)
export DESIGN_NICKNAME  = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE         = $(PNR_SDC)

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

REGFILES = fakeregfile_32x46 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(REGFILES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Register-file pins sit every third M4 track along one edge. The router
# needs a channel of 6 um in front of them, and pin centres that fall
# between the vertical tracks (macro_snap.tcl): stats left 1,938 violations
# at 2 um, 1,211 at 6 um and none with both.
export MACRO_PLACE_HALO    = 6 6
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_snap.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON = 0.10

# Pins take every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

export GPL_TIMING_DRIVEN      = 1
export GPL_ROUTABILITY_DRIVEN = 1

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------

export TNS_END_PERCENT   = 100
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20
export POST_CTS_TCL       = $(dir $(DESIGN_CONFIG))hold.tcl

# -----------------------------------------------------------------------------
# Small units
# -----------------------------------------------------------------------------

# A unit of a few cells gets a fixed core, since a core sized from its cell
# area leaves no row free of taps and no room for the power grid.
SMALL_UNITS = vhq_rst_sync vhq_integ_repeat vhq_head_merge

ifneq ($(filter $(PNR_TOP),$(SMALL_UNITS)),)
export DIE_AREA  = 0 0 20 20
export CORE_AREA = 2 2 18 18
undefine CORE_UTILIZATION
endif

# -----------------------------------------------------------------------------
# Units bound by their pins
# -----------------------------------------------------------------------------

# Several units carry thousands of ports that the top wires to its other
# units. Laid out alone, each port is a pin on the edge, so the core must be
# large enough around for the pins rather than for the cells.
PIN_UTILIZATION_vhq_ind_route   = 2
PIN_UTILIZATION_vhq_mode_regs   = 3
PIN_UTILIZATION_vhq_reconf_bind = 20
PIN_UTILIZATION_vhq_csr         = 30
PIN_UTILIZATION_vhq_integ_walk  = 30

ifneq ($(PIN_UTILIZATION_$(PNR_TOP)),)
export CORE_UTILIZATION = $(PIN_UTILIZATION_$(PNR_TOP))
endif

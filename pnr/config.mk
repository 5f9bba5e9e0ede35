# =============================================================================
# config.mk: layout settings of one unit, ASAP7
# =============================================================================

# Read by the stock flow's Makefile as its design configuration. UNIT names
# the unit, and its synthesized netlist is taken as it is.

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifndef UNIT
  $(error UNIT is not set, give the unit to lay out)
endif

# -----------------------------------------------------------------------------
# Units and clock arrangements
# -----------------------------------------------------------------------------

PNR_CORE_UNITS := sl_regs sl_time_core sl_estop
PNR_PORT_UNITS := sl_rx_mac sl_tx_mac
PNR_DUAL_UNITS := sl_time_replica sl_port

PNR_CLOCKS := $(if $(filter $(UNIT),$(PNR_CORE_UNITS)),core,$(if $(filter $(UNIT),$(PNR_PORT_UNITS)),port,$(if $(filter $(UNIT),$(PNR_DUAL_UNITS)),dual)))

ifeq ($(PNR_CLOCKS),)
  $(error no clock arrangement for unit $(UNIT), units with RAM macros are not laid out)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(PNR_ROOT)/build/synth/$(UNIT)/netlist.v
export SDC_FILE            = $(PNR_ROOT)/syn/layout_$(PNR_CLOCKS).sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# Slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V, 25 C)
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Repair every failing end, not only the worst share of them
export TNS_END_PERCENT   = 100

# Hold is repaired on estimated wires, and extraction after routing moves
# short paths by a few ps. A margin of 10 ps keeps them met at the fast corner.
export HOLD_SLACK_MARGIN ?= 10

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/report.tcl

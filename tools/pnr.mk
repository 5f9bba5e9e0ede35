# =============================================================================
# pnr.mk: laypnr under the stock flow, one unit at a time
# =============================================================================

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

PNR_PROGRAM   ?= laypnr
PNR_FLOW_HOME ?= $(FLOW_HOME)
PNR_CORES     ?= 3

# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------

# The stock flow's Makefile runs every step with laypnr in place of openroad,
# from gatesyn's netlist (SYNTH_NETLIST_FILES in pnr/config.mk). Further
# arguments: UNIT=NAME WORK_HOME=FOLDER and the flow's target.
PNR_RUN       ?= $(MAKE) --no-print-directory -f $(PNR_FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
                 OPENROAD_EXE=$(shell command -v $(PNR_PROGRAM)) \
                 NUM_CORES=$(PNR_CORES)

# Flow target that ends with the final report, relative to WORK_HOME
pnr_flow_target = logs/asap7/$(1)/base/6_report.log

# Reports of the flow, relative to WORK_HOME
pnr_reports   = reports/asap7/$(1)/base

# Routed netlist without fill and tap cells, relative to WORK_HOME
pnr_netlist   = results/asap7/$(1)/base/6_final.v

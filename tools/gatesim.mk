# =============================================================================
# gatesim.mk: Poppy options and ASAP7 cell models of gate-level simulation
# =============================================================================

# -----------------------------------------------------------------------------
# Cell models
# -----------------------------------------------------------------------------

# The kit's RVT models at the typical corner, and empty shells of the
# physical-only cells
GATESIM_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELLS    ?= $(GATESIM_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
                    $(GATESIM_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                    $(GATESIM_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
                    $(GATESIM_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
                    $(GATESIM_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
                    $(GATESIM_CELL_DIR)/empty.v

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Four states from X with no random start; the cells' specify paths and
# timing checks are off, so the run is zero-delay
GATESIM_THREADS  ?= 3
GATESIM_SIM      ?= $(SIM_PROGRAM) sim -nospecify --threads $(GATESIM_THREADS) \
                    --build-threads $(GATESIM_THREADS)

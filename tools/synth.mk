# =============================================================================
# synth.mk: gatesyn commands and ASAP7 libraries of synthesis
# =============================================================================

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

SYNTH_LIB_DIR     ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner (SS, 0.63 V, 100 C), RVT cells
SYNTH_CORNER      ?= SS
SYNTH_LIBS        ?= $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_$(SYNTH_CORNER)_nldm_211120.lib.gz \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(SYNTH_CORNER)_nldm_220122.lib.gz \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_$(SYNTH_CORNER)_nldm_211120.lib.gz \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(SYNTH_CORNER)_nldm_220123.lib \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(SYNTH_CORNER)_nldm_211120.lib.gz

# RAM macros that the wrappers may tile; their Liberty exists at one corner only
SYNTH_MACROS      ?= fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 \
                     fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 \
                     fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_MACRO_LIBS  ?= $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

# The platform's barred cells: the smallest drives, scan and clock-gate cells
SYNTH_DONT_USE    ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------

SYNTH_THREADS     ?= $(JOBS)
SYNTH_DEFINES     ?= SL_RAM_MACROS

# Synthesis of one design; further arguments as key value pairs: top, list,
# out, sdc
SYNTH_RUN         ?= $(SYNTH_PROGRAM) tools/synth.tcl threads $(SYNTH_THREADS) \
                     libs '$(SYNTH_LIBS)' macro_libs '$(SYNTH_MACRO_LIBS)' macros '$(SYNTH_MACROS)' \
                     define '$(SYNTH_DEFINES)' dont_use '$(SYNTH_DONT_USE)'

# A constraint that gatesyn cannot run is dropped with the warning SDC-002
# only, and registers that no clock reaches are left untimed with SDC-003. The
# make target fails on any such warning in the log.
SYNTH_SDC_WARNING ?= ^Warning: \[SDC-[0-9]+\]

# Steps of synthesis kept for an equivalence check, when SYNTH_STAGES is set:
# $(1) output folder
synth_stages       = $(if $(SYNTH_STAGES),stages $(1)/stages)

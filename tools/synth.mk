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

# RAM macros whose timing and area the RAM boxes take
SYNTH_MACROS      ?= fakeram7_256x32 fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
                     fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_MACRO_LIBS  ?= $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

# The platform's barred cells: the smallest drives, scan and clock-gate cells
SYNTH_DONT_USE    ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------

SYNTH_THREADS     ?= $(JOBS)
SYNTH_RAM_VIEW    ?= syn/sl_ram_view.sv
SYNTH_RAM_BOXES   ?= syn/sl_ram_boxes.sv
SYNTH_RAM_RTL     ?= rtl/common/sl_ram_1rw.sv rtl/common/sl_ram_1r1w.sv

# Liberty models of the RAM boxes and their binding; arguments: boxes file,
# Liberty output, --verilog file, --table file
SYNTH_RAM_LIB     ?= $(PYTHON) tools/synth_ram_lib.py $(addprefix --macro ,$(SYNTH_MACRO_LIBS))

# Synthesis of one design, or the list of its RAM boxes under mode boxes;
# further arguments as key value pairs: top, list, out, sdc, ram_lib, ram_cells
SYNTH_RUN         ?= $(SYNTH_PROGRAM) tools/synth.tcl threads $(SYNTH_THREADS) \
                     libs '$(SYNTH_LIBS)' ram_view $(SYNTH_RAM_VIEW) ram_boxes $(SYNTH_RAM_BOXES) drop '$(SYNTH_RAM_RTL)' \
                     dont_use '$(SYNTH_DONT_USE)'

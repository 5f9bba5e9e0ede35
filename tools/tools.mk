# =============================================================================
# tools.mk: commands and options of the design tools
# =============================================================================

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

SIM_PROGRAM      ?= poppy
SYNTH_PROGRAM    ?= gatesyn
VERILATOR        ?= verilator
SLANG            ?= slang
LCOV             ?= lcov
GENHTML          ?= genhtml
SBY              ?= sby
YOSYS            ?= yosys

# Solvers that the formal engines call: abc pdr and bmc3, smtbmc with yices
FORMAL_SOLVERS   ?= yosys-abc yices-smt2

# Every program a target of the Makefile runs
REQUIRED_TOOLS   := $(SIM_PROGRAM) $(SYNTH_PROGRAM) $(VERILATOR) $(SLANG) $(SBY) $(YOSYS) \
                    $(FORMAL_SOLVERS)

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

# The test runner appends -f LIST --top TOP --seed N, the small-build define
# and the extra arguments of the test. Each test simulates on one thread,
# which took less processor time than the simulator's own number of threads
# and about as long once the runner fills every core. Compiled images are
# kept in SIM_CACHE and reused by later tests of the same sources and
# options; an empty SIM_CACHE compiles every test afresh.
SIM_CACHE        ?= $(abspath $(BUILD_DIR))/sim-cache
SIM              ?= $(SIM_PROGRAM) sim --threads 1 $(if $(SIM_CACHE),--cache $(SIM_CACHE))
SIM_SMALL_DEFINE ?= +define+SL_BUILD_SMALL

# Random start state of one module, for tests.list entries random-init=MODULE;
# the runner fills in the test's seed and the module
SIM_RANDOM_INIT  ?= --two-state=random:{seed} --two-state-module {module}

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

VERILATOR_LINT   ?= $(VERILATOR) --lint-only -Wall --quiet
SLANG_LINT       ?= $(SLANG) --quiet -Werror
SMALL_DEFINE     ?= +define+SL_BUILD_SMALL

# -----------------------------------------------------------------------------
# Structural checks of synthesis
# -----------------------------------------------------------------------------

# Refuses latches, combinational loops, undriven and multiply driven nets
SYNTH_LINT       ?= $(SYNTH_PROGRAM) lint --rules chip --no-latches
SYNTH_SMALL_DEFINE ?= -D SL_BUILD_SMALL

# =============================================================================
# equiv.mk: eqcheck of a routed netlist against its RTL
# =============================================================================

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

EQUIV_PROGRAM ?= eqcheck
EQUIV_THREADS ?= 3
EQUIV_WALL    ?= 3600

# The reference is the RTL as word-level cells, written by gatesyn: $(1) top,
# $(2) file list, $(3) folder of the check
equiv_reference = $(SYNTH_PROGRAM) ref --top $(1) -f $(2) -o $(3)/in/ref.v \
                  --findings $(3)/in/findings.txt

# Libraries of the routed cells; only their functions are read
EQUIV_LIBS    ?= $(SYNTH_LIBS)

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

empty :=
space := $(empty) $(empty)
comma := ,

# Finding kinds of the reference under which an x of the RTL may take any
# value in the netlist (golden_x: dont_care)
EQUIV_X_KINDS ?= x undriven full_case parallel_case

# Job file of one check: $(1) top, $(2) clock ports, $(3) folder. Registers
# are free to move (mode replace), the synthesis steps guide the search, and
# with more than one clock the pulse rule is off, so glitches and crossings
# are not checked.
define equiv_job
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(EQUIV_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(subst $(space),$(comma)$(space),$(foreach clock,$(2),'$(clock)'))]"; \
	  if [ $(words $(2)) -gt 1 ]; then echo "control_rule: off"; fi; \
	  if grep -qE '^($(subst $(space),|,$(EQUIV_X_KINDS))) ' $(3)/in/findings.txt; then \
	    echo "golden_x: dont_care"; \
	  else \
	    echo "golden_x: free"; \
	  fi; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'check.log'"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	} > $(3)/job.yaml
endef


# Check of one job in its folder, which must be a real path; only exit 0
# passes
EQUIV_RUN     ?= $(EQUIV_PROGRAM) --config job.yaml

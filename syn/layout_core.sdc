# =============================================================================
# layout_core.sdc: core clock of a unit, for layout
# =============================================================================

# Times in ps, capacitances in fF, as in the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set core_period 2500

create_clock -name clk_core -period $core_period [get_ports clk_i]

# Hold compares a launch and a capture on the same edge, so period jitter does
# not count against it. Its smaller uncertainty is kept for clock skew that the
# timer does not model and for the drift of extraction after hold repair.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold  20 [all_clocks]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

set io_share   0.3
set min_input  20
set min_output 0

set inputs  [delete_from_list [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]

set_input_delay  -clock clk_core -max [expr {$io_share * $core_period}] $inputs
set_input_delay  -clock clk_core -min $min_input $inputs
set_output_delay -clock clk_core -max [expr {$io_share * $core_period}] $outputs
set_output_delay -clock clk_core -min $min_output $outputs

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# =============================================================================
# layout_dual.sdc: core and port clocks of a unit, for layout
# =============================================================================

# Times in ps, capacitances in fF, as in the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period 2500
set port_period 6400

create_clock -name clk_core -period $core_period [get_ports clk_core_i]
create_clock -name clk_port -period $port_period [get_ports clk_port_i]

# Every path between the two clocks crosses through a synchronizer, a
# Gray-coded FIFO pointer or a snapshot handshake, so they are cut here as in
# synthesis.
set_clock_groups -asynchronous -name async_domains \
  -group [get_clocks clk_core] -group [get_clocks clk_port]

set_clock_uncertainty 50 [all_clocks]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

set io_share   0.3
set min_input  20
set min_output 0

set clock_ports  [get_ports {clk_core_i clk_port_i}]
set inputs       [delete_from_list [all_inputs] $clock_ports]
set outputs      [all_outputs]
set port_inputs  [get_ports -quiet {rst_port_n_i xgmii_rxd_i* xgmii_rxc_i*}]
set port_outputs [get_ports -quiet {xgmii_txd_o* xgmii_txc_o* time_o*}]
set core_inputs  [delete_from_list $inputs $port_inputs]
set core_outputs [delete_from_list $outputs $port_outputs]

set_input_delay  -clock clk_core -max [expr {$io_share * $core_period}] $core_inputs
set_input_delay  -clock clk_core -min $min_input $core_inputs
set_output_delay -clock clk_core -max [expr {$io_share * $core_period}] $core_outputs
set_output_delay -clock clk_core -min $min_output $core_outputs

set_input_delay  -clock clk_port -max [expr {$io_share * $port_period}] $port_inputs
set_input_delay  -clock clk_port -min $min_input $port_inputs
set_output_delay -clock clk_port -max [expr {$io_share * $port_period}] $port_outputs
set_output_delay -clock clk_port -min $min_output $port_outputs

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

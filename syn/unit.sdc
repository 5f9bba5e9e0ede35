# =============================================================================
# unit.sdc: clocks and port timing of one unit
# =============================================================================

# Times in ps, capacitances in fF, as in the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period 2500
set port_period 6400

# Units whose single clock is a port clock
set port_units {sl_rx_mac sl_tx_mac}

set design [get_name [current_design]]

if {[llength [get_ports -quiet clk_port_i]]} {
  create_clock -name clk_core -period $core_period [get_ports clk_core_i]
  create_clock -name clk_port -period $port_period [get_ports clk_port_i]

  # The port clock has no phase relation to the core clock. Every path between
  # them crosses through a synchronizer, a Gray-coded FIFO pointer or a
  # snapshot handshake, so the two are cut.
  set_clock_groups -asynchronous -name async_domains \
    -group [get_clocks clk_core] -group [get_clocks clk_port]
} elseif {[lsearch -exact $port_units $design] >= 0} {
  create_clock -name clk_port -period $port_period [get_ports clk_i]
} else {
  create_clock -name clk_core -period $core_period [get_ports clk_i]
}

set_clock_uncertainty 50 [all_clocks]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# A unit's inputs come from registers of its neighbours and its outputs go to
# their registers, through a share of 30 % of the period outside the unit.
# Ports of the port domain are those named after the port side of the unit:
# the XGMII lanes and port reset of a port, and the time of a time replica.
set io_share  0.3
set min_input 20
set min_output 0

set clock_ports [get_ports -quiet {clk_i clk_core_i clk_port_i}]
set inputs  [delete_from_list [all_inputs] $clock_ports]
set outputs [all_outputs]

if {[llength [get_clocks -quiet clk_port]] && [llength [get_clocks -quiet clk_core]]} {
  set port_inputs  [get_ports -quiet {rst_port_n_i xgmii_rxd_i* xgmii_rxc_i*}]
  set port_outputs [get_ports -quiet {xgmii_txd_o* xgmii_txc_o* time_o*}]
  set core_inputs  [delete_from_list $inputs $port_inputs]
  set core_outputs [delete_from_list $outputs $port_outputs]
  set groups [list clk_core $core_period $core_inputs $core_outputs \
                   clk_port $port_period $port_inputs $port_outputs]
} elseif {[llength [get_clocks -quiet clk_port]]} {
  set groups [list clk_port $port_period $inputs $outputs]
} else {
  set groups [list clk_core $core_period $inputs $outputs]
}

foreach {clock period group_inputs group_outputs} $groups {
  set_input_delay  -clock $clock -max [expr {$io_share * $period}] $group_inputs
  set_input_delay  -clock $clock -min $min_input $group_inputs
  set_output_delay -clock $clock -max [expr {$io_share * $period}] $group_outputs
  set_output_delay -clock $clock -min $min_output $group_outputs
}

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

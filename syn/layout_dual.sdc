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

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

# The two clocks have no phase relation. Every path between them ends at a
# synchronizer, or is read only after a synchronized pointer or request has
# passed, so it is bounded below as a delay of its own, as in synthesis. Clock
# groups would cut these bounds as well, so none are set. The bounds and
# their reasons are tabled in doc/synthesis.rst.

# Registers of the patterns that one of the clocks drives
proc crossing_cells {patterns clocks} {
  set clocked {}
  foreach cell [all_registers -clock $clocks -cells] {
    dict set clocked [get_full_name $cell] 1
  }
  set cells {}
  foreach cell [get_cells -quiet $patterns] {
    if {[dict exists $clocked [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  return $cells
}

# A bound that finds no register is an error, not a bound of nothing. The
# path group of the same name lets pnr/report.tcl count and time its paths.
proc crossing_bound {name delay from to} {
  if {![llength $from] || ![llength $to]} {
    error "crossing bound $name finds no register"
  }
  set_max_delay $delay -ignore_clock_latency -from $from -to $to
  group_path -name $name -from $from -to $to
}

# The port holds the time replica, and a time replica alone is a unit too
if {[llength [get_ports -quiet xgmii_rxd_i*]]} {
  set port_scope    ""
  set replica_scope "u_time_replica."
} else {
  set port_scope    none
  set replica_scope ""
}

# First stages of the synchronizers, and the registers read across
set pointer_sync {}
set level_sync   [list ${replica_scope}u_req_sync.stage_q\[0\]* \
                       ${replica_scope}u_echo_sync.stage_q\[0\]* \
                       ${replica_scope}u_locked_sync.stage_q\[0\]*]
set reset_sync   {}
set data         [list ${replica_scope}hold_q\[*\]* ${replica_scope}hold_valid_q*]
if {$port_scope ne "none"} {
  lappend pointer_sync ${port_scope}*.g_rd_wr_sync\[*\].u_sync.stage_q\[0\]* \
                       ${port_scope}*.g_wr_rd_sync\[*\].u_sync.stage_q\[0\]* \
                       ${port_scope}*.g_sync\[*\].u_sync.stage_q\[0\]*
  lappend level_sync   ${port_scope}*.u_link_peer.stage_q\[0\]* \
                       ${port_scope}*.u_dst_req_sync.stage_q\[0\]* \
                       ${port_scope}*.u_src_ack_sync.stage_q\[0\]* \
                       ${port_scope}u_hold_sync.stage_q\[0\]* \
                       ${port_scope}g_want_sync\[*\].u_want_sync.stage_q\[0\]*
  lappend reset_sync   ${port_scope}*.u_link_rst.u_sync.stage_q\[*\]*
  lappend data         ${port_scope}*.mem_q\[*\]* ${port_scope}u_cfg_snapshot.src_data_q\[*\]*
}

set directions [list to_port clk_core $core_period clk_port $port_period \
                     to_core clk_port $port_period clk_core $core_period]
foreach {direction source source_period target target_period} $directions {
  # Gray pointer and count bits: a skew of one source period at most
  if {[llength $pointer_sync]} {
    crossing_bound crossing_pointer_$direction $source_period \
      [get_clocks $source] [crossing_cells $pointer_sync $target]
  }

  # Single-bit levels: the synchronizer's latency counts in target cycles
  crossing_bound crossing_level_$direction $target_period \
    [get_clocks $source] [crossing_cells $level_sync $target]

  # Peer reset into a link's reset synchronizer: the link drops first
  if {[llength $reset_sync]} {
    crossing_bound crossing_reset_$direction $target_period \
      [get_clocks $source] [crossing_cells $reset_sync $target]
  }

  # Storage, snapshot and message: settled before the request is seen
  if {$direction eq "to_port" || $port_scope ne "none"} {
    crossing_bound crossing_data_$direction $target_period \
      [crossing_cells $data $source] [get_clocks $target]
  }
}

# Hold between edges of unrelated clocks means nothing, and a synchronizer's
# first stage may go metastable by design
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_port]
set_false_path -hold -from [get_clocks clk_port] -to [get_clocks clk_core]

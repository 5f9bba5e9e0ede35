# =============================================================================
# constraints.sdc: clocks and port timing of the whole switch
# =============================================================================

# Times in ps, capacitances in fF, as in the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period 2500
set port_period 6400
set num_ports   [llength [get_ports {port_clk_i[*]}]]

create_clock -name clk_core -period $core_period [get_ports clk_core_i]

set port_clocks {}
for {set p 0} {$p < $num_ports} {incr p} {
  create_clock -name port_clk_$p -period $port_period [get_ports "port_clk_i\[$p\]"]
  lappend port_clocks port_clk_$p
}

set_clock_uncertainty 50 [all_clocks]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# Outside logic takes 30 % of the period before an input and after an output.
# Minimum delays hold the launching register's clock-to-output time.
set io_share  0.3
set min_input 20
set min_output 0

set xgmii_data_width 64
set xgmii_ctl_width  8

proc port_bits {name width index count} {
  # Element 0 of an unpacked port array holds the top bits once flattened
  set low [expr {($count - 1 - $index) * $width}]
  set bits {}
  for {set b $low} {$b < $low + $width} {incr b} {
    lappend bits "${name}\[$b\]"
  }
  return [get_ports $bits]
}

for {set p 0} {$p < $num_ports} {incr p} {
  set clock port_clk_$p
  set rx [concat [port_bits xgmii_rxd_i $xgmii_data_width $p $num_ports] \
                 [port_bits xgmii_rxc_i $xgmii_ctl_width $p $num_ports]]
  set tx [concat [port_bits xgmii_txd_o $xgmii_data_width $p $num_ports] \
                 [port_bits xgmii_txc_o $xgmii_ctl_width $p $num_ports]]
  set_input_delay  -clock $clock -max [expr {$io_share * $port_period}] $rx
  set_input_delay  -clock $clock -min $min_input $rx
  set_output_delay -clock $clock -max [expr {$io_share * $port_period}] $tx
  set_output_delay -clock $clock -min $min_output $tx
}

set core_inputs [get_ports {s_axil_*_i ptp_time_i* ptp_time_valid_i rst_core_n_i}]
set core_outputs [get_ports {s_axil_*_o irq_o wd_event_valid_o wd_event_o* wd_alarm_o wd_missing_o*}]
set_input_delay  -clock clk_core -max [expr {$io_share * $core_period}] $core_inputs
set_input_delay  -clock clk_core -min $min_input $core_inputs
set_output_delay -clock clk_core -max [expr {$io_share * $core_period}] $core_outputs
set_output_delay -clock clk_core -min $min_output $core_outputs

# Port resets are timed to their own port clock
for {set p 0} {$p < $num_ports} {incr p} {
  set reset [get_ports "port_rst_n_i\[$p\]"]
  set_input_delay -clock port_clk_$p -max [expr {$io_share * $port_period}] $reset
  set_input_delay -clock port_clk_$p -min $min_input $reset
}

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Resets are asserted asynchronously and released through a two-stage reset
# synchronizer in the receiving domain, so the path from the reset pins to the
# synchronizer is not timed. Paths from the synchronized resets are timed.
set_false_path -from [get_ports {rst_core_n_i port_rst_n_i[*]}]

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

# Each port clock comes from its own recovered or local reference, so no two
# clocks of the switch have a phase relation. Every path between the core and a
# port ends at a synchronizer, or is read only after a synchronized pointer or
# request has passed, so it is bounded below as a delay of its own rather than
# timed against an edge of the other clock. The FIFO storage is read only after
# the Gray pointer has passed its synchronizer, which holds the word still for
# two read clocks. Clock groups would cut these bounds as well, so none are
# set. No path runs between two port clocks, and none is cut. The table of
# bounds is in doc/synthesis.rst.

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
# path group of the same name lets reports find its paths.
proc crossing_bound {name delay from to} {
  if {![llength $from] || ![llength $to]} {
    error "crossing bound $name finds no register"
  }
  set_max_delay $delay -ignore_clock_latency -from $from -to $to
  group_path -name $name -from $from -to $to
}

# First stages of the synchronizers, and the registers read across
set port_scope    "g_port\[*\].u_port."
set replica_scope "${port_scope}u_time_replica."
set pointer_sync  [list ${port_scope}*.g_rd_wr_sync\[*\].u_sync.stage_q\[0\]* \
                        ${port_scope}*.g_wr_rd_sync\[*\].u_sync.stage_q\[0\]* \
                        ${port_scope}*.g_sync\[*\].u_sync.stage_q\[0\]*]
set level_sync    [list ${port_scope}*.u_link_peer.stage_q\[0\]* \
                        ${port_scope}*.u_dst_req_sync.stage_q\[0\]* \
                        ${port_scope}*.u_src_ack_sync.stage_q\[0\]* \
                        ${port_scope}u_hold_sync.stage_q\[0\]* \
                        ${port_scope}g_want_sync\[*\].u_want_sync.stage_q\[0\]* \
                        ${replica_scope}u_req_sync.stage_q\[0\]* \
                        ${replica_scope}u_echo_sync.stage_q\[0\]* \
                        ${replica_scope}u_locked_sync.stage_q\[0\]*]
set reset_sync    [list ${port_scope}*.u_link_rst.u_sync.stage_q\[*\]*]
set data          [list ${port_scope}*.mem_q\[*\]* ${port_scope}u_cfg_snapshot.src_data_q\[*\]* \
                        ${replica_scope}hold_q\[*\]* ${replica_scope}hold_valid_q*]

set directions [list to_port clk_core $core_period $port_clocks $port_period \
                     to_core $port_clocks $port_period clk_core $core_period]
foreach {direction source source_period target target_period} $directions {
  # Gray pointer and count bits: a skew of one source period at most
  crossing_bound crossing_pointer_$direction $source_period \
    [get_clocks $source] [crossing_cells $pointer_sync $target]

  # Single-bit levels: the synchronizer's latency counts in target cycles
  crossing_bound crossing_level_$direction $target_period \
    [get_clocks $source] [crossing_cells $level_sync $target]

  # Peer reset into a link's reset synchronizer: the link drops first
  crossing_bound crossing_reset_$direction $target_period \
    [get_clocks $source] [crossing_cells $reset_sync $target]

  # Storage, snapshot and message: settled before the request is seen
  crossing_bound crossing_data_$direction $target_period \
    [crossing_cells $data $source] [get_clocks $target]
}

# Hold between edges of unrelated clocks means nothing, and a synchronizer's
# first stage may go metastable by design
foreach clock $port_clocks {
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks $clock]
  set_false_path -hold -from [get_clocks $clock] -to [get_clocks clk_core]
}

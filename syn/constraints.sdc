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

# Each port clock comes from its own recovered or local reference, so no two
# clocks of the switch have a phase relation. Every path between them crosses
# through a synchronizer, a Gray-coded FIFO pointer or a snapshot handshake,
# and is cut here. The FIFO storage is read only after the Gray pointer has
# passed its synchronizer, which holds the word still for two read clocks.
set clock_groups [list -group [get_clocks clk_core]]
foreach clock $port_clocks {
  lappend clock_groups -group [get_clocks $clock]
}
set_clock_groups -asynchronous -name async_domains {*}$clock_groups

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

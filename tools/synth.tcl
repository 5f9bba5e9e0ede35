# =============================================================================
# synth.tcl: gatesyn synthesis and timing of one design
# =============================================================================

# Run as: gatesyn tools/synth.tcl key value ..
# Keys: top, list, sdc, out, threads, define, libs, macro_libs, macros (cell
# names of the RAM macros), dont_use, stages (a folder for the steps that an
# equivalence check takes as hints). The RAM wrappers are read with their
# macro define, and the macros stay cells that the macro libraries time.

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

if {[llength $argv] % 2} {
  error "synth.tcl: arguments come as key value pairs"
}
set opt [dict create define {} threads 1 dont_use {} macro_libs {} macros {} stages {}]
foreach {key value} $argv {
  dict set opt $key $value
}
foreach key {top list out sdc libs} {
  if {![dict exists $opt $key]} {
    error "synth.tcl: missing argument $key"
  }
}
set top [dict get $opt top]
set out [dict get $opt out]
file mkdir $out

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------

# Nested -f lists are read here, as read_rtl takes files
proc read_list {path files_var incdirs_var} {
  upvar $files_var files $incdirs_var incdirs
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      read_list $nested files incdirs
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        if {[lsearch -exact $incdirs $dir] < 0} {
          lappend incdirs $dir
        }
      }
    } else {
      lappend files $line
    }
  }
}

set files {}
set incdirs {}
read_list [dict get $opt list] files incdirs

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

set_thread_count [dict get $opt threads]

# The first library sets the units, so the standard cells come before the RAMs
foreach lib [concat [dict get $opt libs] [dict get $opt macro_libs]] {
  read_liberty $lib
}

if {[llength [dict get $opt dont_use]]} {
  set_dont_use [dict get $opt dont_use]
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set read_args [list -top $top -ignore_assertions]
foreach dir $incdirs {
  lappend read_args -include $dir
}
foreach define [dict get $opt define] {
  lappend read_args -define $define
}
read_rtl {*}$read_args {*}$files

# Registers keep the polarity of the RTL, for equivalence checks
set_design_rules -same_polarity

# The crossing FIFOs and skid buffers are flop arrays with a read that does not
# wait for a clock, which a RAM macro cannot give, so they are built from
# registers up to this size. The RAM wrappers above 4,096 bits are macros.
set_memory_limit 16384

read_sdc [dict get $opt sdc]

set synth_args [list -effort medium]
if {[dict get $opt stages] ne ""} {
  lappend synth_args -stages [dict get $opt stages]
}
synthesize {*}$synth_args

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

write_netlist $out/netlist.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate > $out/estimate.rpt
report_check_types > $out/design_rules.rpt
report_checks -path_count 1 -digits 1 > $out/worst_path.rpt

# Every endpoint with negative slack, worst first, one path each
report_checks -slack_max 0 -path_count 10000 -format end -digits 1 > $out/failing_end.rpt
report_checks -slack_max 0 -path_count 200 -digits 1 > $out/failing_paths.rpt

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# One line of key=value for each item, read by the make target
set summary [open $out/summary.txt w]
puts $summary "unit=$top"

set cells [get_cells *]
set area 0.0
set macros 0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
  if {[lsearch -exact [dict get $opt macros] [get_property $cell ref_name]] >= 0} {
    incr macros
  }
}
puts $summary "cells=[llength $cells]"
puts $summary "macros=$macros"
puts $summary [format "area=%.1f" $area]
puts $summary "registers=[llength [all_registers -cells]]"

# Register ends by capturing clock, then output ports, which may belong to
# any clock
proc worst_of {summary label ends} {
  set worst 1e30
  set worst_end {}
  foreach end $ends {
    set slack [get_property $end slack_max]
    if {$slack < $worst} {
      set worst $slack
      set worst_end [get_full_name $end]
    }
  }
  if {$worst >= 1e29} {
    puts $summary "slack.$label=none"
  } else {
    puts $summary [format "slack.%s=%.1f" $label $worst]
    puts $summary "end.$label=$worst_end"
  }
}

foreach clock [all_clocks] {
  set name [get_name $clock]
  worst_of $summary $name [all_registers -clock $name -data_pins]
}
worst_of $summary outputs [all_outputs]

puts $summary [format "wns=%.1f" [worst_slack -max]]
close $summary

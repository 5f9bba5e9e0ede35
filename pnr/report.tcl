# =============================================================================
# report.tcl: routed nets, DRC and corner slacks
# =============================================================================

# Sourced at the end of the flow's final report, after extraction, with the
# routed design and its parasitics loaded. Writes pnr_summary.txt and the
# path reports into the reports folder.

proc pnr_dbu_area {box} {
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [expr {double([$box dx]) * [$box dy] / $dbu / $dbu}]
}

proc pnr_report {} {
  set reports $::env(REPORTS_DIR)
  set block   [ord::get_db_block]
  set dbu     [[ord::get_db_tech] getDbUnitsPerMicron]

  # ---------------------------------------------------------------------------
  # Area and utilization
  # ---------------------------------------------------------------------------

  set die_area  [pnr_dbu_area [$block getDieArea]]
  set core_area [pnr_dbu_area [$block getCoreArea]]

  # Hold repair names its buffers holdN
  set cell_area 0.0
  set cells 0
  set hold_buffers 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] eq "CORE_SPACER"} {
      continue
    }
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    incr cells
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
      incr hold_buffers
    }
  }

  # ---------------------------------------------------------------------------
  # Routed nets
  # ---------------------------------------------------------------------------

  # A signal net with two or more pins must have wires
  set nets 0
  set routed 0
  set unrouted {}
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] ne "NULL"} {
      incr routed
    } else {
      lappend unrouted [$net getName]
    }
  }
  set joined [design_is_routed]

  # ---------------------------------------------------------------------------
  # Design rules
  # ---------------------------------------------------------------------------

  drt::check_drc -output_file $reports/pnr_drc.rpt
  set violations 0
  if {[file exists $reports/pnr_drc.rpt]} {
    set channel [open $reports/pnr_drc.rpt r]
    foreach line [split [read $channel] "\n"] {
      if {[string match -nocase "*violation type*" $line]} {
        incr violations
      }
    }
    close $channel

    # A report with text but no violation read from it is not a pass
    if {$violations == 0 && [file size $reports/pnr_drc.rpt] > 0} {
      set violations unparsed
    }
  } else {
    set violations missing
  }

  # ---------------------------------------------------------------------------
  # Timing at each corner
  # ---------------------------------------------------------------------------

  set slacks {}
  foreach corner $::env(CORNERS) {
    dict set slacks $corner setup [worst_slack -max -corner $corner]
    dict set slacks $corner hold  [worst_slack -min -corner $corner]

    report_checks -path_delay max -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > $reports/pnr_setup_$corner.rpt
    report_checks -path_delay min -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > $reports/pnr_hold_$corner.rpt
    report_checks -path_delay max -corner $corner -slack_max 0 -group_path_count 10000 \
      -format end -digits 1 > $reports/pnr_setup_failing_$corner.rpt
    report_checks -path_delay min -corner $corner -slack_max 0 -group_path_count 10000 \
      -format end -digits 1 > $reports/pnr_hold_failing_$corner.rpt
  }

  # ---------------------------------------------------------------------------
  # Clock crossings
  # ---------------------------------------------------------------------------

  # Each crossing bound of the constraints has a path group of its own name.
  # Its endpoints are counted at the first corner, as every corner has the same
  # paths, and a path that only another exception times is not counted.
  set corners $::env(CORNERS)
  set crossings {}
  foreach group [lsort [sta::path_group_names]] {
    if {![string match crossing_* $group]} {
      continue
    }
    foreach corner $corners {
      set ends [find_timing_paths -path_group $group -corner $corner \
                  -group_path_count 1000000 -endpoint_path_count 1]
      set count 0
      set worst {}
      foreach end $ends {
        if {![$end is_path_delay]} {
          continue
        }
        incr count
        set slack [sta::time_sta_ui [$end slack]]
        if {$worst eq {} || $slack < $worst} {
          set worst $slack
        }
      }
      if {$corner eq [lindex $corners 0]} {
        dict set crossings $group paths $count
      }
      dict set crossings $group $corner $worst
    }
  }

  # A path between two clocks that no bound times is a crossing left open
  set clocks [all_clocks]
  set unbounded 0
  set unbounded_ends {}
  foreach source $clocks {
    foreach target $clocks {
      if {$source eq $target} {
        continue
      }
      foreach end [find_timing_paths -from $source -to $target -corner [lindex $corners 0] \
                     -group_path_count 1000000 -endpoint_path_count 1] {
        if {![$end is_path_delay]} {
          incr unbounded
          lappend unbounded_ends [get_full_name [[$end path] pin]]
        }
      }
    }
  }

  foreach corner $corners {
    close [open $reports/pnr_crossing_$corner.rpt w]
    foreach group [dict keys $crossings] {
      report_checks -path_group $group -path_delay max -corner $corner \
        -group_path_count 3 -digits 1 >> $reports/pnr_crossing_$corner.rpt
    }
  }

  # ---------------------------------------------------------------------------
  # Summary
  # ---------------------------------------------------------------------------

  set summary [open $reports/pnr_summary.txt w]
  puts $summary "unit=$::env(DESIGN_NAME)"
  puts $summary [format "die_area=%.1f" $die_area]
  puts $summary [format "core_area=%.1f" $core_area]
  puts $summary [format "cell_area=%.1f" $cell_area]
  puts $summary "cells=$cells"
  puts $summary "hold_buffers=$hold_buffers"
  puts $summary [format "utilization=%.1f" [expr {100.0 * $cell_area / $core_area}]]
  puts $summary "nets=$nets"
  puts $summary "routed_nets=$routed"
  puts $summary "design_is_routed=$joined"
  puts $summary "drc_violations=$violations"
  foreach corner $::env(CORNERS) {
    foreach check {setup hold} {
      puts $summary [format "slack.%s.%s=%.1f" $corner $check [dict get $slacks $corner $check]]
    }
  }
  puts $summary "clocks=[llength $clocks]"
  puts $summary "crossing.bounds=[dict size $crossings]"
  puts $summary "crossing.unbounded=$unbounded"
  dict for {group values} $crossings {
    puts $summary "crossing.$group.paths=[dict get $values paths]"
    foreach corner $corners {
      set slack [dict get $values $corner]
      if {$slack eq {}} {
        puts $summary "crossing.$group.slack.$corner=none"
      } else {
        puts $summary [format "crossing.%s.slack.%s=%.1f" $group $corner $slack]
      }
    }
  }
  close $summary

  if {[llength $unrouted]} {
    puts "Unrouted nets: [lrange $unrouted 0 19]"
  }
  if {$unbounded} {
    puts "Crossing ends without a bound: [lrange $unbounded_ends 0 19]"
  }
}

pnr_report

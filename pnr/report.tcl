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

  set cell_area 0.0
  set cells 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] eq "CORE_SPACER"} {
      continue
    }
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    incr cells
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
  # Summary
  # ---------------------------------------------------------------------------

  set summary [open $reports/pnr_summary.txt w]
  puts $summary "unit=$::env(DESIGN_NAME)"
  puts $summary [format "die_area=%.1f" $die_area]
  puts $summary [format "core_area=%.1f" $core_area]
  puts $summary [format "cell_area=%.1f" $cell_area]
  puts $summary "cells=$cells"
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
  close $summary

  if {[llength $unrouted]} {
    puts "Unrouted nets: [lrange $unrouted 0 19]"
  }
}

pnr_report

# ============================================================================
# corner_report.tcl : slack per corner, open nets and final DRC
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report_file w]
close $handle

# ----------------------------------------------------------------------------
# Worst path per corner
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "== $check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format end -digits 2 -no_line_splits >> $report_file
  }
}

# ----------------------------------------------------------------------------
# Nets without wires
# ----------------------------------------------------------------------------

set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set handle [open $report_file a]
puts $handle "== routing"
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted"
close $handle

# ----------------------------------------------------------------------------
# Design rules on the filled layout
# ----------------------------------------------------------------------------

drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# Sign-off figures of a finished block, one line per figure, for flow/check_reports.py.
# The flow's own final report merges the corners; this one times each corner on its own
# on the extracted parasitics that the final report has just loaded.
set ucs_rpt_file [file join $::env(REPORTS_DIR) ucs_signoff.rpt]
set ucs_rpt [open $ucs_rpt_file w]

# Cells on the data path between the launching and the capturing cell (clock tree excluded).
proc ucs_path_depth { path_end } {
  set pins [[$path_end path] pins]
  set start [lsearch -exact $pins [[[$path_end path] start_path] pin]]
  set end [lsearch -exact $pins [$path_end pin]]
  if { $start < 0 || $end < 0 } {
    return -1
  }
  if { $start > $end } {
    set pins [lreverse $pins]
    set start [expr { [llength $pins] - 1 - $start }]
    set end [expr { [llength $pins] - 1 - $end }]
  }
  set cells [dict create]
  foreach pin [lrange $pins [expr { $start + 1 }] [expr { $end - 1 }]] {
    dict set cells [get_full_name [$pin instance]] 1
  }
  foreach pin [list [lindex $pins $start] [lindex $pins $end]] {
    if { ![$pin is_top_level_port] } {
      dict unset cells [get_full_name [$pin instance]]
    }
  }
  return [dict size $cells]
}

# Worst path of each check at each corner, over all paths and over register-to-register ones.
foreach ucs_corner $::env(CORNERS) {
  foreach {ucs_check ucs_delay} {setup max hold min} {
    foreach ucs_scope {all reg2reg} {
      if { $ucs_scope eq "all" } {
        set ucs_ends [find_timing_paths -path_delay $ucs_delay -scenes $ucs_corner -sort_by_slack]
      } else {
        set ucs_ends [find_timing_paths -path_delay $ucs_delay -scenes $ucs_corner \
          -from [all_registers] -to [all_registers] -sort_by_slack]
      }
      if { [llength $ucs_ends] == 0 } {
        puts $ucs_rpt "ucs_slack $ucs_corner $ucs_check $ucs_scope none"
        continue
      }
      set ucs_worst [lindex $ucs_ends 0]
      set ucs_start [get_full_name [[[$ucs_worst path] start_path] pin]]
      puts $ucs_rpt [format "ucs_slack %s %s %s %s" $ucs_corner $ucs_check $ucs_scope \
        [sta::format_time [$ucs_worst slack] 1]]
      puts $ucs_rpt [format "ucs_path %s %s %s %s %s %d" $ucs_corner $ucs_check $ucs_scope \
        $ucs_start [get_full_name [$ucs_worst pin]] [ucs_path_depth $ucs_worst]]
    }
  }
}

# A signal net is routed when it has detailed-route wires; nets with one terminal need none.
set ucs_unrouted 0
set ucs_signal_nets 0
foreach ucs_net [[ord::get_db_block] getNets] {
  if { [$ucs_net isSpecial] || [$ucs_net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$ucs_net getITerms]] + [llength [$ucs_net getBTerms]] < 2 } {
    continue
  }
  incr ucs_signal_nets
  if { [$ucs_net getWire] eq "NULL" } {
    incr ucs_unrouted
  }
}
puts $ucs_rpt "ucs_nets signal $ucs_signal_nets unrouted $ucs_unrouted"
close $ucs_rpt

foreach ucs_corner $::env(CORNERS) {
  foreach ucs_delay {max min} {
    report_checks -path_delay $ucs_delay -scenes $ucs_corner -format full_clock_expanded \
      -fields {slew cap fanout} >> $ucs_rpt_file
    report_checks -path_delay $ucs_delay -scenes $ucs_corner -format full_clock_expanded \
      -from [all_registers] -to [all_registers] -fields {slew cap fanout} >> $ucs_rpt_file
  }
}

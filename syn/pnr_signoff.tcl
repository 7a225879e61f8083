# Murter-COT sign-off figures

# Open the sign-off report
# The flow's own reports give one worst slack over all corners, so the slack of
# each corner is written here, where syn/pnr_report.py reads it by corner name.
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Record whether every net is routed
puts $signoff [format "routed %s" [expr {[design_is_routed] ? "yes" : "no"}]]

# Record the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1]
    if {[llength $ends] == 0} {
      puts $signoff [format "corner %s %s none" $corner $check]
    } else {
      set slack [[[lindex $ends 0] path] slack]
      puts $signoff [format "corner %s %s %s" $corner $check [sta::format_time $slack 2]]
    }
  }
}

close $signoff
puts "Sign-off figures written to $signoff_file"

# Record the delay of each pulse gate path
# The port delays are taken off, so each figure is the gate with its port
# buffers and wires, the part that adds to the on-time of its phase.
set gate_file $::env(REPORTS_DIR)/6_pulse_gate.rpt
set gate_report [open $gate_file w]
set phases [llength [get_ports dl_eop_i*]]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set figures {}
    for {set phase 0} {$phase < $phases} {incr phase} {
      set ends [find_timing_paths -path_delay $delay -scenes $corner \
        -from [get_ports "dl_eop_i\[$phase\]"] -to [get_ports "ps_pwm_o\[$phase\]"]]
      if {[llength $ends] == 0} {
        lappend figures none
      } else {
        set path [[lindex $ends 0] path]
        set gate_delay [expr {[$path arrival] - [[$path start_path] arrival]}]
        lappend figures [sta::format_time $gate_delay 1]
      }
    }
    puts $gate_report [format "corner %s %s %s" $corner $delay [join $figures " "]]
  }
}
close $gate_report
puts "Pulse gate delays written to $gate_file"

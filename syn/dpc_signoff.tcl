# Murter-DPC sign-off figures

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

# Write the worst paths of each corner
set paths_file $::env(REPORTS_DIR)/6_worst_paths.rpt
file delete -force $paths_file
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 3 -digits 1 \
    -format full_clock_expanded >> $paths_file
  report_checks -path_delay min -scenes $corner -group_path_count 3 -digits 1 \
    -format full_clock_expanded >> $paths_file
}
puts "Worst paths written to $paths_file"

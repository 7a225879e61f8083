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

# Record the skew window of the constraints
# The layout's timing does not evaluate set_data_check, so the window is read
# from the constraint file beside this script and each phase is measured
# against it here. The flow clears SDC_FILE before this stage.
set skew_limits none
set constraint_path [file join [file dirname [info script]] mrt_top.sdc]
if {[file readable $constraint_path]} {
  set constraint_file [open $constraint_path]
  set constraint_text [read $constraint_file]
  close $constraint_file
  if {[regexp -line {^set skew_min (\S+)$} $constraint_text -> skew_min]
      && [regexp -line {^set skew_max (\S+)$} $constraint_text -> skew_max]} {
    set skew_limits "$skew_min $skew_max"
  }
}
puts $signoff "skew limits $skew_limits"

# Find the latest path of one edge, with the worst slack of its bounds
proc edge_path {corner args} {
  set late [find_timing_paths -path_delay max -scenes $corner {*}$args]
  set early [find_timing_paths -path_delay min -scenes $corner {*}$args]
  if {[llength $late] == 0 || [llength $early] == 0} {
    return {}
  }
  set late [lindex $late 0]
  set early [lindex $early 0]
  return [list [$late path] [expr {min([$late slack], [$early slack])}]]
}

# Record the edge paths of every fine pulse
# Each figure is the latest arrival at the port after the clock edge at clk_i,
# clock tree included, with the port delays left out. The gate figure is the
# end-of-pulse rise to the PWM fall alone.
set phases [llength [get_ports ps_pwm_o*]]
foreach corner $::env(CORNERS) {
  for {set phase 0} {$phase < $phases} {incr phase} {
    set pwm_port [get_ports "ps_pwm_o\[$phase\]"]
    set launch_port [get_ports "dl_launch_o\[$phase\]"]
    set eop_port [get_ports "dl_eop_i\[$phase\]"]
    set pulse_clock [get_pins [format {*g_phase\[%d\]*pulse_q*/CLK} $phase]]
    set launch_clock [get_pins [format {*g_phase\[%d\]*launch_q*/CLK} $phase]]

    if {[llength $pulse_clock] != 1 || [llength $launch_clock] != 1} {
      puts $signoff [format "pulse %s %d none" $corner $phase]
      continue
    }

    set pwm [edge_path $corner -from $pulse_clock -rise_to $pwm_port]
    set launch [edge_path $corner -from $launch_clock -rise_to $launch_port]
    set gate_ends [find_timing_paths -path_delay max -scenes $corner \
      -rise_from $eop_port -fall_to $pwm_port]
    if {[llength $pwm] == 0 || [llength $launch] == 0 || [llength $gate_ends] == 0} {
      puts $signoff [format "pulse %s %d none" $corner $phase]
      continue
    }

    set pwm_delay [[lindex $pwm 0] arrival]
    set launch_delay [[lindex $launch 0] arrival]
    set gate_path [[lindex $gate_ends 0] path]
    set gate_delay [expr {[$gate_path arrival] - [[$gate_path start_path] arrival]}]
    set slack [expr {min([lindex $pwm 1], [lindex $launch 1])}]
    puts $signoff [format "pulse %s %d pwm %s launch %s skew %s gate %s slack %s" \
      $corner $phase [sta::format_time $pwm_delay 2] [sta::format_time $launch_delay 2] \
      [sta::format_time [expr {$launch_delay - $pwm_delay}] 2] \
      [sta::format_time $gate_delay 2] [sta::format_time $slack 2]]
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

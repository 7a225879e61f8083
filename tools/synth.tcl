# Murter-COT synthesis with gatesyn
#
# Words: top, file list (paths count from its folder), SDC, output folder,
# thread count, then the Liberty files, slowest corner only.

lassign $argv top file_list sdc out_dir threads
set libs [lrange $argv 5 end]

# Read a -F file list, nested lists included
proc list_files {path} {
  set dir [file dirname [file normalize $path]]
  set chan [open $path r]
  set text [read $chan]
  close $chan
  regsub -all {/\*.*?\*/} $text {} text
  set files {}
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[string trim $line]
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      set nested [lindex $words $i]
      if {[file pathtype $nested] ne "absolute"} {
        set nested [file join $dir $nested]
      }
      lappend files {*}[list_files $nested]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "file list $path: option $word is not handled here"
    } elseif {[file pathtype $word] eq "absolute"} {
      lappend files $word
    } else {
      lappend files [file join $dir $word]
    }
  }
  return $files
}

# Libraries and cells
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design and constraints
read_rtl -top $top -ignore_assertions {*}[list_files $file_list]
set_design_rules -same_polarity
read_sdc $sdc

# Aim short of the period
# gatesyn trades all the time that its own layout estimate leaves for area, so
# paths through the nets that stay unbuffered until placement come out late
# before layout. Aiming at 92% of the period keeps 200 ps for those nets and
# for what the estimate misses, for under 0.1% more area.
set_layout_estimate -figures {aim 0.92}

# Keep the inner stages, which guide eqcheck
synthesize -stages $out_dir/stages

# Netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt

# Worst setup slack per clock group, over register inputs and output ports
set summary [open $out_dir/summary.txt w]
set total_area 0.0
set total_cells 0
foreach cell [get_cells *] {
  incr total_cells
  set total_area [expr {$total_area + [get_property $cell area]}]
}
puts $summary [format "cells %d" $total_cells]
puts $summary [format "area_um2 %.2f" $total_area]
proc worst_of {pins} {
  set worst 1e30
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}
foreach clock [all_clocks] {
  set name [get_name $clock]
  set ends [all_registers -clock $name -data_pins]
  set worst [worst_of $ends]
  if {$worst >= 1e30} {
    puts $summary [format "slack_ps %s none" $name]
  } else {
    puts $summary [format "slack_ps %s %.1f" $name $worst]
  }
}
set worst [worst_of [all_outputs]]
if {$worst >= 1e30} {
  puts $summary "slack_ps outputs none"
} else {
  puts $summary [format "slack_ps outputs %.1f" $worst]
}
close $summary

# Worst path of each clock group
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -to [all_registers -clock $name -data_pins] -path_count 1 -digits 1 \
    >> $out_dir/paths.txt
}
report_checks -to [all_outputs] -path_count 1 -digits 1 >> $out_dir/paths.txt

# Murter-COT timing constraints
#
# Times are in picoseconds, the unit of the ASAP7 libraries.

# Clocks
set core_period 2500
set ring_period 2500
set ring_count 9

create_clock -name core_clk -period $core_period [get_ports clk_i]

set ring_groups {}
for {set line 0} {$line < $ring_count} {incr line} {
  create_clock -name ring_clk_$line -period $ring_period [get_ports "dl_ring_clk_i\[$line\]"]
  lappend ring_groups -group ring_clk_$line
}

# Ring clocks among themselves
# Each ring runs from its own delay line and shares no logic with another ring.
set_clock_groups -asynchronous -name ring_domains {*}$ring_groups

# Gray count crossings into the core
# The crossings are bounded rather than cut: every bit of a Gray count must reach
# the first synchronizer stage within one ring period, so a sample sees at most
# one bit in flight and the count read is one of two adjacent values.
set_max_delay $ring_period -ignore_clock_latency \
  -from [get_clocks ring_clk_*] -to [get_clocks core_clk]

# Core into the ring domains
# Only the asynchronous reset reaches a ring domain, and it is released there by
# that domain's own reset synchronizer.
set_false_path -from [get_clocks core_clk] -to [get_clocks ring_clk_*]

# Port delays
# Inputs and outputs leave a fifth of the core period to the logic outside the
# block at the slow corner; the minimum delays keep a hold margin at the fast one.
set in_max  500
set in_min  100
set out_max 500
set out_min 50

set data_inputs [delete_from_list [all_inputs] \
  [get_ports {clk_i dl_ring_clk_i*}]]

set_input_delay  -max $in_max  -clock core_clk $data_inputs
set_input_delay  -min $in_min  -clock core_clk $data_inputs
set_output_delay -max $out_max -clock core_clk [all_outputs]
set_output_delay -min $out_min -clock core_clk [all_outputs]

# Reset input
# rst_ni is asserted asynchronously and released through a reset synchronizer
# in each domain, so no path from the pin has a fixed relation to a clock.
set_false_path -from [get_ports rst_ni]

# Reset pins before placement
# Until placement buffers them, the synchronized reset nets are single nets with
# thousands of loads, so recovery and removal are timed only in the layout.
if {[info exists ::env(MRT_STAGE)] && $::env(MRT_STAGE) eq "synth"} {
  set_false_path -to [all_registers -async_pins]
}

# End-of-pulse into the core
# dl_eop_i is asynchronous to clk_i and is read in the core only through a
# two-flop synchronizer.
set_false_path -from [get_ports dl_eop_i*] -to [all_registers -data_pins]

# End-of-pulse through the pulse gate
# The falling edge of ps_pwm_o carries the delay line's fine resolution, and the
# gate's delay adds to every on-time like the line's own insertion delay, which
# the per-line insertion offset removes. A bound of 200 ps keeps that delay a
# small, nearly equal part of the offset on every phase. The port delays are
# added back because the bound is for the gate alone.
set eop_gate_max 200
set_max_delay [expr {$eop_gate_max + $in_max + $out_max}] \
  -from [get_ports dl_eop_i*] -to [get_ports ps_pwm_o*]

# Edges of the fine on-time
# A fine pulse runs from the PWM rise (pulse_q to ps_pwm_o) to the fall that
# follows the launch (launch_q to dl_launch_o), the line and the gate, so the
# launch path minus the PWM-rise path adds to every on-time, and one offset per
# phase cannot follow it from corner to corner. Two checks per phase hold that
# difference, clock skew included, between -30 and 0 ps at each corner, so it
# moves by at most 30 ps (0.19 fine LSB) between corners. The window sits below
# zero because the PWM rise passes the gate cell, which is slower than the
# launch inverter (8 to 17 ps in the synthesized netlist). The layout's timer
# does not evaluate set_data_check, so syn/pnr_signoff.tcl reads skew_min and
# skew_max from this file by name and measures every phase against them.
set skew_min -30
set skew_max 0

# Both paths also stay between 30 and 450 ps after the edge at clk_i, clock
# tree included, far inside the output budget.
set edge_min 30
set edge_max 450

# Cut the arcs that cannot raise ps_pwm_o
# Armed falls and the line's end of pulse falls only after the pulse flop has
# cleared, so neither raises PWM. They are cut because the skew checks take the
# latest rise of ps_pwm_o and would otherwise measure these arcs.
set_false_path -fall_from [get_ports dl_eop_i*] -rise_to [get_ports ps_pwm_o*]

set phase_count [llength [get_ports ps_pwm_o*]]
for {set phase 0} {$phase < $phase_count} {incr phase} {
  set pwm_port [get_ports "ps_pwm_o\[$phase\]"]
  set launch_port [get_ports "dl_launch_o\[$phase\]"]

  # Take the flops by their clock pins, because the flow names tie cells after them
  set pulse_clock [get_pins [format {*g_phase\[%d\]*pulse_q*/CLK} $phase]]
  set launch_clock [get_pins [format {*g_phase\[%d\]*launch_q*/CLK} $phase]]
  set armed_clock [get_pins [format {*g_phase\[%d\]*armed_q*/CLK} $phase]]
  foreach clock_pin [list $pulse_clock $launch_clock $armed_clock] {
    if {[llength $clock_pin] != 1} {
      error "phase $phase: the pulse, launch and armed flops must match one clock pin each"
    }
  }

  set_false_path -from $armed_clock -rise_to $pwm_port

  # Bound both edge paths, port delays added back
  set_max_delay [expr {$edge_max + $out_max}] -from $pulse_clock -rise_to $pwm_port
  set_min_delay [expr {$edge_min + $out_min}] -from $pulse_clock -rise_to $pwm_port
  set_max_delay [expr {$edge_max + $out_max}] -from $launch_clock -rise_to $launch_port
  set_min_delay [expr {$edge_min + $out_min}] -from $launch_clock -rise_to $launch_port

  # Bound the launch against the PWM rise
  # Synthesis splits the pulse gate into two cells to meet these checks, so
  # they are left out of synthesis, which keeps the gate one cell.
  if {![info exists ::env(MRT_STAGE)] || $::env(MRT_STAGE) ne "synth"} {
    set_data_check -rise_from $pwm_port -rise_to $launch_port -setup [expr {-$skew_max}]
    set_data_check -rise_from $launch_port -rise_to $pwm_port -setup $skew_min
  }
}

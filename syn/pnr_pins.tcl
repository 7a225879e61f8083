# Pin placement hook

# Keep the pins of each phase together
# The launch and the PWM rise of a phase are held to a narrow skew, and the
# end of pulse passes the gate, so their three pins go side by side to keep the
# flops, the gate and the port buffers of a phase in one spot.
set phase_count [llength [get_ports ps_pwm_o*]]
for {set phase 0} {$phase < $phase_count} {incr phase} {
  set_io_pin_constraint -group -order -pin_names \
    [list "ps_pwm_o\[$phase\]" "dl_launch_o\[$phase\]" "dl_eop_i\[$phase\]"]
}

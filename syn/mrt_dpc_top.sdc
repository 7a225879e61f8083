# Murter-DPC timing constraints
#
# Times are in picoseconds, the unit of the ASAP7 libraries.

# Clock
set core_period 2500
create_clock -name core_clk -period $core_period [get_ports clk_i]

# Port delays
# Inputs and outputs leave a fifth of the period to the logic outside the block
# at the slow corner; the minimum delays keep a hold margin at the fast one.
set in_max  500
set in_min  100
set out_max 500
set out_min 50

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay  -max $in_max  -clock core_clk $data_inputs
set_input_delay  -min $in_min  -clock core_clk $data_inputs
set_output_delay -max $out_max -clock core_clk [all_outputs]
set_output_delay -min $out_min -clock core_clk [all_outputs]

# Reset input
# rst_ni is asserted asynchronously and released through the reset
# synchronizer, so no path from the pin has a fixed relation to the clock.
set_false_path -from [get_ports rst_ni]

# Reset pins before placement
# Until placement buffers it, the synchronized reset is one net with thousands
# of loads, so recovery and removal are timed only in the layout.
if {[info exists ::env(MRT_STAGE)] && $::env(MRT_STAGE) eq "synth"} {
  set_false_path -to [all_registers -async_pins]
}

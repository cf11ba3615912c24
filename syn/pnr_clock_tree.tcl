# Sourced before the clock tree is built, after placement has buffered the
# reset net, so from here on every stage and the sign-off report time the
# recovery and removal checks.
set ::sta_recovery_removal_checks_enabled 1

# Port delays from the clock tree on
# The registers of the neighbours that drive the inputs and take the outputs
# are taken to sit at the end of a clock tree like the block's own, at the
# depth of the reset synchronizer's last register, an ungated register of
# this block. Every port delay of kp_top.sdc is therefore moved from the ideal
# clock edge to the clock pin of that register, so that the neighbours'
# launch and capture edges carry its propagated latency at each corner.
#
# The virtual clock clk_io carried one fixed source latency for both corners
# instead. The tree's latency at the fast corner is about 60 % of that at
# the slow one, so no one figure fitted both: the inputs took hold delay
# lines of over 600 ps at the slow corner, and the KP4 layout then failed
# setup on them (doc/implementation.rst, Layout).
#
# The values are the port budget of kp_top.sdc. The skew between a
# neighbour's register and this one is taken as zero.
set port_delay_max 600
set input_delay_min 50
set output_delay_min -50

set reference [get_pins -quiet {u_reset_sync.g_stage\[1\].sync_q*/CLK}]
if {[llength $reference] != 1} {
  error "port delays: [llength $reference] clock pins match the reset synchronizer's last register, not one"
}

set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend data_inputs $port
  }
}

unset_input_delay -clock [get_clocks clk_io] $data_inputs
delete_clock [get_clocks clk_io]
unset_output_delay -clock [get_clocks clk] [all_outputs]

set_input_delay -max $port_delay_max -clock [get_clocks clk] -reference_pin $reference $data_inputs
set_input_delay -min $input_delay_min -clock [get_clocks clk] -reference_pin $reference $data_inputs
set_output_delay -max $port_delay_max -clock [get_clocks clk] -reference_pin $reference [all_outputs]
set_output_delay -min $output_delay_min -clock [get_clocks clk] -reference_pin $reference [all_outputs]

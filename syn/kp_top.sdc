# times in ps, the unit of the ASAP7 libraries

set clock_period 3000

# port budget
# Every port is synchronous to clk. The MAC, host and register neighbours are
# taken to use a fifth of the cycle outside the block (600 ps), leaving 2.4 ns
# for logic between a port and the first or last register inside. An input's
# minimum of 50 ps is the clock-to-output of the neighbour's flip-flop at the
# fast corner. An output's minimum is negative: the neighbour's register is
# given a hold requirement of 50 ps with no delay in front of it, so every
# output must stay stable until 50 ps after the edge, the same budget as the
# inputs.
set port_delay_max 600
set input_delay_min 50
set output_delay_min -50

# port loads
# Each input is driven by an x2 buffer of the library, and each output drives
# 4 fF, about four buffer inputs and a short wire into the neighbour.
set port_driver BUFx2_ASAP7_75t_R
set port_load 4

create_clock -name clk -period $clock_period [get_ports clk]

# neighbours
# The registers that drive the inputs and take the outputs sit at the end of
# clock trees of their own. Until the block's own tree exists, the inputs
# refer to a virtual copy of clk and the outputs to clk itself, both ideal.
# From the clock tree on, the layout moves every port delay to the clock pin
# of one register of the block (pnr_clock_tree.tcl), so that the neighbours'
# edges carry the tree's latency at each corner.
create_clock -name clk_io -period $clock_period

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# reset
# At the top, rst_n only clears the reset synchronizer, whose two flip-flops
# retime its release to clk, so no path from the port is timed. It still has
# port delays like every other input. A unit that is built alone takes its
# reset from that synchronizer, a register, so there rst_n is timed.
set reset_sync [get_cells -quiet u_reset_sync*]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_n]
}

# q-channel request
# qreqn comes from the clock controller, which is not synchronous to clk, and
# only enters the two-register synchronizer in the power unit.
set qreqn_port [get_ports -quiet qreqn]
if {[llength $qreqn_port] > 0} {
  set_false_path -from $qreqn_port
}

# q-channel activity
# qactive goes to the same clock controller and is driven without a clock, so
# that a register access or a credit return can wake a stopped block. The
# controller synchronizes it, so the path from the inputs and the busy flags
# to the port is not timed against clk.
set qactive_port [get_ports -quiet qactive]
if {[llength $qactive_port] > 0} {
  set_false_path -to $qactive_port
}

# scan enable
# scan_en only holds the clock gates open for a scan shift, and is tied low in
# function mode, so function-mode timing takes it as the constant 0: the gates
# are then timed on their functional enables alone, and the scan shift, whose
# timing is its own mode, is not timed here.
set scan_en_port [get_ports -quiet scan_en]
if {[llength $scan_en_port] > 0} {
  set_case_analysis 0 $scan_en_port
}

set_input_delay -max $port_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]


# design rules
# The library limits slew to 320 ps on every pin. Stating it on the design
# makes synthesis buffer wide nets itself, so that its timing reports are not
# dominated by nets that only layout would repair.
set_max_transition 320 [current_design]

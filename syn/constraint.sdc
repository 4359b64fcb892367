# =============================================================================
# constraint.sdc : 400 MHz core clock and port delays
# =============================================================================

# The whole block, or one unit alone for make pnr
current_design $::env(DESIGN_NAME)

set clk_name      core_clock
set clk_port_name clk_i
# ASAP7 cells time in picoseconds
set clk_period    2500

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
# Hold compares a launch and a capture on the same edge, so jitter does not
# count, and after clock tree synthesis the skew is in the propagated clocks.
# Hold keeps 20 ps for on-chip variation.
set_clock_uncertainty -setup 50 [get_clocks $clk_name]
set_clock_uncertainty -hold  20 [get_clocks $clk_name]

# =============================================================================
# Port times
# =============================================================================
# Port delays are counted from the clock at a register of the block, which
# stands for the register at the other end in a neighbouring unit on the same
# balanced tree. After clock tree synthesis the port clock edge is ideal while
# every register sees the tree's insertion delay, so delays counted from the
# port would skew every input path by the whole tree delay.
set clk_reference [lindex [all_registers -clock_pins] 0]

# A net between two layout runs has one boundary time, written by
# syn/port_budget.py for the run. The sender must deliver by that time and the
# receiver has the rest of the cycle. Ports of tnl_top arrive at 750 ps and
# are needed 750 ps before the edge.
set port_time [dict create]
if {[info exists ::env(TNL_PORT_BUDGET)] && $::env(TNL_PORT_BUDGET) ne ""} {
  source $::env(TNL_PORT_BUDGET)
}
set external_arrival  750
set external_required [expr {$clk_period - 750}]

# Largest hold of the flow's flip-flops in the BC library (DFFASRHQNx1, 34.6 ps)
set flop_hold 35

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set input_groups  [dict create]
set output_groups [dict create]
foreach port $data_inputs {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  set time $external_arrival
  if {[dict exists $port_time $name]} { set time [dict get $port_time $name] }
  dict lappend input_groups $time $port
}
foreach port [all_outputs] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  set time $external_required
  if {[dict exists $port_time $name]} { set time [dict get $port_time $name] }
  dict lappend output_groups $time $port
}

# Setup, from the boundary time of each net
dict for {time ports} $input_groups {
  set_input_delay -max $time -clock $clk_name -reference_pin $clk_reference $ports
}
dict for {time ports} $output_groups {
  set_output_delay -max [expr {$clk_period - $time}] -clock $clk_name -reference_pin $clk_reference \
    $ports
}
set_input_delay -max $external_arrival -clock $clk_name -reference_pin $clk_reference [get_ports rst_ni]

# Hold. A sender must hold its output for a flip-flop's hold after the edge,
# even when the net runs straight from its register into one of the
# receiver's, so the sender's minimum output delay is minus that hold. The
# receiver then counts on the hold and its uncertainty, which the sender met.
set hold_arrival [expr {$flop_hold + 20}]
set_input_delay  -min $hold_arrival -clock $clk_name -reference_pin $clk_reference [all_inputs -no_clocks]
set_output_delay -min [expr {-$flop_hold}] -clock $clk_name -reference_pin $clk_reference [all_outputs]

# =============================================================================
# Port drive and load
# =============================================================================
# An input is driven by a gate or register of the neighbouring unit and an
# output drives a few gate inputs there, so both take an x2 buffer's drive and
# about four gate inputs of 0.6 fF with their wire. Without them the ports
# would switch in no time and hide their share of the boundary delay.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3 [all_outputs]

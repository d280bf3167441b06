# Puelo-PTR unit constraints
# Times in picoseconds, loads in femtofarads (ASAP7 library units)

# Unit ports get the top-level port budget. Most unit outputs are registered, so
# this is conservative for them and about right for the few combinational ones.
set input_delay_max 375
set input_delay_min 20
set output_delay_max 375
set output_delay_min -10

# Clock
create_clock -name clk -period 1876 [get_ports clk]

# Allow 25 ps of period jitter and 35 ps of skew until the clock tree is built.
# Hold sees the skew only, because jitter is common to launch and capture. The
# layout replaces both figures once the tree exists (syn/clock_tree_uncertainty.tcl).
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 35 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Count port delays from the clock at a register of this unit
#
# The neighbouring units sit on the same clock tree and register at its insertion
# delay, so after the tree is built the port delays are given against the clock at
# one of this unit's own registers, the first by name. Before the tree is built
# that arrival is the ideal edge.
set port_reference {}
if {!([info exists pl_before_placement] && $pl_before_placement)} {
  set clock_pins [all_registers -edge_triggered -clock_pins]
  if {[llength $clock_pins] == 0} {
    error "pl_unit.sdc: no register clock pin to refer the port delays to"
  }
  set port_reference [get_pins [lindex [lsort [lmap pin $clock_pins {get_full_name $pin}]] 0]]
}
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
if {$port_reference eq {}} {
  set_input_delay -clock clk -max $input_delay_max $data_inputs
  set_input_delay -clock clk -min $input_delay_min $data_inputs
  set_output_delay -clock clk -max $output_delay_max [all_outputs]
  set_output_delay -clock clk -min $output_delay_min [all_outputs]
} else {
  set_input_delay -clock clk -max $input_delay_max -reference_pin $port_reference $data_inputs
  set_input_delay -clock clk -min $input_delay_min -reference_pin $port_reference $data_inputs
  set_output_delay -clock clk -max $output_delay_max -reference_pin $port_reference [all_outputs]
  set_output_delay -clock clk -min $output_delay_min -reference_pin $port_reference [all_outputs]
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# A unit's rst_n comes from the reset synchronizer's register and is timed like
# any input. Before placement it is one unbuffered net to every register, so
# synthesis times data pins only.
if {[info exists pl_before_placement] && $pl_before_placement} {
  set_false_path -to [all_registers -async_pins]
}

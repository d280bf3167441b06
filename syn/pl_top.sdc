# Puelo-PTR top-level constraints
# Times in picoseconds, loads in femtofarads (ASAP7 library units)

# Port budgets against the neighbouring blocks, which register at their edge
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

# Count port delays from the clock at a register of this block
#
# A neighbouring block on the same clock tree launches and captures at the tree's
# insertion delay, not at the clock port. The port delays are therefore given
# against the clock as it arrives at the last stage of the reset synchronizer,
# which stands for any register of the tree, at every corner. Before the tree is
# built that arrival is the ideal edge, so synthesis and placement see the same
# budgets as before.
set port_reference {}
if {!([info exists pl_before_placement] && $pl_before_placement)} {
  set port_reference [get_pins -quiet {u_reset_sync.stage2_q*/CLK}]
  if {[llength $port_reference] != 1} {
    error "pl_top.sdc: expected one clock pin of u_reset_sync.stage2_q, found [llength $port_reference]"
  }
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

# The reset input is asynchronous to clk and reaches only the clear pins of the
# reset synchronizer, which resolves its release, so no path from it is timed.
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset is one unbuffered net to every
# register, so synthesis times data pins only. Layout buffers the net and
# times its recovery and removal.
if {[info exists pl_before_placement] && $pl_before_placement} {
  set_false_path -to [all_registers -async_pins]
}

# Timing constraints of ucs_element and ucs_fabric16 for the stock OpenROAD flow on ASAP7.
# Units are the ASAP7 library's: picoseconds and femtofarads. Every data pin of both blocks
# goes straight into a flop or comes straight from one (specification, section "Pins").

# 500 MHz, the target clock of the element and of the fabric (the flow reads clk_period).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk]

# Allowance for the board clock's cycle-to-cycle jitter; hold is checked against one edge.
set_clock_uncertainty -setup 50 [get_clocks clk]

# Half of the cycle belongs to the neighbour and the link: its clock-to-output and the
# wire to our pin on inputs, the wire and its setup time on outputs.
set ucs_io_max [expr { $clk_period / 2 }]
# The neighbour is an element, or a port controller built to the same budget, on the same
# board clock, with outputs straight from flops: its earliest output change trails the edge
# at its clock pin by its clock tree and a clock-to-output, about 120 ps for this block at the
# fast corner. 100 ps keeps a margin below that. Our outputs assume a receiver with no hold
# time on a zero-length link.
set ucs_in_min 100
set ucs_out_min 0

# The neighbour drives each input with a 2x buffer, the platform's default port buffer.
set ucs_driver BUFx2_ASAP7_75t_R
# Each output sees four buffer inputs, the load the platform assumes in synthesis.
set ucs_out_load 3.9

set ucs_data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $ucs_io_max -clock clk $ucs_data_inputs
set_input_delay -min $ucs_in_min -clock clk $ucs_data_inputs
set_driving_cell -lib_cell $ucs_driver $ucs_data_inputs
set_output_delay -max $ucs_io_max -clock clk [all_outputs]
set_output_delay -min $ucs_out_min -clock clk [all_outputs]
set_load $ucs_out_load [all_outputs]

# rst_n is released synchronously by the integrator, so it has the same budget as a data
# input and its release is checked by recovery and removal. It fans out to every control
# flop and is one unbuffered net until placement builds its buffer tree, so it is
# constrained only on a placed design. The flow reads this file again before clock tree
# synthesis (PRE_CTS_TCL), and every stage from there on carries the reset constraints.
proc ucs_design_is_placed {} {
  if { [info commands ord::get_db_block] eq "" } {
    return 1
  }
  set block [ord::get_db_block]
  if { $block eq "NULL" } {
    return 1
  }
  foreach inst [$block getInsts] {
    if { [$inst isPlaced] } {
      return 1
    }
  }
  return 0
}

if { [ucs_design_is_placed] } {
  set_input_delay -max $ucs_io_max -clock clk [get_ports rst_n]
  set_input_delay -min $ucs_in_min -clock clk [get_ports rst_n]
  set_driving_cell -lib_cell $ucs_driver [get_ports rst_n]
}

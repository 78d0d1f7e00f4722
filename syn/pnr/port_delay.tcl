# Port delays before clock tree synthesis

# Time the reset port once placement has buffered its net, with the same
# share of the period and the same drive as the data inputs.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set reset_period [get_property [get_clocks clk_i] period]
  set_input_delay -max [expr {$reset_period * 0.2}] -clock clk_i $reset_port
  set_input_delay -min 20 -clock clk_i $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
  puts "port_delay: rst_ni timed from [expr {$reset_period * 0.2}] ps (max) and 20 ps (min)"
}

# Time the data ports from a register clock pin
# The registers that drive and sample a unit's ports in the whole block sit on
# the same clock tree, so the port delays count from the clock as it reaches
# a register of this block. Counted from the ideal edge, every input would
# need hold buffers for the whole insertion delay of the tree.
set port_reference [lindex [all_registers -clock_pins] 0]
if {[llength $port_reference] > 0} {
  set port_period [get_property [get_clocks clk_i] period]
  set port_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_name $port] ne "rst_ni"} {
      lappend port_inputs $port
    }
  }
  set port_max [expr {$port_period * 0.2}]
  set_input_delay -max $port_max -clock clk_i -reference_pin $port_reference $port_inputs
  set_input_delay -min 20 -clock clk_i -reference_pin $port_reference $port_inputs
  set_output_delay -max $port_max -clock clk_i -reference_pin $port_reference [all_outputs]
  set_output_delay -min 20 -clock clk_i -reference_pin $port_reference [all_outputs]
  puts "port_delay: data ports timed from [get_full_name $port_reference]"
}

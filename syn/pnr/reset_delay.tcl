# Reset port delays

# Time the reset port once placement has buffered its net, with the same
# share of the period and the same drive as the data inputs.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set reset_period [get_property [get_clocks clk_i] period]
  set_input_delay -max [expr {$reset_period * 0.2}] -clock clk_i $reset_port
  set_input_delay -min 20 -clock clk_i $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
  puts "reset_delay: rst_ni timed from [expr {$reset_period * 0.2}] ps (max) and 20 ps (min)"
}

# Layout constraints

# Times are in ps and loads in fF, the units of the first standard-cell
# Liberty file. The same file serves the whole block and each unit alone.

# Core clock
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]
set_clock_transition 20 [get_clocks clk_i]

# Data ports
# rst_ni gets its port delays from port_delay.tcl once placement has
# buffered the reset net. Timed here, it would be one cell driving every
# flop, and repair would size logic for a path that the tree replaces.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Port delays
# Logic outside the block keeps a fifth of the period on each side.
set port_delay_max [expr {$clock_period * 0.2}]
set port_delay_min 20
set_input_delay -max $port_delay_max -clock clk_i $data_inputs
set_input_delay -min $port_delay_min -clock clk_i $data_inputs
set_output_delay -max $port_delay_max -clock clk_i $data_outputs
set_output_delay -min $port_delay_min -clock clk_i $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# Strap inputs
# A lane group or RS bank laid out alone sees its position (lg_id_i) as a
# port, where the top level ties it to a constant. Paths from it are false,
# so that no logic is sized for a strap that never toggles.
set strap_inputs [get_ports -quiet lg_id_i*]
if {[llength $strap_inputs] > 0} {
  set_false_path -from $strap_inputs
}

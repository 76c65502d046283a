# Router constraints

# Mesh clock at 425 MHz, in ps as the ASAP7 libraries are
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# Link budget
# Every link, credit and congestion wire leaves the sender from a flop within send_max of the clock edge
# and crosses to the neighbour (or between router and interface) within wire_max, so an
# input sees send_max + wire_max and an output must be out within send_max.
set send_max 250
set wire_max 500
set send_min 20

# Unit budget
# A unit laid out alone has ports that are not ports of the block. Each of them is given a
# quarter of the cycle outside the unit on either side, which leaves half the cycle for a
# path that runs through the unit from port to port.
set unit_outside [expr {0.25 * $clock_period}]

# Default every other port to the unit budget
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $unit_outside -clock clk $data_inputs
set_input_delay -min $send_min -clock clk $data_inputs
set_output_delay -max $unit_outside -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# Links to the neighbours and to the interface
set link_inputs [get_ports -quiet {s_flit_* m_credit_* m_congestion*}]
set link_outputs [get_ports -quiet {m_flit_* s_credit_* s_congestion*}]
if {[llength $link_inputs]} {
  set_input_delay -max [expr {$send_max + $wire_max}] -clock clk $link_inputs
}
if {[llength $link_outputs]} {
  set_output_delay -max [expr {$clock_period - $send_max}] -clock clk $link_outputs
}

# Mesh reset and threshold come from flops, coordinates from tie cells
set static_inputs [get_ports -quiet {rst_n cfg_threshold* node_x* node_y*}]
if {[llength $static_inputs]} {
  set_input_delay -max [expr {$send_max + $wire_max}] -clock clk $static_inputs
}

# Drive and load
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

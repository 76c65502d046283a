# Network interface constraints

# Mesh and tile clocks at 425 MHz, in ps as the ASAP7 libraries are
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set tile_clock [get_ports -quiet tile_clk]
if {[llength $tile_clock]} {
  create_clock -name tile_clk -period $clock_period $tile_clock
}

# Port reference
# The router's and the tile's flops see their clock as late as this unit's own flops do, so
# every port delay is taken from the clock at one of the unit's flops in the same domain
# rather than from the ideal edge. The two are the same until the clock tree is built.
# After it, a port-fed flop would otherwise miss hold by the whole insertion delay.
proc mar_port_clock {clock} {
  set timing [list -clock $clock]
  set sinks [all_registers -clock $clock -edge_triggered -clock_pins]
  if {[llength $sinks]} {
    lappend timing -reference_pin [lindex [lsort [lmap pin $sinks {get_full_name $pin}]] 0]
  }
  return $timing
}
set mesh_clock [mar_port_clock clk]

# Link budget
# Every link and credit wire leaves the sender from a flop within send_max of the clock edge
# and crosses to the router within wire_max, so an input sees send_max + wire_max and an
# output must be out within send_max.
set send_max 250
set wire_max 500
set send_min 20

# Tile and APB budget
# The tile's AXI ports and the APB bus are taken to use 40% of the cycle outside the
# interface on either side.
set outside [expr {0.4 * $clock_period}]

# Unit budget
# A unit laid out alone has ports that are not ports of the block. Each of them is given a
# quarter of the cycle outside the unit on either side, which leaves half the cycle for a
# path that runs through the unit from port to port.
set unit_outside [expr {0.25 * $clock_period}]

# Split the data ports between the two clocks
set tile_inputs {}
set tile_outputs {}
if {[llength $tile_clock]} {
  set tile_inputs [get_ports -quiet -filter "direction == input" {tile_rst_n s_axi_* m_axi_*}]
  set tile_outputs [get_ports -quiet -filter "direction == output" {s_axi_* m_axi_*}]
}
set tile_names {}
foreach port [concat $tile_inputs $tile_outputs] {
  lappend tile_names [get_full_name $port]
}
set mesh_inputs {}
set mesh_outputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk" && $name ne "tile_clk" && [lsearch -exact $tile_names $name] < 0} {
    lappend mesh_inputs $port
  }
}
foreach port [all_outputs] {
  if {[lsearch -exact $tile_names [get_full_name $port]] < 0} {
    lappend mesh_outputs $port
  }
}

# Default the mesh-side ports to the unit budget
set_input_delay -max $unit_outside {*}$mesh_clock $mesh_inputs
set_input_delay -min $send_min {*}$mesh_clock $mesh_inputs
set_output_delay -max $unit_outside {*}$mesh_clock $mesh_outputs
set_output_delay -min 0 {*}$mesh_clock $mesh_outputs

# APB bus and interrupt
set apb_inputs [get_ports -quiet -filter "direction == input" s_apb_*]
set apb_outputs [get_ports -quiet {s_apb_p*data s_apb_pready s_apb_pslverr irq} -filter "direction == output"]
if {[llength $apb_inputs]} {
  set_input_delay -max $outside {*}$mesh_clock $apb_inputs
}
if {[llength $apb_outputs]} {
  set_output_delay -max $outside {*}$mesh_clock $apb_outputs
}

# Tile ports run on the tile clock
if {[llength $tile_clock]} {
  set tile_timing [mar_port_clock tile_clk]
  set_input_delay -max $outside {*}$tile_timing $tile_inputs
  set_input_delay -min $send_min {*}$tile_timing $tile_inputs
  set_output_delay -max $outside {*}$tile_timing $tile_outputs
  set_output_delay -min 0 {*}$tile_timing $tile_outputs
}

# Local link to the router
# Only the block and its local link unit own the link ports. The reorder buffer and the target
# use the same names on their side of the local link unit, which registers them, so laid out
# alone they keep the unit budget.
set link_inputs {}
set link_outputs {}
set unit_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "mar_ni"}]
if {$unit_name eq "mar_ni" || $unit_name eq "mar_ni_port"} {
  set link_inputs [get_ports -quiet {s_flit_* m_credit_*}]
  set link_outputs [get_ports -quiet {m_flit_* s_credit_* cfg_threshold*}]
}
if {[llength $link_inputs]} {
  set_input_delay -max [expr {$send_max + $wire_max}] {*}$mesh_clock $link_inputs
}
if {[llength $link_outputs]} {
  set_output_delay -max [expr {$clock_period - $send_max}] {*}$mesh_clock $link_outputs
}

# Mesh reset comes from a flop, coordinates from tie cells
set static_inputs [get_ports -quiet {rst_n node_x* node_y*}]
if {[llength $static_inputs]} {
  set_input_delay -max [expr {$send_max + $wire_max}] {*}$mesh_clock $static_inputs
}

# Clock crossing
# The two clocks are asynchronous, and every path between them is a Gray pointer, a
# handshake flag or a reset into a synchronizer, or FIFO data that the reader takes two
# synchronizer stages after the pointer. Each is held to one period without clock skew, so
# a pointer's bits arrive within one cycle of each other and data settles before it is read.
# Hold between the clocks has no meaning and is not checked.
if {[llength $tile_clock]} {
  set_max_delay -ignore_clock_latency $clock_period -from [get_clocks clk] -to [get_clocks tile_clk]
  set_max_delay -ignore_clock_latency $clock_period -from [get_clocks tile_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tile_clk]
  set_false_path -hold -from [get_clocks tile_clk] -to [get_clocks clk]
}

# Drive and load
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [concat $mesh_inputs $tile_inputs]
set_load 2.0 [all_outputs]

# Network interface constraints

# Mesh and tile clocks at 425 MHz, in ps as the ASAP7 libraries are
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set tile_clock [get_ports -quiet tile_clk]
if {[llength $tile_clock]} {
  create_clock -name tile_clk -period $clock_period $tile_clock
}

# Name the design, as the layout flow and syn/synth.sh do for a unit laid out alone
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "mar_ni"}]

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
set tile_timing {}
if {[llength $tile_clock]} {
  set tile_timing [mar_port_clock tile_clk]
}

# Link budget
# Every port toward the router leaves the sender from a flop within send_max of the clock
# edge and crosses within wire_max, so an input sees send_max + wire_max and an output must
# be out within send_max. No port changes earlier than send_min after the edge, on either
# side.
set send_max 250
set wire_max 500
set send_min 20
set link_arrival [expr {$send_max + $wire_max}]

# Tile and APB budget
# The tile's AXI ports and the APB bus are taken to use 40% of the cycle outside the
# interface on either side.
set outside [expr {0.4 * $clock_period}]

# Unit budget
# A unit laid out alone has ports that are not ports of the block. Each of them is given a
# quarter of the cycle outside the unit on either side, which leaves half the cycle for a
# path that runs through the unit from port to port.
set unit_outside [expr {0.25 * $clock_period}]

# Take every port that a pattern names, in one direction. A pattern that names no port of
# that direction is an error, so a renamed port cannot fall back to the unit budget.
set budgeted [dict create]
proc mar_ports {direction patterns} {
  set ports {}
  foreach pattern $patterns {
    set matched [get_ports -quiet -filter "direction == $direction" $pattern]
    if {![llength $matched]} {
      error "$::design: no $direction port matches $pattern"
    }
    foreach port $matched {
      lappend ports $port
      dict set ::budgeted [get_full_name $port] 1
    }
  }
  return $ports
}

# Give inputs their arrival after the edge of a clock
proc mar_input {timing arrival patterns} {
  set ports [mar_ports input $patterns]
  set_input_delay -max $arrival {*}$timing $ports
  set_input_delay -min $::send_min {*}$timing $ports
}

# Give outputs the time after the edge by which they must be out
proc mar_output {timing departure patterns} {
  set ports [mar_ports output $patterns]
  set_output_delay -max [expr {$::clock_period - $departure}] {*}$timing $ports
  set_output_delay -min [expr {-$::send_min}] {*}$timing $ports
}

# Split the data ports between the two clocks
set tile_inputs {}
set tile_outputs {}
if {[llength $tile_clock]} {
  set tile_inputs [mar_ports input {tile_rst_n s_axi_* m_axi_*}]
  set tile_outputs [mar_ports output {s_axi_* m_axi_*}]
}
set mesh_inputs {}
set mesh_outputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk" && $name ne "tile_clk" && ![dict exists $budgeted $name]} {
    lappend mesh_inputs $port
  }
}
foreach port [all_outputs] {
  if {![dict exists $budgeted [get_full_name $port]]} {
    lappend mesh_outputs $port
  }
}

# Default the mesh-side ports to the unit budget
set_input_delay -max $unit_outside {*}$mesh_clock $mesh_inputs
set_input_delay -min $send_min {*}$mesh_clock $mesh_inputs
set_output_delay -max $unit_outside {*}$mesh_clock $mesh_outputs
set_output_delay -min [expr {-$send_min}] {*}$mesh_clock $mesh_outputs

# Tile ports run on the tile clock
if {[llength $tile_clock]} {
  set_input_delay -max $outside {*}$tile_timing $tile_inputs
  set_input_delay -min $send_min {*}$tile_timing $tile_inputs
  set_output_delay -max $outside {*}$tile_timing $tile_outputs
  set_output_delay -min [expr {-$send_min}] {*}$tile_timing $tile_outputs
}

# Block ports and the units that own them
# The reorder buffer and the target name their side of the local link unit as the block
# names the local link, but that unit registers those signals, so they keep the unit budget.
# The register block counts ejected flits from the block's flit inputs, so those ports of it
# see the link arrival. The mesh reset and the copy of it one stage ahead leave flops of the
# synchronizer, and the coordinates come from tie cells.
set apb_departure [expr {$clock_period - $outside}]
switch -- $design {
  mar_ni {
    mar_input $mesh_clock $link_arrival {s_flit_* m_credit_*}
    mar_output $mesh_clock $send_max {m_flit_* s_credit_*}
    mar_input $mesh_clock $link_arrival {link_word_corrected link_replay_requested link_word_uncorrectable
      link_failed link_fail_event link_expected_seq link_inject_done link_reverse_uncorrectable}
    mar_output $mesh_clock $send_max {cfg_threshold cfg_link_fail_threshold cfg_inject_arm cfg_inject_bit_a
      cfg_inject_bit_b cfg_inject_two}
    mar_input $mesh_clock $outside {s_apb_*}
    mar_output $mesh_clock $apb_departure {s_apb_prdata s_apb_pready s_apb_pslverr irq}
    mar_input $mesh_clock $link_arrival {rst_n rst_ahead_n node_x node_y}
  }
  mar_ni_port {
    mar_input $mesh_clock $link_arrival {s_flit_* m_credit_* rst_n}
    mar_output $mesh_clock $send_max {m_flit_* s_credit_*}
  }
  mar_regs {
    mar_input $mesh_clock $link_arrival {link_word_corrected link_replay_requested link_word_uncorrectable
      link_failed link_fail_event link_expected_seq link_inject_done link_reverse_uncorrectable}
    mar_output $mesh_clock $send_max {cfg_threshold cfg_link_fail_threshold cfg_inject_arm cfg_inject_bit_a
      cfg_inject_bit_b cfg_inject_two}
    mar_input $mesh_clock $link_arrival {ej_valid ej_class ej_head}
    mar_input $mesh_clock $outside {s_apb_*}
    mar_output $mesh_clock $apb_departure {s_apb_prdata s_apb_pready s_apb_pslverr irq}
    mar_input $mesh_clock $link_arrival {rst_n rst_ahead_n node_x node_y}
  }
  mar_cdc -
  mar_qos -
  mar_ni_rob {
    mar_input $mesh_clock $link_arrival {rst_n}
  }
  mar_ni_req -
  mar_ni_req_rd -
  mar_ni_req_wr -
  mar_ni_tgt {
    mar_input $mesh_clock $link_arrival {rst_n node_x node_y}
  }
  default {
    error "$design: no port rules for this design"
  }
}

# Fail on a block port without a budget of its own
if {$design eq "mar_ni"} {
  set missing {}
  foreach port [concat $mesh_inputs $mesh_outputs] {
    if {![dict exists $budgeted [get_full_name $port]]} {
      lappend missing [get_full_name $port]
    }
  }
  if {[llength $missing]} {
    error "$design: [llength $missing] ports without a budget ([lrange $missing 0 3])"
  }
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

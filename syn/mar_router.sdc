# Router constraints

# Mesh clock at 425 MHz, in ps as the ASAP7 libraries are
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# Name the design, as the layout flow and syn/synth.sh do for a unit laid out alone
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "mar_router"}]

# Port reference
# The neighbour's flops see the clock as late as this unit's own flops do, so every port
# delay is taken from the clock at one of the unit's flops rather than from the ideal edge.
# The two are the same until the clock tree is built. After it, a port-fed flop would
# otherwise miss hold by the whole insertion delay.
set mesh_clock [list -clock clk]
set mesh_sinks [all_registers -clock clk -edge_triggered -clock_pins]
if {[llength $mesh_sinks]} {
  lappend mesh_clock -reference_pin [lindex [lsort [lmap pin $mesh_sinks {get_full_name $pin}]] 0]
}

# Link budget
# Every block port leaves the sender from a flop within send_max of the clock edge and
# crosses to the neighbour (or between router and interface) within wire_max, so an input
# sees send_max + wire_max and an output must be out within send_max. No port changes
# earlier than send_min after the edge, on either side.
set send_max 250
set wire_max 500
set send_min 20
set link_arrival [expr {$send_max + $wire_max}]

# Unit budget
# A unit laid out alone has ports that are not ports of the block. Each of them is given a
# quarter of the cycle outside the unit on either side, which leaves half the cycle for a
# path that runs through the unit from port to port.
set unit_outside [expr {0.25 * $clock_period}]

# Decode split
# A link word is decoded and corrected in the cycle it arrives, and the input port writes
# the flit into its VC buffer in the same cycle, so the receiver and the input port share
# the 1,603 ps after the link arrival. The split leaves each unit about the same margin
# when it is synthesized alone. The corrected payload leaves the receiver by 1,560 ps. Valid,
# VC, head and tail also pass the sequence check but drive less logic in the input port,
# so they leave by 1,650 ps. The reverse word is split the same way between the sender's
# decoder and route selection, with 100 ps for the edge multiplexer between them.
set decoded_payload [expr {$link_arrival + 810}]
set decoded_control [expr {$link_arrival + 900}]
set reverse_decoded [expr {$link_arrival + 750}]
set measure_arrival [expr {$reverse_decoded + 100}]

# Stage 2 split
# The switch allocator hands each sender the crossbar flit that the sender encodes into its
# link word register in the same cycle, and the route unit hands each receiver the next
# congestion report that goes into its reverse word register. Both splits leave the two
# sides about the same margin in the whole router before placement. The crossbar payload
# is out by 1,500 ps and the report by 1,820 ps.
set crossbar_payload 1500
set report_ready 1820

# Input port state
# Route selection counts the flits held for each output from the input port's VC state, output
# port and front count, which leave the input port's flops through at most one compare. They
# are out by 200 ps, so route selection keeps the rest of the cycle for its sums.
set state_ready 200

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

# Give inputs their arrival after the edge
proc mar_input {arrival patterns} {
  set ports [mar_ports input $patterns]
  set_input_delay -max $arrival {*}$::mesh_clock $ports
  set_input_delay -min $::send_min {*}$::mesh_clock $ports
}

# Give outputs the time after the edge by which they must be out
proc mar_output {departure patterns} {
  set ports [mar_ports output $patterns]
  set_output_delay -max [expr {$::clock_period - $departure}] {*}$::mesh_clock $ports
  set_output_delay -min [expr {-$::send_min}] {*}$::mesh_clock $ports
}

# Default every data port to the unit budget
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $unit_outside {*}$mesh_clock $data_inputs
set_input_delay -min $send_min {*}$mesh_clock $data_inputs
set_output_delay -max $unit_outside {*}$mesh_clock [all_outputs]
set_output_delay -min [expr {-$send_min}] {*}$mesh_clock [all_outputs]

# Block ports and the units that own them
# The mesh reset comes from a flop, the coordinates and mesh_edge from tie cells.
switch -- $design {
  mar_router {
    mar_input $link_arrival {s_flit_* m_credit_* s_link_word m_link_reverse}
    mar_output $send_max {m_flit_* s_credit_* m_link_word s_link_reverse}
    mar_output $send_max {link_word_corrected link_replay_requested link_word_uncorrectable link_failed
      link_fail_event link_expected_seq link_inject_done link_reverse_uncorrectable}
    mar_input $link_arrival {cfg_threshold cfg_link_fail_threshold cfg_inject_arm cfg_inject_bit_a
      cfg_inject_bit_b cfg_inject_two}
    mar_input $link_arrival {rst_n node_x node_y mesh_edge}
  }
  mar_rt_link_tx {
    mar_input $link_arrival {m_link_reverse inject_arm inject_bit_a inject_bit_b inject_two rst_n}
    mar_input $crossbar_payload {s_flit_data}
    mar_output $send_max {m_link_word inject_done reverse_uncorrectable}
    mar_output $reverse_decoded {credit_return congestion}
  }
  mar_rt_link_rx {
    mar_input $link_arrival {s_link_word fail_threshold rst_n}
    mar_input $report_ready {congestion_next}
    mar_output $send_max {s_link_reverse word_corrected replay_requested word_uncorrectable link_failed
      link_fail_event expected_seq}
    mar_output $decoded_payload {m_flit_data}
    mar_output $decoded_control {m_flit_valid m_flit_vc m_flit_head m_flit_tail}
  }
  mar_rt_in {
    mar_input $link_arrival {rst_n node_x node_y}
    mar_input $decoded_payload {s_flit_data}
    mar_input $decoded_control {s_flit_valid s_flit_vc s_flit_head s_flit_tail}
    mar_output $state_ready {vc_active vc_out_port front_count}
  }
  mar_rt_route {
    mar_input $link_arrival {rst_n node_x node_y cfg_threshold}
    mar_input $measure_arrival {remote_measure}
    mar_input $state_ready {vc_active vc_out_port front_count}
    mar_output $report_ready {report_next}
  }
  mar_rt_vca {
    mar_input $link_arrival {rst_n}
  }
  mar_rt_swa {
    mar_input $link_arrival {rst_n}
    mar_output $crossbar_payload {link_flit_data}
  }
  default {
    error "$design: no port rules for this design"
  }
}

# Fail on a block port without a budget of its own
if {$design eq "mar_router"} {
  set missing {}
  foreach port [concat $data_inputs [all_outputs]] {
    if {![dict exists $budgeted [get_full_name $port]]} {
      lappend missing [get_full_name $port]
    }
  }
  if {[llength $missing]} {
    error "$design: [llength $missing] ports without a budget ([lrange $missing 0 3])"
  }
}

# Drive and load
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

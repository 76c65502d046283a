# Mesh timing report

# Leave the mesh reset out before placement
# It reaches all 72 blocks from one synchronizer flop through an unbuffered net. The net
# takes the synchronizer's name in the flat netlist, so the reset is found at the blocks'
# reset pins, and a netlist without them is an error. The copy one stage ahead (rst_ahead_n)
# feeds a single flop in each interface and stays timed.
set reset_pins [get_pins -quiet {*u_router/rst_n *u_ni/rst_n}]
if {[llength $reset_pins] == 0} {
  error "no reset pin on a router or an interface"
}
set_false_path -through $reset_pins

proc path_line {path} {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [format "%.0f ps from %s to %s" $slack $start $end]
}

proc worst_path {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "no path"
  }
  return "worst slack [path_line [lindex $paths 0]]"
}

# Take the block pins that a pattern names, and fail when there is none
proc block_pins {pattern} {
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    error "no block pin matches $pattern"
  }
  return $pins
}

# Report the worst path through block pins, and fail when none is timed
proc pin_path {label pattern args} {
  set paths [find_timing_paths -path_delay max -through [block_pins $pattern] {*}$args -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no timed path through $pattern"
  }
  puts "timing: $label worst slack [path_line [lindex $paths 0]]"
}

# Report the worst setup slack of the mesh clock, by kind of link
puts "timing: clock mesh_clk setup [worst_path -path_delay max -to [get_clocks mesh_clk]]"
set routers [get_cells *u_router]
set interfaces [get_cells *u_ni]
puts "timing: router to router links [worst_path -path_delay max -from $routers -to $routers]"
puts "timing: router to interface links [worst_path -path_delay max -from $routers -to $interfaces]"
puts "timing: interface to router links [worst_path -path_delay max -from $interfaces -to $routers]"

# Report the mesh links word by word, and the router's link events and configuration
pin_path "forward link words" *u_router/m_link_word* -to $routers
pin_path "reverse link words" *u_router/s_link_reverse* -to $routers
pin_path "local link to the interface" *u_router/m_flit_* -to $interfaces
pin_path "local link to the router" *u_ni/m_flit_* -to $routers
pin_path "link events" *u_router/link_* -to $interfaces
pin_path "link configuration" *u_ni/cfg_* -to $routers
pin_path "mesh reset ahead to the interfaces" *u_ni/rst_ahead_n -to $interfaces

# Report the mesh outputs
puts "timing: mesh outputs [worst_path -path_delay max -to [get_clocks mesh_io]]"

# Report the tile clocks
puts "timing: tile clocks setup [worst_path -path_delay max -to [get_clocks tile_clk_*]]"

# Report hold, with no wire delay
puts "timing: hold [worst_path -path_delay min]"

# List what is not constrained
puts "report: setup check"
check_setup -verbose
puts "timing: unconstrained checked"

# Print the worst paths in full
puts "report: worst paths"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -digits 0
report_checks -path_delay min -group_path_count 1 -digits 0
puts "timing: report done"

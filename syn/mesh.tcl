# Mesh timing report

# Leave the mesh reset out before placement
# It reaches all 72 blocks from one synchronizer flop through an unbuffered net.
set reset_nets [get_nets -quiet rst_n]
if {[llength $reset_nets]} {
  set_false_path -through $reset_nets
}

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

# Report the worst setup slack of the mesh clock, by kind of link
puts "timing: clock mesh_clk setup [worst_path -path_delay max -to [get_clocks mesh_clk]]"
set routers [get_cells *u_router]
set interfaces [get_cells *u_ni]
puts "timing: router to router links [worst_path -path_delay max -from $routers -to $routers]"
puts "timing: router to interface links [worst_path -path_delay max -from $routers -to $interfaces]"
puts "timing: interface to router links [worst_path -path_delay max -from $interfaces -to $routers]"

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

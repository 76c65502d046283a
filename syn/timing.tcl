# Pre-placement timing of one block

# Leave the resets out before placement
# Every reset is synchronous but reaches its flops through one unbuffered net until the
# layout flow builds its tree, so reset paths are timed only after placement.
set reset_nets [get_nets -quiet {rst_n u_cdc/tile_reset_n}]
if {[llength $reset_nets]} {
  set_false_path -through $reset_nets
}

# Buffer high-fanout nets as the layout flow would
repair_design -pre_placement

proc path_line {path} {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [format "%.0f ps from %s to %s" $slack $start $end]
}

proc worst_path {args} {
  set paths [find_timing_paths -path_delay max {*}$args -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "no path"
  }
  return "worst slack [path_line [lindex $paths 0]]"
}

proc report_block {top model} {
  # Report the worst setup slack per clock
  set worst {}
  foreach clock [all_clocks] {
    set name [get_name $clock]
    set paths [find_timing_paths -path_delay max -to $clock -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "timing: clock $name setup no path"
      continue
    }
    set path [lindex $paths 0]
    puts "timing: clock $name setup worst slack [path_line $path]"
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  puts "timing: block $top worst slack [format %.0f $worst] ps"

  # Report the worst setup slack by kind of path
  set registers [all_registers -clock_pins]
  set data_inputs [all_inputs -no_clocks]
  puts "timing: flop to flop [worst_path -from $registers -to [all_registers -data_pins]]"
  puts "timing: input to flop [worst_path -from $data_inputs -to [all_registers -data_pins]]"
  puts "timing: flop to output [worst_path -from $registers -to [all_outputs]]"
  puts "timing: input to output [worst_path -from $data_inputs -to [all_outputs]]"

  # Count endpoints by unit that fail or keep less than a tenth of the cycle for wires
  set margin [expr {0.1 * [get_property [lindex [all_clocks] 0] period]}]
  set tight [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max $margin]
  set count {}
  set units {}
  set worst_end {}
  set failing 0
  foreach path $tight {
    set levels [split [get_full_name [get_property $path endpoint]] /]
    set unit [lindex $levels 0]
    regsub {\[\d+\]$} $unit {} unit

    # Count the flops of the top level under the block's own name
    if {[llength $levels] == 2} {
      set unit $top
    }
    set slack [get_property $path slack]
    dict incr count $unit
    if {$slack < 0} {
      incr failing
    }
    if {![dict exists $units $unit] || $slack < [dict get $units $unit]} {
      dict set units $unit $slack
      dict set worst_end $unit [get_property $path endpoint]
    }
  }
  puts "timing: endpoints failing $failing, under [format %.0f $margin] ps [llength $tight]"
  dict for {unit slack} $units {
    puts "timing: under margin in $unit [dict get $count $unit] endpoints, worst [format %.0f $slack] ps"
  }

  # Print the worst failing path of each unit in full
  puts "report: worst failing path per unit"
  dict for {unit slack} $units {
    if {$slack < 0} {
      report_checks -path_delay max -to [dict get $worst_end $unit] -fields {fanout} -digits 0
    }
  }

  # List the worst endpoints and the worst paths in full
  puts "report: worst endpoints"
  report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format end
  puts "report: worst paths"
  report_checks -path_delay max -group_path_count 4 -endpoint_path_count 1 -fields {fanout} -digits 0
  report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 4 -endpoint_path_count 1 -fields {fanout} -digits 0
  report_design_area
  puts "timing: path groups done"

  # Write a Liberty model of the block for the mesh
  write_timing_model -library_name ${top}_model -cell_name $top $model
  puts "timing: model written"
}

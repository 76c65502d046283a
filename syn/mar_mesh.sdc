# Mesh constraints for timing from the block models

# Mesh clock and one clock per tile, all at 425 MHz, in ps
set clock_period 2353
create_clock -name mesh_clk -period $clock_period [get_ports mesh_clk]
create_clock -name mesh_io -period $clock_period
set tiles [llength [get_ports tile_clk*]]
for {set tile 0} {$tile < $tiles} {incr tile} {
  create_clock -name tile_clk_$tile -period $clock_period [get_ports "tile_clk\[$tile\]"]
}

# Budgets, as in the block constraints
set outside [expr {0.4 * $clock_period}]
set wire_max 500
set send_min 20

# Charge the link wire
# Inside the mesh only paths between block ports are left at this level, and every one of them
# crosses a link or local wire, so the wire budget is taken from their setup time. The mesh
# ports are timed against mesh_io, a copy of the mesh clock, and keep their own budget.
set_clock_uncertainty -setup $wire_max -from [get_clocks mesh_clk] -to [get_clocks mesh_clk]

# Count the bits of each top-level bus
set ports [concat [all_inputs] [all_outputs]]
foreach port $ports {
  set name [get_full_name $port]
  if {[regexp {^(\w+)\[(\d+)\]$} $name -> bus bit]} {
    incr bits($bus)
  }
}

# Give each tile port its tile's clock, everything else the copy of the mesh clock
foreach port $ports {
  set name [get_full_name $port]
  if {$name eq "mesh_clk" || [string match "tile_clk*" $name]} {
    continue
  }
  set clock mesh_io
  if {[regexp {^((s_axi|m_axi)_\w+|tile_rst_n)\[(\d+)\]$} $name -> bus prefix bit]} {
    set clock tile_clk_[expr {$bit / ($bits($bus) / $tiles)}]
  }
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max $outside -clock $clock $port
    set_input_delay -min $send_min -clock $clock $port
  } else {
    set_output_delay -max $outside -clock $clock $port
    set_output_delay -min 0 -clock $clock $port
  }
}

# Clock crossings
# Only the Gray pointers, handshake flags, resets and FIFO data inside each interface cross
# between the mesh clock and a tile clock. They are held to one period without clock skew,
# as in the interface constraints, and hold between the clocks is not checked.
for {set tile 0} {$tile < $tiles} {incr tile} {
  set_max_delay -ignore_clock_latency $clock_period -from [get_clocks mesh_clk] -to [get_clocks tile_clk_$tile]
  set_max_delay -ignore_clock_latency $clock_period -from [get_clocks tile_clk_$tile] -to [get_clocks mesh_clk]
  set_false_path -hold -from [get_clocks mesh_clk] -to [get_clocks tile_clk_$tile]
  set_false_path -hold -from [get_clocks tile_clk_$tile] -to [get_clocks mesh_clk]
}

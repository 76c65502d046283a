// Router testbench classes

`include "mar_defs.vh"

package mar_router_tb_pkg;

  localparam int MESH_X = 6;
  localparam int MESH_Y = 6;

  // Route kinds: a mode with the strictness and path that shape its routes
  localparam int KIND_XY = 0;
  localparam int KIND_OE_STRICT = 1;
  localparam int KIND_OE_LOOSE = 2;
  localparam int KIND_DP_STRICT0 = 3;
  localparam int KIND_DP_STRICT1 = 4;
  localparam int KIND_DP_LOOSE = 5;
  localparam int ROUTE_KINDS = 6;

  string test_name;

  // A descriptor packs the source and destination tile indices of a packet
  function automatic int descriptor_of(int src, int dst);
    return src * MESH_X * MESH_Y + dst;
  endfunction

  function automatic int source_of(int descriptor);
    return descriptor / (MESH_X * MESH_Y);
  endfunction

  function automatic int destination_of(int descriptor);
    return descriptor % (MESH_X * MESH_Y);
  endfunction

  // Router time in a testbench cycle: the first cycle after reset is time 0
  function automatic longint mar_time_of(longint cycle);
    return (cycle - 1) % (1 << `MAR_CYCLE_W);
  endfunction

  // TIME that the router stamps into a head from the local port in a testbench cycle
  function automatic longint mar_stamp_of(longint cycle);
    return mar_time_of(cycle) >> `MAR_TIME_SHIFT;
  endfunction

  function automatic int kind_mode(int kind);
    if (kind == KIND_XY) return `MAR_MODE_XY;
    if (kind == KIND_OE_STRICT || kind == KIND_OE_LOOSE) return `MAR_MODE_OE;
    return `MAR_MODE_DP;
  endfunction

  function automatic bit kind_strict(int kind);
    return kind != KIND_OE_LOOSE && kind != KIND_DP_LOOSE;
  endfunction

  function automatic bit kind_path(int kind);
    return kind == KIND_DP_STRICT1;
  endfunction

  typedef class mar_scoreboard;

  `include "mar_log.svh"
  `include "mar_route_model.svh"
  `include "mar_packet.svh"
  `include "mar_scoreboard.svh"
  `include "mar_link_driver.svh"
  `include "mar_link_sink.svh"
  `include "mar_router_env.svh"
  `include "mar_router_tests.svh"

endpackage

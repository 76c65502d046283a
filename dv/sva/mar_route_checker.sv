// Route checker bound to a router

`include "mar_defs.vh"

module mar_route_checker (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic [`MAR_PORTS-1:0] s_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] s_flit_vc,
    input logic [`MAR_PORTS-1:0] s_flit_head,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data,
    input logic [`MAR_PORTS-1:0] m_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc,
    input logic [`MAR_PORTS-1:0] m_flit_head,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data
);
  import mar_tb_pkg::*;

  typedef struct {
    int port;
    logic [`MAR_VC_W-1:0] vc;
    longint cycle;
  } entry_t;

  // Track heads inside the router, keyed by every head bit above SET
  entry_t present[logic [127:0]][$];
  int held_heads;

  // Start checking at the first reset, because the links carry random state before it
  bit armed = 0;

  // Compute Chiu's minimal odd-even set, or the single XY step
  function automatic logic [`MAR_SET_W-1:0] admissible(int mode, int cur_x, int cur_y, int src_x,
                                                        int dst_x, int dst_y);
    int step_x = dst_x - cur_x;
    int step_y = dst_y - cur_y;
    logic [`MAR_SET_W-1:0] vertical;
    logic [`MAR_SET_W-1:0] result;
    vertical = step_y > 0 ? `MAR_SET_NORTH : `MAR_SET_SOUTH;
    if (step_x == 0 && step_y == 0) return `MAR_SET_LOCAL;
    if (mode == `MAR_MODE_XY) begin
      if (step_x > 0) return `MAR_SET_EAST;
      if (step_x < 0) return `MAR_SET_WEST;
      return vertical;
    end
    if (step_x == 0) return vertical;
    result = '0;
    if (step_x > 0) begin
      if (step_y == 0) return `MAR_SET_EAST;
      if (cur_x % 2 == 1 || cur_x == src_x) result |= vertical;
      if (dst_x % 2 == 1 || step_x != 1) result |= `MAR_SET_EAST;
    end else begin
      result = `MAR_SET_WEST;
      if (cur_x % 2 == 0 && step_y != 0) result |= vertical;
    end
    return result;
  endfunction

  // Find the direction of travel from the input port
  function automatic int travel(int port);
    case (port)
      `MAR_PORT_NORTH: return `MAR_PORT_SOUTH;
      `MAR_PORT_EAST: return `MAR_PORT_WEST;
      `MAR_PORT_SOUTH: return `MAR_PORT_NORTH;
      `MAR_PORT_WEST: return `MAR_PORT_EAST;
      default: return `MAR_PORT_LOCAL;
    endcase
  endfunction

  function automatic bit vertical_port(int port);
    return port == `MAR_PORT_NORTH || port == `MAR_PORT_SOUTH;
  endfunction

  function automatic string describe(logic [`MAR_FLIT_W-1:0] head);
    return $sformatf("type %0d src (%0d,%0d) dst (%0d,%0d) mode %0d strict %0d path %0d lane %0d tag 0x%0h pkt %0d",
                     head[`MAR_H_TYPE], head[`MAR_H_SRC_X], head[`MAR_H_SRC_Y], head[`MAR_H_DST_X],
                     head[`MAR_H_DST_Y], head[`MAR_H_MODE], head[`MAR_H_STRICT], head[`MAR_H_PATH],
                     head[`MAR_H_LANE], head[`MAR_H_TAG], head[`MAR_H_PKT_NUM]);
  endfunction

  // Check an entering head
  task automatic check_entry(int port, logic [`MAR_VC_W-1:0] vc, logic [`MAR_FLIT_W-1:0] head);
    int cur_x = int'(node_x);
    int cur_y = int'(node_y);
    int mode = int'(head[`MAR_H_MODE]);
    logic [`MAR_SET_W-1:0] expected;
    logic [2:0] kind = head[`MAR_H_TYPE];
    bit response = kind == `MAR_PKT_RD_RSP || kind == `MAR_PKT_WR_RSP;
    logic [`MAR_PKT_NUM_W-1:0] packet_number = head[`MAR_H_PKT_NUM];
    logic [31:0] group_key;
    entry_t entry;

    if (head[`MAR_FLIT_W-1:`MAR_H_USED_W+`MAR_TIME_W] != 0)
      mar_log::error($sformatf("router (%0d,%0d) port %0d: head bits above the used fields set: %s",
                               cur_x, cur_y, port, describe(head)));
    if (port == `MAR_PORT_LOCAL && head[`MAR_H_TIME] != 0)
      mar_log::error($sformatf("router (%0d,%0d): injected head with TIME %0d: %s", cur_x, cur_y,
                               head[`MAR_H_TIME], describe(head)));
    if (mode == 3)
      mar_log::error($sformatf("router (%0d,%0d) port %0d: reserved mode: %s", cur_x, cur_y, port,
                               describe(head)));
    if (!(kind inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_REQ, `MAR_PKT_RD_RSP, `MAR_PKT_WR_RSP}))
      mar_log::error($sformatf("router (%0d,%0d) port %0d: unknown packet type: %s", cur_x, cur_y,
                               port, describe(head)));
    if (vc[`MAR_VC_CLASS] != response)
      mar_log::error($sformatf("router (%0d,%0d) port %0d: class %0d for %s", cur_x, cur_y, port,
                               vc[`MAR_VC_CLASS], describe(head)));
    if (int'(head[`MAR_H_DST_X]) >= mar_probe::mesh_x || int'(head[`MAR_H_DST_Y]) >= mar_probe::mesh_y)
      mar_log::error($sformatf("router (%0d,%0d) port %0d: destination outside the mesh: %s", cur_x,
                               cur_y, port, describe(head)));

    expected = admissible(mode, cur_x, cur_y, int'(head[`MAR_H_SRC_X]), int'(head[`MAR_H_DST_X]),
                          int'(head[`MAR_H_DST_Y]));
    if (head[`MAR_H_SET] != expected)
      mar_log::error($sformatf("router (%0d,%0d) port %0d: lookahead set %b, expected %b: %s", cur_x,
                               cur_y, port, head[`MAR_H_SET], expected, describe(head)));

    // Check injected heads against their type
    if (port == `MAR_PORT_LOCAL) begin
      if (int'(head[`MAR_H_SRC_X]) != cur_x || int'(head[`MAR_H_SRC_Y]) != cur_y)
        mar_log::error($sformatf("router (%0d,%0d): injected head names another source: %s", cur_x,
                                 cur_y, describe(head)));
      if (head[`MAR_H_STRICT] != (kind != `MAR_PKT_RD_RSP))
        mar_log::error($sformatf("router (%0d,%0d): injected head with strict %0d: %s", cur_x, cur_y,
                                 head[`MAR_H_STRICT], describe(head)));
      if (head[`MAR_H_STRICT] && mode != `MAR_MODE_DP && head[`MAR_H_PATH])
        mar_log::error($sformatf("router (%0d,%0d): strict packet on path 1 outside dual-path mode: %s",
                                 cur_x, cur_y, describe(head)));
      if (kind == `MAR_PKT_RD_RSP && head[`MAR_H_PATH] != packet_number[0])
        mar_log::error($sformatf("router (%0d,%0d): read response path is not PKT_NUM bit 0: %s", cur_x,
                                 cur_y, describe(head)));
      if (head[`MAR_H_STRICT] && head[`MAR_H_LANE] != vc[`MAR_VC_LANE])
        mar_log::error($sformatf("router (%0d,%0d): strict head injected on lane %0d: %s", cur_x,
                                 cur_y, vc[`MAR_VC_LANE], describe(head)));
      mar_probe::inject_cycle[head[`MAR_H_USED_W-1:`MAR_SET_W]] = mar_probe::mesh_cycle;

      // Keep one path and lane while a group has packets in flight
      if (!response) begin
        group_key = {7'd0, kind == `MAR_PKT_WR_REQ, head[`MAR_H_SRC_Y], head[`MAR_H_SRC_X],
                     head[`MAR_H_DST_Y], head[`MAR_H_DST_X], head[`MAR_H_AXI_ID]};
        if (mar_probe::group_packets.exists(group_key) && mar_probe::group_packets[group_key] > 0 &&
            mar_probe::group_route[group_key] != {head[`MAR_H_PATH], head[`MAR_H_LANE]})
          mar_log::error($sformatf("router (%0d,%0d): group changed path or lane with %0d packets in flight: %s",
                                   cur_x, cur_y, mar_probe::group_packets[group_key], describe(head)));
        if (!mar_probe::group_packets.exists(group_key)) mar_probe::group_packets[group_key] = 0;
        mar_probe::group_packets[group_key]++;
        mar_probe::group_route[group_key] = {head[`MAR_H_PATH], head[`MAR_H_LANE]};
      end
    end

    entry.port = port;
    entry.vc = vc;
    entry.cycle = mar_probe::mesh_cycle;
    present[head[`MAR_H_USED_W-1:`MAR_SET_W]].push_back(entry);
    held_heads++;
    mar_probe::router_heads[int'(node_y) * mar_probe::mesh_x + int'(node_x)] = held_heads;
  endtask

  // Check a leaving head
  task automatic check_exit(int port, logic [`MAR_VC_W-1:0] vc, logic [`MAR_FLIT_W-1:0] head);
    int cur_x = int'(node_x);
    int cur_y = int'(node_y);
    int src_x = int'(head[`MAR_H_SRC_X]);
    int dst_x = int'(head[`MAR_H_DST_X]);
    int dst_y = int'(head[`MAR_H_DST_Y]);
    int mode = int'(head[`MAR_H_MODE]);
    logic [127:0] key = head[`MAR_H_USED_W-1:`MAR_SET_W];
    logic [`MAR_SET_W-1:0] allowed;
    logic [`MAR_SET_W-1:0] taken;
    entry_t entry;
    int moving;
    int latency;
    int hops;

    if (!present.exists(key) || present[key].size() == 0) begin
      mar_log::error($sformatf("router (%0d,%0d) port %0d: head leaves that never entered: %s", cur_x,
                               cur_y, port, describe(head)));
      return;
    end
    entry = present[key].pop_front();
    if (present[key].size() == 0) present.delete(key);
    held_heads--;
    mar_probe::router_heads[int'(node_y) * mar_probe::mesh_x + int'(node_x)] = held_heads;
    mar_probe::heads_checked++;

    taken = `MAR_SET_W'(1) << port;
    allowed = admissible(mode, cur_x, cur_y, src_x, dst_x, dst_y);
    if ((taken & allowed) == 0)
      mar_log::error($sformatf("router (%0d,%0d): head from port %0d leaves on port %0d, admissible %b: %s",
                               cur_x, cur_y, entry.port, port, allowed, describe(head)));

    // Check class, and lane of strict packets
    if (vc[`MAR_VC_CLASS] != entry.vc[`MAR_VC_CLASS])
      mar_log::error($sformatf("router (%0d,%0d): class changed on port %0d: %s", cur_x, cur_y, port,
                               describe(head)));
    if (head[`MAR_H_STRICT] && (vc[`MAR_VC_LANE] != entry.vc[`MAR_VC_LANE] ||
                                vc[`MAR_VC_LANE] != head[`MAR_H_LANE]))
      mar_log::error($sformatf("router (%0d,%0d): strict packet moved from lane %0d to %0d: %s", cur_x,
                               cur_y, entry.vc[`MAR_VC_LANE], vc[`MAR_VC_LANE], describe(head)));

    // Check the preferred axis of strict packets
    if (head[`MAR_H_STRICT] && $countones(allowed) == 2 &&
        vertical_port(port) != (head[`MAR_H_PATH] == 1'b0))
      mar_log::error($sformatf("router (%0d,%0d): strict path %0d packet left on port %0d of %b: %s",
                               cur_x, cur_y, head[`MAR_H_PATH], port, allowed, describe(head)));

    // Check that a packet in its destination's column stays there
    if (src_x == dst_x && !(vertical_port(port) || port == `MAR_PORT_LOCAL))
      mar_log::error($sformatf("router (%0d,%0d): packet split off its column on port %0d: %s", cur_x,
                               cur_y, port, describe(head)));

    // Check turns apart from the set
    moving = travel(entry.port);
    if (port != `MAR_PORT_LOCAL && moving != `MAR_PORT_LOCAL) begin
      if ((moving == `MAR_PORT_NORTH && port == `MAR_PORT_SOUTH) ||
          (moving == `MAR_PORT_SOUTH && port == `MAR_PORT_NORTH) ||
          (moving == `MAR_PORT_EAST && port == `MAR_PORT_WEST) ||
          (moving == `MAR_PORT_WEST && port == `MAR_PORT_EAST))
        mar_log::error($sformatf("router (%0d,%0d): U-turn: %s", cur_x, cur_y, describe(head)));
      if (mode == `MAR_MODE_XY && vertical_port(moving) && !vertical_port(port))
        mar_log::error($sformatf("router (%0d,%0d): XY packet turned from Y to X: %s", cur_x, cur_y,
                                 describe(head)));
      if (mode != `MAR_MODE_XY && cur_x % 2 == 0 && moving == `MAR_PORT_EAST && vertical_port(port))
        mar_log::error($sformatf("router (%0d,%0d): east-to-%s turn in an even column: %s", cur_x,
                                 cur_y, port == `MAR_PORT_NORTH ? "north" : "south", describe(head)));
      if (mode != `MAR_MODE_XY && cur_x % 2 == 1 && vertical_port(moving) && port == `MAR_PORT_WEST)
        mar_log::error($sformatf("router (%0d,%0d): turn to west in an odd column: %s", cur_x, cur_y,
                                 describe(head)));
    end

    // Close one packet of the group when its response reaches the requester
    if (port == `MAR_PORT_LOCAL && head[`MAR_H_TYPE] inside {`MAR_PKT_RD_RSP, `MAR_PKT_WR_RSP}) begin
      logic [31:0] request_key = {7'd0, head[`MAR_H_TYPE] == `MAR_PKT_WR_RSP, head[`MAR_H_DST_Y],
                                  head[`MAR_H_DST_X], head[`MAR_H_SRC_Y], head[`MAR_H_SRC_X],
                                  head[`MAR_H_AXI_ID]};
      if (!mar_probe::group_packets.exists(request_key) || mar_probe::group_packets[request_key] == 0)
        mar_log::error($sformatf("router (%0d,%0d): response with no request in flight: %s", cur_x,
                                 cur_y, describe(head)));
      else mar_probe::group_packets[request_key]--;
    end

    // Count read responses that overtake an earlier packet of their group
    if (port == `MAR_PORT_LOCAL && head[`MAR_H_TYPE] == `MAR_PKT_RD_RSP) begin
      logic [31:0] group_key = {8'd0, head[`MAR_H_DST_Y], head[`MAR_H_DST_X], head[`MAR_H_SRC_Y],
                                head[`MAR_H_SRC_X], head[`MAR_H_AXI_ID]};
      logic [7:0] step;
      if (mar_probe::last_packet.exists(group_key)) begin
        step = head[`MAR_H_PKT_NUM] - 8'(mar_probe::last_packet[group_key]);
        if (step >= 8'd128) mar_probe::packets_overtaken++;
      end
      if (!mar_probe::last_packet.exists(group_key) || step < 8'd128)
        mar_probe::last_packet[group_key] = int'(head[`MAR_H_PKT_NUM]);
    end

    // Measure single-flit packets from injection to ejection, both cycles counted
    if (port == `MAR_PORT_LOCAL && mar_probe::inject_cycle.exists(key) &&
        head[`MAR_H_TYPE] inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_RSP}) begin
      latency = int'(mar_probe::mesh_cycle - mar_probe::inject_cycle[key]) + 1;
      hops = (src_x > dst_x ? src_x - dst_x : dst_x - src_x);
      hops += (int'(head[`MAR_H_SRC_Y]) > dst_y ? int'(head[`MAR_H_SRC_Y]) - dst_y :
               dst_y - int'(head[`MAR_H_SRC_Y]));
      mar_probe::latency_samples.push_back(latency);
      mar_probe::latency_hops.push_back(hops);
    end
    if (port == `MAR_PORT_LOCAL) mar_probe::inject_cycle.delete(key);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      present.delete();
      held_heads = 0;
      mar_probe::group_packets.delete();
      mar_probe::router_heads[int'(node_y) * mar_probe::mesh_x + int'(node_x)] = 0;
      armed = 1;
    end else if (armed && mar_probe::checkers_on) begin
      for (int port = 0; port < `MAR_PORTS; port++)
        if (s_flit_valid[port] && s_flit_head[port])
          check_entry(port, s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W],
                      s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]);
      for (int port = 0; port < `MAR_PORTS; port++)
        if (m_flit_valid[port] && m_flit_head[port])
          check_exit(port, m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W],
                     m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]);
    end
  end

endmodule

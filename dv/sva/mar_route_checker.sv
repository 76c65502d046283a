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
    input logic [`MAR_PORTS-1:0] s_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data,
    input logic [`MAR_PORTS-1:0] m_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc,
    input logic [`MAR_PORTS-1:0] m_flit_head,
    input logic [`MAR_PORTS-1:0] m_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data
);
  import mar_tb_pkg::*;

  typedef struct {
    int port;
    logic [`MAR_VC_W-1:0] vc;
    longint cycle;
    logic [`MAR_TIME_W-1:0] stamp;
  } entry_t;

  // Track heads inside the router. Heads from a neighbor keep their TIME and are keyed with it;
  // heads from the interface are keyed without it, because this router writes it.
  entry_t present[logic [`MAR_FLIT_W-1:0]][$];
  entry_t fresh[logic [`MAR_FLIT_W-1:0]][$];
  int held_heads;

  // Assemble packets on the injection and ejection links
  mar_assembler injection = new();
  mar_assembler ejection = new();

  // Keep the TIME stamped into each injected head, and the injection of the packet open on each
  // ejection VC until its tail
  logic [`MAR_TIME_W-1:0] injecting_stamp[`MAR_NUM_VC];
  longint injecting_time[`MAR_NUM_VC];
  mar_network_entry_t ejecting[`MAR_NUM_VC];
  bit ejecting_known[`MAR_NUM_VC];

  // Count mesh cycles since the mesh reset, as every router's own time does
  logic [`MAR_CYCLE_W-1:0] router_time;
  longint mesh_time;

  // Start checking at the first reset, because the links carry random state before it
  bit armed = 0;
  bit in_service = 0;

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

  function automatic int node_index();
    return int'(node_y) * mar_probe::mesh_x + int'(node_x);
  endfunction

  function automatic int waiting_flits();
    int count = 0;
    foreach (ejection.waiting[vc]) count += ejection.waiting[vc];
    return count;
  endfunction

  function automatic string where();
    return $sformatf("router (%0d,%0d)", node_x, node_y);
  endfunction

  // Check an entering head
  task automatic check_entry(int port, logic [`MAR_VC_W-1:0] vc, logic [`MAR_FLIT_W-1:0] flit);
    int cur_x = int'(node_x);
    int cur_y = int'(node_y);
    mar_packet_t head = mar_flit::decode(flit);
    logic [`MAR_SET_W-1:0] expected;
    bit response = mar_flit::response(head);
    entry_t entry;

    if (head.header && flit[`MAR_DATA_W-1:`MAR_H_USED_W] != 0)
      mar_log::error($sformatf("%s port %0d: header bits above the used fields set: %s", where(), port,
                               mar_flit::describe(head)));
    if (head.mode == 2'd3)
      mar_log::error($sformatf("%s port %0d: reserved mode: %s", where(), port, mar_flit::describe(head)));
    if (head.header && !(head.kind inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_REQ, `MAR_PKT_RD_RSP, `MAR_PKT_WR_RSP}))
      mar_log::error($sformatf("%s port %0d: unknown packet type: %s", where(), port, mar_flit::describe(head)));
    if (vc[`MAR_VC_CLASS] != response)
      mar_log::error($sformatf("%s port %0d: class %0d for %s", where(), port, vc[`MAR_VC_CLASS],
                               mar_flit::describe(head)));
    if (!head.header && head.strict)
      mar_log::error($sformatf("%s port %0d: strict head without a header: %s", where(), port,
                               mar_flit::describe(head)));
    if (head.dst_x >= mar_probe::mesh_x || head.dst_y >= mar_probe::mesh_y || head.src_x >= mar_probe::mesh_x)
      mar_log::error($sformatf("%s port %0d: coordinates outside the mesh: %s", where(), port,
                               mar_flit::describe(head)));

    expected = admissible(int'(head.mode), cur_x, cur_y, head.src_x, head.dst_x, head.dst_y);
    if (head.set != expected)
      mar_log::error($sformatf("%s port %0d: lookahead set %b, expected %b: %s", where(), port, head.set,
                               expected, mar_flit::describe(head)));

    // Check injected heads against their type
    if (port == `MAR_PORT_LOCAL) begin
      if (head.stamp != 0)
        mar_log::error($sformatf("%s: injected head carries TIME 0x%0h: %s", where(), head.stamp,
                                 mar_flit::describe(head)));
      if (head.src_x != cur_x || (head.header && head.src_y != cur_y))
        mar_log::error($sformatf("%s: injected head names another source: %s", where(), mar_flit::describe(head)));
      if (head.header && head.strict != (head.kind != `MAR_PKT_RD_RSP))
        mar_log::error($sformatf("%s: injected head with strict %0d: %s", where(), head.strict,
                                 mar_flit::describe(head)));
      if (head.strict && head.mode != `MAR_MODE_DP && head.path)
        mar_log::error($sformatf("%s: strict packet on path 1 outside dual-path mode: %s", where(),
                                 mar_flit::describe(head)));
      if (head.header && head.kind == `MAR_PKT_RD_RSP && head.path != head.packet_number[0])
        mar_log::error($sformatf("%s: read response path is not PKT_NUM bit 0: %s", where(),
                                 mar_flit::describe(head)));
      if (head.strict && head.lane != int'(vc[`MAR_VC_LANE]))
        mar_log::error($sformatf("%s: strict head with LANE %0d injected on lane %0d: %s", where(), head.lane,
                                 vc[`MAR_VC_LANE], mar_flit::describe(head)));
      if (head.header && head.kind inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_RSP})
        mar_probe::inject_cycle[mar_flit::key(flit)] = mar_probe::mesh_cycle;

      // Keep one path and lane while a group has packets in flight
      if (!response) note_request(head);
    end

    if (!head.header && head.dst_x == cur_x && head.dst_y == cur_y) mar_probe::headless_arrivals[node_index()]++;

    entry.port = port;
    entry.vc = vc;
    entry.cycle = mar_probe::mesh_cycle;
    entry.stamp = port == `MAR_PORT_LOCAL ? router_time[`MAR_CYCLE_W-1:`MAR_TIME_SHIFT] : head.stamp;
    if (port == `MAR_PORT_LOCAL) fresh[mar_flit::key(flit)].push_back(entry);
    else present[mar_flit::key_with_time(flit)].push_back(entry);
    held_heads++;
    mar_probe::router_heads[int'(node_y) * mar_probe::mesh_x + int'(node_x)] = held_heads;
  endtask

  // Count a request of a group, and check that the group keeps PATH and LANE while it has packets out
  function automatic void note_request(mar_packet_t head);
    bit [`MAR_NODE_W+`MAR_RID_W:0] group = mar_flit::group(head, mar_probe::mesh_x);
    if (mar_probe::group_packets.exists(group) && mar_probe::group_packets[group] > 0 &&
        mar_probe::group_route[group] != {head.path, 1'(head.lane)})
      mar_log::error($sformatf("%s: group changed path or lane with %0d packets in flight: %s", where(),
                               mar_probe::group_packets[group], mar_flit::describe(head)));
    if (!mar_probe::group_packets.exists(group)) mar_probe::group_packets[group] = 0;
    mar_probe::group_packets[group]++;
    mar_probe::group_route[group] = {head.path, 1'(head.lane)};
    mar_probe::group_axi_id[group] = head.axi_id;
  endfunction

  // Find the entry of a leaving head
  function automatic bit find_entry(logic [`MAR_FLIT_W-1:0] flit, output entry_t entry);
    logic [`MAR_FLIT_W-1:0] key = mar_flit::key_with_time(flit);
    logic [`MAR_FLIT_W-1:0] bare = mar_flit::key(flit);
    if (present.exists(key) && present[key].size() > 0) begin
      entry = present[key].pop_front();
      if (present[key].size() == 0) present.delete(key);
      return 1;
    end
    if (fresh.exists(bare) && fresh[bare].size() > 0) begin
      entry = fresh[bare].pop_front();
      if (fresh[bare].size() == 0) fresh.delete(bare);
      return 1;
    end
    return 0;
  endfunction

  // Check a leaving head
  task automatic check_exit(int port, logic [`MAR_VC_W-1:0] vc, logic [`MAR_FLIT_W-1:0] flit);
    int cur_x = int'(node_x);
    int cur_y = int'(node_y);
    mar_packet_t head = mar_flit::decode(flit);
    logic [`MAR_SET_W-1:0] allowed;
    logic [`MAR_SET_W-1:0] taken;
    entry_t entry;
    int moving;
    int latency;
    int hops;

    if (!find_entry(flit, entry)) begin
      mar_log::error($sformatf("%s port %0d: head leaves that never entered: %s", where(), port,
                               mar_flit::describe(head)));
      return;
    end
    held_heads--;
    mar_probe::router_heads[int'(node_y) * mar_probe::mesh_x + int'(node_x)] = held_heads;
    mar_probe::heads_checked++;
    if (!head.header) mar_cover::hit("route_headless_hops");

    // The source router writes TIME with its own time in the injection cycle, and no router changes it later
    if (entry.port == `MAR_PORT_LOCAL && head.stamp != entry.stamp)
      mar_log::error($sformatf("%s: injected in router time 0x%0h, left with TIME 0x%0h: %s", where(), entry.stamp,
                               head.stamp, mar_flit::describe(head)));

    taken = `MAR_SET_W'(1) << port;
    allowed = admissible(int'(head.mode), cur_x, cur_y, head.src_x, head.dst_x, head.dst_y);
    if ((taken & allowed) == 0)
      mar_log::error($sformatf("%s: head from port %0d leaves on port %0d, admissible %b: %s", where(), entry.port,
                               port, allowed, mar_flit::describe(head)));

    // Check class, and lane of strict packets
    if (vc[`MAR_VC_CLASS] != entry.vc[`MAR_VC_CLASS])
      mar_log::error($sformatf("%s: class changed on port %0d: %s", where(), port, mar_flit::describe(head)));
    if (head.strict && (vc[`MAR_VC_LANE] != entry.vc[`MAR_VC_LANE] || int'(vc[`MAR_VC_LANE]) != head.lane))
      mar_log::error($sformatf("%s: strict packet with LANE %0d moved from lane %0d to %0d: %s", where(), head.lane,
                               entry.vc[`MAR_VC_LANE], vc[`MAR_VC_LANE], mar_flit::describe(head)));

    // Check the preferred axis of strict packets
    if (head.strict && $countones(allowed) == 2 && vertical_port(port) != (head.path == 1'b0))
      mar_log::error($sformatf("%s: strict path %0d packet left on port %0d of %b: %s", where(), head.path, port,
                               allowed, mar_flit::describe(head)));

    // Check that a packet in its destination's column stays there
    if (head.src_x == head.dst_x && !(vertical_port(port) || port == `MAR_PORT_LOCAL))
      mar_log::error($sformatf("%s: packet split off its column on port %0d: %s", where(), port,
                               mar_flit::describe(head)));

    // Check turns apart from the set
    moving = travel(entry.port);
    if (port != `MAR_PORT_LOCAL && moving != `MAR_PORT_LOCAL) begin
      if ((moving == `MAR_PORT_NORTH && port == `MAR_PORT_SOUTH) ||
          (moving == `MAR_PORT_SOUTH && port == `MAR_PORT_NORTH) ||
          (moving == `MAR_PORT_EAST && port == `MAR_PORT_WEST) ||
          (moving == `MAR_PORT_WEST && port == `MAR_PORT_EAST))
        mar_log::error($sformatf("%s: U-turn: %s", where(), mar_flit::describe(head)));
      if (head.mode == `MAR_MODE_XY && vertical_port(moving) && !vertical_port(port))
        mar_log::error($sformatf("%s: XY packet turned from Y to X: %s", where(), mar_flit::describe(head)));
      if (head.mode != `MAR_MODE_XY && cur_x % 2 == 0 && moving == `MAR_PORT_EAST && vertical_port(port))
        mar_log::error($sformatf("%s: east-to-%s turn in an even column: %s", where(),
                                 port == `MAR_PORT_NORTH ? "north" : "south", mar_flit::describe(head)));
      if (head.mode != `MAR_MODE_XY && cur_x % 2 == 1 && vertical_port(moving) && port == `MAR_PORT_WEST)
        mar_log::error($sformatf("%s: turn to west in an odd column: %s", where(), mar_flit::describe(head)));
    end

    // Measure single-flit packets from injection to ejection, both cycles counted
    if (port == `MAR_PORT_LOCAL && head.header && mar_probe::inject_cycle.exists(mar_flit::key(flit)) &&
        head.kind inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_RSP}) begin
      latency = int'(mar_probe::mesh_cycle - mar_probe::inject_cycle[mar_flit::key(flit)]) + 1;
      hops = (head.src_x > head.dst_x ? head.src_x - head.dst_x : head.dst_x - head.src_x);
      hops += (head.src_y > head.dst_y ? head.src_y - head.dst_y : head.dst_y - head.src_y);
      mar_probe::latency_samples.push_back(latency);
      mar_probe::latency_hops.push_back(hops);
    end
    if (port == `MAR_PORT_LOCAL) mar_probe::inject_cycle.delete(mar_flit::key(flit));
  endtask

  // Start the network time of a packet once its identity is known on the injection link
  task automatic injected_packet(int vc, mar_packet_t packet, longint head_cycle, logic [`MAR_TIME_W-1:0] stamp,
                                 mar_identity_t identity);
    mar_network_entry_t entry;
    if (!packet.header && packet.kind != `MAR_PKT_RD_RSP)
      mar_log::error($sformatf("%s: headless packet with reorder TYPE %0d: %s", where(), packet.kind,
                               mar_flit::describe(packet)));
    if (!packet.header && packet.path != packet.packet_number[0])
      mar_log::error($sformatf("%s: read response path is not PKT_NUM bit 0: %s", where(),
                               mar_flit::describe(packet)));
    if (!packet.header && (packet.flits < 2 || packet.flits > `MAR_PKT_FLITS ||
                           packet.resp inside {`MAR_RESP_SLVERR, `MAR_RESP_DECERR}))
      mar_log::error($sformatf("%s: headless read response with FLITS %0d and RESP %0d: %s", where(), packet.flits,
                               packet.resp, mar_flit::describe(packet)));
    entry.cycle = head_cycle;
    entry.stamp = stamp;
    entry.mesh_time = injecting_time[vc];
    mar_probe::network_entries[identity].push_back(entry);
  endtask

  // Close the network time of a packet at its tail on the ejection link
  task automatic ejected_tail(int vc);
    longint taken;
    if (!ejecting_known[vc]) return;
    ejecting_known[vc] = 0;
    taken = mar_probe::mesh_cycle - ejecting[vc].cycle;
    mar_probe::packets_timed++;
    if (taken > mar_probe::network_time_most) mar_probe::network_time_most = taken;
    if (taken >= MAR_NETWORK_TIME_LIMIT)
      mar_log::error($sformatf("%s: a packet was %0d cycles in the network, from its head on the injection link to its tail here, past the %0d cycles in which its age is exact",
                               where(), taken, MAR_NETWORK_TIME_LIMIT));
  endtask

  // Match an ejected packet with its injection once its identity is known
  task automatic ejected_packet(int vc, mar_packet_t packet, logic [`MAR_FLIT_W-1:0] head_flit, longint head_cycle,
                                mar_identity_t identity);
    mar_network_entry_t entry;
    bit [`MAR_NODE_W+`MAR_RID_W:0] group;
    logic [`MAR_PKT_NUM_W-1:0] step;
    int lane = int'(vc % `MAR_LANES);
    int flits;

    if (packet.dst_x != int'(node_x) || packet.dst_y != int'(node_y))
      mar_log::error($sformatf("%s: packet ejected away from its destination: %s", where(),
                               mar_flit::describe(packet)));
    if (!packet.header && packet.kind != `MAR_PKT_RD_RSP)
      mar_log::error($sformatf("%s: headless packet ejected with reorder TYPE %0d: %s", where(), packet.kind,
                               mar_flit::describe(packet)));

    // Count the packet shapes and how the second flit of a headless packet followed its first
    if (mar_flit::response(packet)) begin
      flits = packet.header ? mar_flit::data_after_header(packet) : int'(packet.flits);
      if (packet.kind == `MAR_PKT_RD_RSP && flits <= `MAR_PKT_FLITS) mar_probe::responses_by_flits[lane][flits]++;
    end
    if (!packet.header) begin
      mar_probe::headless_ejected[lane]++;
      if (mar_probe::tile_reset_cycle[node_index()] > head_cycle)
        mar_cover::hit("cc_tile_reset_headless_half_ejected");
      if (mar_probe::mesh_cycle == head_cycle + 1) mar_probe::headless_second_next[lane]++;
      else mar_probe::headless_second_gap[lane]++;
    end

    if (!mar_probe::network_entries.exists(identity) || mar_probe::network_entries[identity].size() == 0) begin
      mar_log::error($sformatf("%s: ejected packet never seen on an injection link: %s", where(),
                               mar_flit::describe(packet)));
    end else begin
      entry = mar_probe::network_entries[identity].pop_front();
      if (mar_probe::network_entries[identity].size() == 0) mar_probe::network_entries.delete(identity);
      if (head_flit[`MAR_RT_TIME] != entry.stamp)
        mar_log::error($sformatf("%s: TIME 0x%0h on the ejection link, the source router's time at injection was 0x%0h: %s",
                                 where(), head_flit[`MAR_RT_TIME], entry.stamp, mar_flit::describe(packet)));
      ejecting[vc] = entry;
      ejecting_known[vc] = 1;

      // Log TIME as it leaves the network, with the mesh time at both ends
      if (mar_probe::stamp_log_on)
        mar_probe::stamp_log.push_back('{node_index(), packet, entry.mesh_time, mesh_time});
    end

    // Close one packet of the group when its response reaches the requester
    if (!mar_flit::response(packet)) return;
    group = mar_flit::group(packet, mar_probe::mesh_x);
    if (!mar_probe::group_packets.exists(group) || mar_probe::group_packets[group] == 0)
      mar_log::error($sformatf("%s: response with no request in flight: %s", where(), mar_flit::describe(packet)));
    else mar_probe::group_packets[group]--;

    // Count read responses that overtake an earlier packet of their group
    if (packet.kind != `MAR_PKT_RD_RSP) return;
    if (mar_probe::last_packet.exists(group)) begin
      step = packet.packet_number - `MAR_PKT_NUM_W'(mar_probe::last_packet[group]);
      if (step[`MAR_PKT_NUM_W-1]) mar_probe::packets_overtaken++;
    end
    if (!mar_probe::last_packet.exists(group) || !step[`MAR_PKT_NUM_W-1])
      mar_probe::last_packet[group] = int'(packet.packet_number);
  endtask

  // Follow the packets on the injection and ejection links
  task automatic follow_local();
    mar_packet_t packet;
    logic [`MAR_FLIT_W-1:0] head_flit;
    longint head_cycle;
    mar_identity_t identity;
    int vc;

    if (s_flit_valid[`MAR_PORT_LOCAL]) begin
      vc = int'(s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]);
      if (s_flit_head[`MAR_PORT_LOCAL]) begin
        injecting_stamp[vc] = router_time[`MAR_CYCLE_W-1:`MAR_TIME_SHIFT];
        injecting_time[vc] = mesh_time;
      end
      if (injection.take(vc, s_flit_head[`MAR_PORT_LOCAL], s_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W],
                         packet, head_flit, head_cycle, identity))
        injected_packet(vc, packet, head_cycle, injecting_stamp[vc], identity);
    end

    if (m_flit_valid[`MAR_PORT_LOCAL]) begin
      vc = int'(m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]);
      if (m_flit_head[`MAR_PORT_LOCAL]) ejecting_known[vc] = 0;
      if (ejection.take(vc, m_flit_head[`MAR_PORT_LOCAL], m_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W],
                        packet, head_flit, head_cycle, identity))
        ejected_packet(vc, packet, head_flit, head_cycle, identity);
      if (m_flit_tail[`MAR_PORT_LOCAL]) ejected_tail(vc);
    end
    mar_probe::half_ejected[node_index()] = waiting_flits();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (armed && in_service && waiting_flits() > 0) mar_cover::hit("cc_mesh_reset_headless_half_ejected");
      in_service = 0;
      mar_probe::half_ejected[node_index()] = 0;
      present.delete();
      fresh.delete();
      held_heads = 0;
      injection.clear();
      ejection.clear();
      foreach (ejecting_known[vc]) ejecting_known[vc] = 0;
      router_time = '0;
      mesh_time = 0;
      mar_probe::group_packets.delete();
      mar_probe::network_entries.delete();
      mar_probe::router_heads[int'(node_y) * mar_probe::mesh_x + int'(node_x)] = 0;
      armed = 1;
    end else if (armed) begin
      in_service = 1;
      if (mar_probe::checkers_on) begin
        for (int port = 0; port < `MAR_PORTS; port++)
          if (s_flit_valid[port] && s_flit_head[port])
            check_entry(port, s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W], s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]);
        for (int port = 0; port < `MAR_PORTS; port++)
          if (m_flit_valid[port] && m_flit_head[port])
            check_exit(port, m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W], m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]);
        follow_local();
      end
      router_time = router_time + 1'b1;
      mesh_time++;
    end
  end

endmodule

// Cover monitor bound to a router

module mar_cover_monitor (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic [`MAR_PORTS-1:0] s_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] s_flit_vc,
    input logic [`MAR_PORTS-1:0] s_flit_head,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data,
    input logic [`MAR_PORTS-1:0] s_credit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] s_credit_vc,
    input logic [`MAR_PORTS-1:0] m_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc,
    input logic [`MAR_PORTS-1:0] m_flit_head,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data
);
  import mar_tb_pkg::*;

  // Remember the input port of each head inside the router, keyed by the head without SET and TIME
  int entered[logic [`MAR_FLIT_W-1:0]][$];
  int node;
  bit armed = 0;
  longint cycle_count = 0;

  // Number the class-1 packets on the ejection link, and keep the fields of each once they are known
  mar_assembler ejection = new();
  longint eject_serial[`MAR_NUM_VC];
  longint next_serial = 0;
  mar_packet_t serial_packet[longint];
  longint last_eject_cycle = -10;
  longint last_eject_serial;

  // Pairs of packets whose flits were ejected in consecutive cycles, judged once both are known
  longint pair_first[$];
  longint pair_second[$];

  // Count the write data flits still to come on each request lane of the injection link
  int request_flits_left[2];

  // Register the fixed points once, so unhit ones still report
  initial begin
    string points[$] = '{
        "cc_column_no_split", "cc_split_last_first", "cc_group_reuse_at_landing",
        "cc_group_flip_at_landing", "cc_tile_reset_reads", "cc_narrow_sparse_write",
        "cc_narrow_unaligned_read", "read_packet_overtook", "link_vc_req_lane0", "link_vc_req_lane1",
        "link_vc_rsp_lane0", "link_vc_rsp_lane1", "turn_east_north_odd", "turn_east_south_odd",
        "turn_west_north_even", "turn_west_north_odd", "turn_west_south_even", "turn_west_south_odd",
        "turn_north_east_even", "turn_north_east_odd", "turn_south_east_even", "turn_south_east_odd",
        "turn_north_west_even", "turn_south_west_even", "fallback_taken", "fallback_taken_at_source",
        "fallback_refused", "rresp_okay", "rresp_exokay", "rresp_slverr", "rresp_decerr", "bresp_okay",
        "bresp_exokay", "bresp_slverr", "bresp_decerr", "burst_incr_read", "burst_incr_write",
        "burst_wrap_read", "burst_wrap_write", "burst_fixed_read", "burst_fixed_write",
        "burst_split_read", "burst_split_write", "reset_mesh_alone_first_cycle_access",
        "reset_tile_alone_first_cycle_access", "cc_write_responses_back_to_back",
        "cc_write_responses_back_to_back_mixed", "cc_read_packets_back_to_back",
        "cc_read_packets_back_to_back_mixed", "cc_target_r_and_b_same_edge", "cc_group_reopen_other_lane",
        "cc_request_lanes_interleaved", "cc_loose_choice_at_thresh_zero", "cc_split_last_first_headless",
        "route_headless_hops", "eject_headless_second_next", "eject_headless_second_gap",
        "eject_read_error_lane0", "eject_read_error_lane1", "eject_read_one_flit_lane0",
        "eject_read_one_flit_lane1", "eject_read_two_flits_lane0", "eject_read_two_flits_lane1",
        "eject_read_eight_flits_lane0", "eject_read_eight_flits_lane1", "cc_tile_reset_headless_half_ejected",
        "cc_mesh_reset_headless_half_ejected", "cc_target_store_full_ejection"
    };
    foreach (points[index]) mar_cover::define(points[index]);
  end

  function automatic logic [`MAR_SET_W-1:0] admissible(int mode, int cur_x, int cur_y, int src_x,
                                                        int dst_x, int dst_y);
    int step_x = dst_x - cur_x;
    int step_y = dst_y - cur_y;
    logic [`MAR_SET_W-1:0] vertical = step_y > 0 ? `MAR_SET_NORTH : `MAR_SET_SOUTH;
    logic [`MAR_SET_W-1:0] result = '0;
    if (step_x == 0 && step_y == 0) return `MAR_SET_LOCAL;
    if (mode == `MAR_MODE_XY) return step_x > 0 ? `MAR_SET_EAST : step_x < 0 ? `MAR_SET_WEST : vertical;
    if (step_x == 0) return vertical;
    if (step_x > 0) begin
      if (step_y == 0) return `MAR_SET_EAST;
      if (cur_x % 2 == 1 || cur_x == src_x) result |= vertical;
      if (dst_x % 2 == 1 || step_x != 1) result |= `MAR_SET_EAST;
      return result;
    end
    result = `MAR_SET_WEST;
    if (cur_x % 2 == 0 && step_y != 0) result |= vertical;
    return result;
  endfunction

  function automatic string direction(int port);
    case (port)
      `MAR_PORT_NORTH: return "north";
      `MAR_PORT_EAST: return "east";
      `MAR_PORT_SOUTH: return "south";
      `MAR_PORT_WEST: return "west";
      default: return "local";
    endcase
  endfunction

  // Name the travel direction of a head by the port it entered on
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

  // Log a head of a group for the test that follows it
  function automatic void log_group_event(bit [16:0] group, bit response, mar_packet_t head, int lane);
    mar_group_event_t event_entry;
    if (!mar_probe::group_events_on) return;
    event_entry.cycle = mar_probe::mesh_cycle;
    event_entry.response = response;
    event_entry.path = head.path;
    event_entry.lane = 1'(lane);
    event_entry.packet_number = 8'(head.packet_number);
    mar_probe::group_events[group].push_back(event_entry);
  endfunction

  // Note an injected request: its burst and its group
  function automatic void injected(mar_packet_t head);
    bit [15:0] key = {8'(node), 8'(head.axi_id)};
    bit [16:0] group = {head.kind == `MAR_PKT_WR_REQ, key};
    mar_read_packet_t packet;
    bit same_cycle;

    // Spot a group that starts again just after its last response landed
    if (!mar_probe::group_in_flight.exists(group)) mar_probe::group_in_flight[group] = 0;
    if (mar_probe::group_in_flight[group] == 0 && mar_probe::group_landed_cycle.exists(group) &&
        mar_probe::mesh_cycle - mar_probe::group_landed_cycle[group] <= 3)
      mar_cover::hit("cc_group_reuse_at_landing");

    // Count the first packet of a group that restarted at its last handshake on a new PATH or LANE
    if (mar_probe::group_restarts.exists(group) && mar_probe::group_restarts[group].size() > 0) begin
      same_cycle = mar_probe::group_restarts[group].pop_front();
      if (mar_probe::group_issued_route.exists(group) &&
          mar_probe::group_issued_route[group] != {head.path, 1'(head.lane)}) begin
        mar_cover::hit("cc_group_flip_at_landing");
        if (same_cycle) mar_probe::group_flips_same_cycle++;
      end
    end
    // Spot a group that starts again on the other lane once all its responses landed
    if (mar_probe::group_in_flight[group] == 0 && mar_probe::group_issued_route.exists(group) &&
        mar_probe::group_issued_route[group][0] != 1'(head.lane))
      mar_cover::hit("cc_group_reopen_other_lane");
    mar_probe::group_issued_route[group] = {head.path, 1'(head.lane)};
    mar_probe::group_in_flight[group]++;
    log_group_event(group, 0, head, head.lane);
    if (head.kind != `MAR_PKT_RD_REQ) return;

    // Give each read packet its burst, in AR order per ID
    if (!mar_probe::read_bursts.exists(key) || mar_probe::read_bursts[key].size() == 0) return;
    if (!mar_probe::pieces_injected.exists(key)) mar_probe::pieces_injected[key] = 0;
    mar_probe::pieces_injected[key]++;
    packet.serial = mar_probe::read_bursts[key][0].serial;
    packet.pieces = mar_probe::read_bursts[key][0].pieces;
    packet.packet_number = 8'(head.packet_number);
    packet.last = mar_probe::pieces_injected[key] >= packet.pieces;
    if (packet.last) begin
      void'(mar_probe::read_bursts[key].pop_front());
      mar_probe::pieces_injected[key] = 0;
    end
    mar_probe::read_packets[key].push_back(packet);
  endfunction

  // Note a response landing at its requester, with the AXI ID of its group for a headless one
  function automatic void landed(mar_packet_t head, int lane);
    bit [`MAR_NODE_W+`MAR_RID_W:0] rid_group = mar_flit::group(head, mar_probe::mesh_x);
    int axi_id = head.axi_id >= 0 ? head.axi_id :
        mar_probe::group_axi_id.exists(rid_group) ? mar_probe::group_axi_id[rid_group] : -1;
    bit [15:0] key = {8'(node), 8'(axi_id)};
    bit [16:0] group = {head.kind == `MAR_PKT_WR_RSP, key};
    int position = -1;
    int same_burst = 0;
    mar_read_packet_t packet;

    if (axi_id < 0) return;
    head.axi_id = axi_id;
    if (mar_probe::head_log_on) mar_probe::ejected_heads[node].push_back(head);
    if (mar_probe::group_in_flight.exists(group) && mar_probe::group_in_flight[group] > 0) begin
      mar_probe::group_in_flight[group]--;
      if (mar_probe::group_in_flight[group] == 0) begin
        mar_probe::group_landed_cycle[group] = mar_probe::mesh_cycle;
        mar_probe::group_landed_route[group] = {head.path, 1'(lane)};
      end
    end
    log_group_event(group, 1, head, lane);
    if (head.kind != `MAR_PKT_RD_RSP || !mar_probe::read_packets.exists(key)) return;

    // Find the packet and count its burst's packets still out
    foreach (mar_probe::read_packets[key][index])
      if (position < 0 && mar_probe::read_packets[key][index].packet_number == 8'(head.packet_number))
        position = index;
    if (position < 0) return;
    packet = mar_probe::read_packets[key][position];
    foreach (mar_probe::read_packets[key][index])
      if (mar_probe::read_packets[key][index].serial == packet.serial) same_burst++;
    if (position > 0) mar_cover::hit("read_packet_overtook");
    if (packet.last && packet.pieces > 1 && same_burst == packet.pieces) begin
      mar_cover::hit("cc_split_last_first");
      if (!head.header) mar_cover::hit("cc_split_last_first_headless");
    end
    mar_probe::read_packets[key].delete(position);
  endfunction

  // Judge a pair of packets ejected back to back once both are known: two packets of one group
  function automatic void judge_pairs();
    int index = 0;
    while (index < pair_first.size()) begin
      mar_packet_t first;
      mar_packet_t second;
      string kind;
      if (!serial_packet.exists(pair_first[index]) || !serial_packet[pair_first[index]].order_known ||
          !serial_packet.exists(pair_second[index]) || !serial_packet[pair_second[index]].order_known) begin
        index++;
        continue;
      end
      first = serial_packet[pair_first[index]];
      second = serial_packet[pair_second[index]];
      if (first.rid == second.rid && first.kind == second.kind) begin
        kind = second.kind == `MAR_PKT_WR_RSP ? "cc_write_responses_back_to_back" : "cc_read_packets_back_to_back";
        mar_cover::hit(kind);
        if (first.resp != second.resp) mar_cover::hit({kind, "_mixed"});
      end
      pair_first.delete(index);
      pair_second.delete(index);
    end
  endfunction

  // Spot a class-1 flit ejected in the cycle after a flit of another packet of its group
  function automatic void ejected();
    logic [`MAR_FLIT_W-1:0] flit = m_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W];
    int vc = int'(m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]);
    mar_packet_t packet;
    logic [`MAR_FLIT_W-1:0] head_flit;
    longint head_cycle;
    mar_identity_t identity;
    if (!m_flit_valid[`MAR_PORT_LOCAL] || !m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+`MAR_VC_CLASS]) return;
    if (m_flit_head[`MAR_PORT_LOCAL]) eject_serial[vc] = next_serial++;
    if (ejection.take(vc, m_flit_head[`MAR_PORT_LOCAL], flit, packet, head_flit, head_cycle, identity)) begin
      serial_packet[eject_serial[vc]] = packet;
      ejected_shape(vc, packet, head_cycle);
    end
    if (last_eject_cycle == cycle_count - 1 && last_eject_serial != eject_serial[vc]) begin
      pair_first.push_back(last_eject_serial);
      pair_second.push_back(eject_serial[vc]);
    end
    last_eject_cycle = cycle_count;
    last_eject_serial = eject_serial[vc];
    judge_pairs();

    // Forget packets no pair can still name
    foreach (serial_packet[serial])
      if (serial < next_serial - 8) serial_packet.delete(serial);
  endfunction

  // Count read response shapes per ejection VC, and how a headless packet's second flit followed its first
  function automatic void ejected_shape(int vc, mar_packet_t packet, longint head_cycle);
    string lane = $sformatf("_lane%0d", vc % `MAR_LANES);
    if (!packet.header)
      mar_cover::hit(mar_probe::mesh_cycle == head_cycle + 1 ? "eject_headless_second_next" :
                     "eject_headless_second_gap");
    if (packet.kind != `MAR_PKT_RD_RSP) return;
    if (packet.header && packet.resp inside {`MAR_RESP_SLVERR, `MAR_RESP_DECERR}) mar_cover::hit({"eject_read_error", lane});
    else if (packet.flits == 1) mar_cover::hit({"eject_read_one_flit", lane});
    else if (packet.flits == 2) mar_cover::hit({"eject_read_two_flits", lane});
    else if (packet.flits == `MAR_PKT_FLITS) mar_cover::hit({"eject_read_eight_flits", lane});
  endfunction

  // Spot a request flit sent on one lane while the other lane's write packet is unfinished
  function automatic void injected_flit();
    logic [`MAR_FLIT_W-1:0] flit = s_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W];
    int lane = int'(s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+`MAR_VC_LANE]);
    if (!s_flit_valid[`MAR_PORT_LOCAL] || s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+`MAR_VC_CLASS]) return;
    if (request_flits_left[1-lane] > 0) mar_cover::hit("cc_request_lanes_interleaved");
    if (s_flit_head[`MAR_PORT_LOCAL])
      request_flits_left[lane] = flit[`MAR_H_TYPE] == `MAR_PKT_WR_REQ ? int'(flit[`MAR_H_FLITS]) : 0;
    else if (request_flits_left[lane] > 0)
      request_flits_left[lane]--;
  endfunction

  // Classify one hop of a head
  function automatic void hop(int from_port, int port, mar_packet_t head);
    int cur_x = int'(node_x);
    int cur_y = int'(node_y);
    int moving = travel(from_port);
    logic [`MAR_SET_W-1:0] allowed;
    bit preferred;
    string parity;

    if (cur_x % 2 == 1) parity = "odd";
    else parity = "even";
    if (port != `MAR_PORT_LOCAL && moving != `MAR_PORT_LOCAL && vertical_port(moving) != vertical_port(port) &&
        head.mode != `MAR_MODE_XY)
      mar_cover::hit({"turn_", direction(moving), "_", direction(port), "_", parity});

    // Judge fallback against the preferred axis of the path bit
    allowed = admissible(int'(head.mode), cur_x, cur_y, head.src_x, head.dst_x, head.dst_y);
    if (!head.strict && head.mode == `MAR_MODE_DP && $countones(allowed) == 2 && port != `MAR_PORT_LOCAL) begin
      preferred = vertical_port(port) == (head.path == 1'b0);
      if (preferred) mar_cover::hit("fallback_refused");
      else mar_cover::hit("fallback_taken");
      if (!preferred && from_port == `MAR_PORT_LOCAL) mar_cover::hit("fallback_taken_at_source");
    end

    // Count packets that stay in the destination's column on the X-first path
    if (port == `MAR_PORT_LOCAL && head.header && head.src_x == head.dst_x && head.src_y != head.dst_y && head.path &&
        head.mode == `MAR_MODE_DP)
      mar_cover::hit("cc_column_no_split");
  endfunction

  // Track the credits the interface holds on each injection VC
  task automatic injection_credits();
    int vc;
    bit [1:0] stalled;
    for (vc = 0; vc < `MAR_NUM_VC; vc++) begin
      if (s_flit_valid[`MAR_PORT_LOCAL] && int'(s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]) == vc)
        mar_probe::injection_held[node][vc]++;
      if (s_credit_valid[`MAR_PORT_LOCAL] && int'(s_credit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]) == vc)
        mar_probe::injection_held[node][vc]--;
    end

    // Count response-lane stalls and the other lane's heads during them
    for (int lane = 0; lane < 2; lane++) begin
      stalled[lane] = mar_probe::injection_held[node][2+lane] >= `MAR_VC_DEPTH;
      if (stalled[lane]) begin
        mar_probe::lane_stall_run[node][lane]++;
        mar_probe::lane_stall_cycles[node][lane]++;
        if (mar_probe::lane_stall_run[node][lane] > mar_probe::lane_stall_longest[node][lane])
          mar_probe::lane_stall_longest[node][lane] = mar_probe::lane_stall_run[node][lane];
      end else begin
        mar_probe::lane_stall_run[node][lane] = 0;
      end
    end
    if (s_flit_valid[`MAR_PORT_LOCAL] && s_flit_head[`MAR_PORT_LOCAL] &&
        s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+`MAR_VC_CLASS]) begin
      vc = int'(s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+`MAR_VC_LANE]);
      mar_probe::response_heads[node][vc]++;
      if (stalled[1-vc]) mar_probe::other_lane_heads[node][1-vc]++;
    end
  endtask

  // Note the requests on the injection link and the responses landing on the ejection link
  mar_assembler landing = new();

  function automatic void follow_local();
    mar_packet_t packet;
    logic [`MAR_FLIT_W-1:0] head_flit;
    longint head_cycle;
    mar_identity_t identity;
    int vc;
    if (s_flit_valid[`MAR_PORT_LOCAL] && s_flit_head[`MAR_PORT_LOCAL]) begin
      packet = mar_flit::decode(s_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W]);
      if (packet.header && packet.kind inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_REQ}) begin
        injected(packet);
        if (mar_probe::head_log_on) mar_probe::injected_heads[node].push_back(packet);
      end
    end
    if (!m_flit_valid[`MAR_PORT_LOCAL]) return;
    vc = int'(m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]);
    if (landing.take(vc, m_flit_head[`MAR_PORT_LOCAL], m_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W], packet,
                     head_flit, head_cycle, identity) && mar_flit::response(packet))
      landed(packet, vc % `MAR_LANES);
  endfunction

  always @(posedge clk) begin
    logic [`MAR_FLIT_W-1:0] flit;
    logic [`MAR_FLIT_W-1:0] key;
    int from_port;
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    cycle_count++;
    if (!rst_n) begin
      entered.delete();
      request_flits_left = '{0, 0};
      last_eject_cycle = -10;
      ejection.clear();
      landing.clear();
      pair_first.delete();
      pair_second.delete();
      for (int vc = 0; vc < `MAR_NUM_VC; vc++) mar_probe::injection_held[node][vc] = 0;
      for (int lane = 0; lane < 2; lane++) mar_probe::lane_stall_run[node][lane] = 0;
      armed = 1;
    end else if (armed && mar_probe::checkers_on) begin
      injection_credits();
      injected_flit();
      ejected();
      follow_local();
      for (int port = 0; port < `MAR_PORTS; port++) begin
        if (!(s_flit_valid[port] && s_flit_head[port])) continue;
        flit = s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W];
        entered[mar_flit::key(flit)].push_back(port);
        if (port != `MAR_PORT_LOCAL && s_flit_vc[port*`MAR_VC_W+`MAR_VC_CLASS])
          mar_cover::hit($sformatf("link_vc_rsp_lane%0d", s_flit_vc[port*`MAR_VC_W+`MAR_VC_LANE]));
        else if (port != `MAR_PORT_LOCAL)
          mar_cover::hit($sformatf("link_vc_req_lane%0d", s_flit_vc[port*`MAR_VC_W+`MAR_VC_LANE]));
      end
      for (int port = 0; port < `MAR_PORTS; port++) begin
        if (!(m_flit_valid[port] && m_flit_head[port])) continue;
        flit = m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W];
        key = mar_flit::key(flit);
        if (!entered.exists(key) || entered[key].size() == 0) continue;
        from_port = entered[key].pop_front();
        if (entered[key].size() == 0) entered.delete(key);
        hop(from_port, port, mar_flit::decode(flit));
      end
    end
  end

endmodule

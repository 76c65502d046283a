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

  // Remember the input port of each head inside the router
  int entered[logic [127:0]][$];
  int node;
  bit armed = 0;
  longint cycle_count = 0;

  // Follow the packet on each ejection VC, and the last class-1 flit ejected
  bit [15:0] eject_key[`MAR_NUM_VC];
  bit [7:0] eject_packet[`MAR_NUM_VC];
  bit [1:0] eject_resp[`MAR_NUM_VC];
  bit [2:0] eject_type[`MAR_NUM_VC];
  longint last_eject_cycle = -10;
  bit [15:0] last_eject_key;
  bit [7:0] last_eject_packet;
  bit [1:0] last_eject_resp;
  bit [2:0] last_eject_type;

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
        "cc_request_lanes_interleaved", "cc_loose_choice_at_thresh_zero"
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
  function automatic void log_group_event(bit [16:0] group, bit response, logic [`MAR_FLIT_W-1:0] head);
    mar_group_event_t event_entry;
    if (!mar_probe::group_events_on) return;
    event_entry.cycle = mar_probe::mesh_cycle;
    event_entry.response = response;
    event_entry.path = head[`MAR_H_PATH];
    event_entry.lane = head[`MAR_H_LANE];
    event_entry.packet_number = head[`MAR_H_PKT_NUM];
    mar_probe::group_events[group].push_back(event_entry);
  endfunction

  // Note an injected request: its burst and its group
  function automatic void injected(logic [`MAR_FLIT_W-1:0] head);
    bit [15:0] key = {8'(node), head[`MAR_H_AXI_ID]};
    bit [16:0] group = {head[`MAR_H_TYPE] == `MAR_PKT_WR_REQ, key};
    mar_read_packet_t packet;
    bit same_cycle;
    bit expected_path;

    // Spot a group that starts again just after its last response landed
    if (!mar_probe::group_in_flight.exists(group)) mar_probe::group_in_flight[group] = 0;
    if (mar_probe::group_in_flight[group] == 0 && mar_probe::group_landed_cycle.exists(group) &&
        mar_probe::mesh_cycle - mar_probe::group_landed_cycle[group] <= 3)
      mar_cover::hit("cc_group_reuse_at_landing");

    // Count the first packet of a group that restarted at its last handshake on a new PATH or LANE
    if (mar_probe::group_restarts.exists(group) && mar_probe::group_restarts[group].size() > 0) begin
      same_cycle = mar_probe::group_restarts[group].pop_front();
      expected_path = head[`MAR_H_MODE] == `MAR_MODE_DP ? head[`MAR_H_PKT_NUM] & 1'b1 : 1'b0;
      if (mar_probe::group_issued_route.exists(group) && head[`MAR_H_PATH] == expected_path &&
          mar_probe::group_issued_route[group] != {head[`MAR_H_PATH], head[`MAR_H_LANE]}) begin
        mar_cover::hit("cc_group_flip_at_landing");
        if (same_cycle) mar_probe::group_flips_same_cycle++;
      end
    end
    // Spot a group that starts again on the other lane once all its responses landed
    if (mar_probe::group_in_flight[group] == 0 && mar_probe::group_issued_route.exists(group) &&
        mar_probe::group_issued_route[group][0] != head[`MAR_H_LANE])
      mar_cover::hit("cc_group_reopen_other_lane");
    mar_probe::group_issued_route[group] = {head[`MAR_H_PATH], head[`MAR_H_LANE]};
    mar_probe::group_in_flight[group]++;
    log_group_event(group, 0, head);
    if (head[`MAR_H_TYPE] != `MAR_PKT_RD_REQ) return;

    // Give each read packet its burst, in AR order per ID
    if (!mar_probe::read_bursts.exists(key) || mar_probe::read_bursts[key].size() == 0) return;
    if (!mar_probe::pieces_injected.exists(key)) mar_probe::pieces_injected[key] = 0;
    mar_probe::pieces_injected[key]++;
    packet.serial = mar_probe::read_bursts[key][0].serial;
    packet.pieces = mar_probe::read_bursts[key][0].pieces;
    packet.packet_number = head[`MAR_H_PKT_NUM];
    packet.last = mar_probe::pieces_injected[key] >= packet.pieces;
    if (packet.last) begin
      void'(mar_probe::read_bursts[key].pop_front());
      mar_probe::pieces_injected[key] = 0;
    end
    mar_probe::read_packets[key].push_back(packet);
  endfunction

  // Note a response landing at its requester
  function automatic void landed(logic [`MAR_FLIT_W-1:0] head);
    bit [15:0] key = {8'(node), head[`MAR_H_AXI_ID]};
    bit [16:0] group = {head[`MAR_H_TYPE] == `MAR_PKT_WR_RSP, key};
    int position = -1;
    int same_burst = 0;
    mar_read_packet_t packet;

    if (mar_probe::group_in_flight.exists(group) && mar_probe::group_in_flight[group] > 0) begin
      mar_probe::group_in_flight[group]--;
      if (mar_probe::group_in_flight[group] == 0) begin
        mar_probe::group_landed_cycle[group] = mar_probe::mesh_cycle;
        mar_probe::group_landed_route[group] = {head[`MAR_H_PATH], head[`MAR_H_LANE]};
      end
    end
    log_group_event(group, 1, head);
    if (head[`MAR_H_TYPE] != `MAR_PKT_RD_RSP || !mar_probe::read_packets.exists(key)) return;

    // Find the packet and count its burst's packets still out
    foreach (mar_probe::read_packets[key][index])
      if (position < 0 && mar_probe::read_packets[key][index].packet_number == head[`MAR_H_PKT_NUM])
        position = index;
    if (position < 0) return;
    packet = mar_probe::read_packets[key][position];
    foreach (mar_probe::read_packets[key][index])
      if (mar_probe::read_packets[key][index].serial == packet.serial) same_burst++;
    if (position > 0) mar_cover::hit("read_packet_overtook");
    if (packet.last && packet.pieces > 1 && same_burst == packet.pieces) mar_cover::hit("cc_split_last_first");
    mar_probe::read_packets[key].delete(position);
  endfunction

  // Spot a class-1 flit ejected in the cycle after a flit of another packet of its group
  function automatic void ejected();
    logic [`MAR_FLIT_W-1:0] flit = m_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W];
    int vc = int'(m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]);
    bit mixed;
    string kind;
    if (!m_flit_valid[`MAR_PORT_LOCAL] || !m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+`MAR_VC_CLASS]) return;
    if (m_flit_head[`MAR_PORT_LOCAL]) begin
      eject_key[vc] = {8'(node), flit[`MAR_H_AXI_ID]};
      eject_packet[vc] = flit[`MAR_H_PKT_NUM];
      eject_resp[vc] = flit[`MAR_H_RESP];
      eject_type[vc] = flit[`MAR_H_TYPE];
    end
    if (last_eject_cycle == cycle_count - 1 && last_eject_key == eject_key[vc] &&
        last_eject_type == eject_type[vc] && last_eject_packet != eject_packet[vc]) begin
      mixed = last_eject_resp != eject_resp[vc];
      kind = eject_type[vc] == `MAR_PKT_WR_RSP ? "cc_write_responses_back_to_back" : "cc_read_packets_back_to_back";
      mar_cover::hit(kind);
      if (mixed) mar_cover::hit({kind, "_mixed"});
    end
    last_eject_cycle = cycle_count;
    last_eject_key = eject_key[vc];
    last_eject_packet = eject_packet[vc];
    last_eject_resp = eject_resp[vc];
    last_eject_type = eject_type[vc];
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
  function automatic void hop(int from_port, int port, logic [`MAR_FLIT_W-1:0] head);
    int cur_x = int'(node_x);
    int cur_y = int'(node_y);
    int moving = travel(from_port);
    bit strict = head[`MAR_H_STRICT];
    logic [`MAR_SET_W-1:0] allowed;
    bit preferred;
    string parity;

    if (cur_x % 2 == 1) parity = "odd";
    else parity = "even";
    if (port != `MAR_PORT_LOCAL && moving != `MAR_PORT_LOCAL && vertical_port(moving) != vertical_port(port) &&
        head[`MAR_H_MODE] != `MAR_MODE_XY)
      mar_cover::hit({"turn_", direction(moving), "_", direction(port), "_", parity});

    // Judge fallback against the preferred axis of the path bit
    allowed = admissible(int'(head[`MAR_H_MODE]), cur_x, cur_y, int'(head[`MAR_H_SRC_X]),
                         int'(head[`MAR_H_DST_X]), int'(head[`MAR_H_DST_Y]));
    if (!strict && head[`MAR_H_MODE] == `MAR_MODE_DP && $countones(allowed) == 2 && port != `MAR_PORT_LOCAL) begin
      preferred = vertical_port(port) == (head[`MAR_H_PATH] == 1'b0);
      if (preferred) mar_cover::hit("fallback_refused");
      else mar_cover::hit("fallback_taken");
      if (!preferred && from_port == `MAR_PORT_LOCAL) mar_cover::hit("fallback_taken_at_source");
    end

    // Count packets that stay in the destination's column on the X-first path
    if (port == `MAR_PORT_LOCAL && head[`MAR_H_SRC_X] == head[`MAR_H_DST_X] &&
        head[`MAR_H_SRC_Y] != head[`MAR_H_DST_Y] && head[`MAR_H_PATH] && head[`MAR_H_MODE] == `MAR_MODE_DP)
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

  always @(posedge clk) begin
    logic [`MAR_FLIT_W-1:0] head;
    logic [127:0] key;
    int from_port;
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    cycle_count++;
    if (!rst_n) begin
      entered.delete();
      request_flits_left = '{0, 0};
      last_eject_cycle = -10;
      for (int vc = 0; vc < `MAR_NUM_VC; vc++) mar_probe::injection_held[node][vc] = 0;
      for (int lane = 0; lane < 2; lane++) mar_probe::lane_stall_run[node][lane] = 0;
      armed = 1;
    end else if (armed && mar_probe::checkers_on) begin
      injection_credits();
      injected_flit();
      ejected();
      for (int port = 0; port < `MAR_PORTS; port++) begin
        if (!(s_flit_valid[port] && s_flit_head[port])) continue;
        head = s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W];
        entered[head[`MAR_H_USED_W-1:`MAR_SET_W]].push_back(port);
        if (port != `MAR_PORT_LOCAL && s_flit_vc[port*`MAR_VC_W+`MAR_VC_CLASS])
          mar_cover::hit($sformatf("link_vc_rsp_lane%0d", s_flit_vc[port*`MAR_VC_W+`MAR_VC_LANE]));
        else if (port != `MAR_PORT_LOCAL)
          mar_cover::hit($sformatf("link_vc_req_lane%0d", s_flit_vc[port*`MAR_VC_W+`MAR_VC_LANE]));
        if (port == `MAR_PORT_LOCAL && head[`MAR_H_TYPE] inside {`MAR_PKT_RD_REQ, `MAR_PKT_WR_REQ}) begin
          injected(head);
          if (mar_probe::head_log_on) mar_probe::injected_heads[node].push_back(head[`MAR_H_USED_W-1:0]);
        end
      end
      for (int port = 0; port < `MAR_PORTS; port++) begin
        if (!(m_flit_valid[port] && m_flit_head[port])) continue;
        head = m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W];
        key = head[`MAR_H_USED_W-1:`MAR_SET_W];
        if (!entered.exists(key) || entered[key].size() == 0) continue;
        from_port = entered[key].pop_front();
        if (entered[key].size() == 0) entered.delete(key);
        hop(from_port, port, head);
        if (port == `MAR_PORT_LOCAL && head[`MAR_H_TYPE] inside {`MAR_PKT_RD_RSP, `MAR_PKT_WR_RSP}) begin
          landed(head);
          if (mar_probe::head_log_on) mar_probe::ejected_heads[node].push_back(head[`MAR_H_USED_W-1:0]);
        end
      end
    end
  end

endmodule

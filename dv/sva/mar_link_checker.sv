// Link invariant checker bound to a router

`include "mar_defs.vh"

module mar_link_checker (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic [`MAR_PORTS-1:0] s_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] s_flit_vc,
    input logic [`MAR_PORTS-1:0] s_flit_head,
    input logic [`MAR_PORTS-1:0] s_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data,
    input logic [`MAR_PORTS-1:0] s_credit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] s_credit_vc,
    input logic [`MAR_DIRS*`MAR_CONG_W-1:0] s_congestion,
    input logic [`MAR_PORTS-1:0] m_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc,
    input logic [`MAR_PORTS-1:0] m_flit_head,
    input logic [`MAR_PORTS-1:0] m_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data,
    input logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] m_credit_return,
    input logic [`MAR_DIRS*`MAR_CONG_W-1:0] m_congestion
);
  import mar_tb_pkg::*;

  // Count flits sent minus credits returned, per port and VC
  int sent_out[`MAR_PORTS][`MAR_NUM_VC];
  int taken_in[`MAR_PORTS][`MAR_NUM_VC];

  // Count flits still owed to the packet open on each VC
  int owed_out[`MAR_PORTS][`MAR_NUM_VC];
  int owed_in[`MAR_PORTS][`MAR_NUM_VC];
  bit headless_out[`MAR_PORTS][`MAR_NUM_VC];
  bit headless_in[`MAR_PORTS][`MAR_NUM_VC];

  int held[2];
  int node;

  // Bounds on each output's class-1 room in the previous cycle
  int room_most[`MAR_PORTS];
  int room_least[`MAR_PORTS];

  // Start checking at the first reset, because the links carry random state before it
  bit armed = 0;

  function automatic bit edge_port(int port);
    case (port)
      `MAR_PORT_NORTH: return int'(node_y) == mar_probe::mesh_y - 1;
      `MAR_PORT_EAST: return int'(node_x) == mar_probe::mesh_x - 1;
      `MAR_PORT_SOUTH: return node_y == 0;
      `MAR_PORT_WEST: return node_x == 0;
      default: return 0;
    endcase
  endfunction

  // Check packet framing on one VC. A head without a header leaves the count unknown until
  // the reorder fields of its second flit give FLITS.
  localparam int UNKNOWN = -1;

  function automatic int frame(string side, int port, int vc, logic head, logic tail,
                               logic [`MAR_FLIT_W-1:0] data, int owed, bit headless);
    int flits;
    mar_packet_t packet;
    string place = $sformatf("router (%0d,%0d) %s port %0d VC %0d", node_x, node_y, side, port, vc);
    if (head) begin
      if (owed != 0) mar_log::error($sformatf("%s: head inside an open packet", place));
      packet = mar_flit::decode(data);
      if (!packet.header) begin
        if (vc / `MAR_LANES != `MAR_CLASS_RSP)
          mar_log::error($sformatf("%s: head without a header on the request class", place));
        if (tail) mar_log::error($sformatf("%s: head without a header is also a tail", place));
        return tail ? 0 : UNKNOWN;
      end
      flits = mar_flit::data_after_header(packet);
      if (flits > `MAR_PKT_FLITS) mar_log::error($sformatf("%s: head announces %0d data flits", place, flits));
      if (tail != (flits == 0))
        mar_log::error($sformatf("%s: tail %0d on a head with %0d data flits", place, tail, flits));
      return tail ? 0 : flits;
    end
    if (owed == 0) begin
      mar_log::error($sformatf("%s: data flit outside a packet", place));
      return 0;
    end

    // Take the packet length from the reorder fields of a headless packet's second flit
    if (owed == UNKNOWN) begin
      packet = mar_flit::decode(data);
      mar_flit::add_order(packet, data[`MAR_F_STRB]);
      if (packet.kind != `MAR_PKT_RD_RSP || packet.flits < 2 || packet.flits > `MAR_PKT_FLITS ||
          packet.resp inside {`MAR_RESP_SLVERR, `MAR_RESP_DECERR})
        mar_log::error($sformatf("%s: second flit of a headless packet with TYPE %0d, FLITS %0d, RESP %0d",
                                 place, packet.kind, packet.flits, packet.resp));
      owed = packet.flits >= 2 ? int'(packet.flits) - 1 : 1;
    end else if (headless && data[`MAR_F_STRB] != 0) begin
      mar_log::error($sformatf("%s: later data flit of a headless packet with strobe field 0x%08h", place,
                               data[`MAR_F_STRB]));
    end
    owed--;
    if (tail != (owed == 0))
      mar_log::error($sformatf("%s: tail %0d with %0d flits still owed", place, tail, owed));
    return tail ? 0 : owed;
  endfunction

  always @(posedge clk) begin
    int vc;
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (!rst_n) begin
      foreach (sent_out[port, index]) begin
        sent_out[port][index] = 0;
        taken_in[port][index] = 0;
        owed_out[port][index] = 0;
        owed_in[port][index] = 0;
      end
      held[0] = 0;
      held[1] = 0;
      foreach (room_most[port]) begin
        room_most[port] = 2 * `MAR_VC_DEPTH;
        room_least[port] = 2 * `MAR_VC_DEPTH;
      end
      mar_probe::router_flits[node] = 0;
      mar_probe::router_credits[node] = 0;
      armed = 1;
    end else if (armed && mar_probe::checkers_on) begin

      // Check each class-1 report against the free credits and held flits of the cycle before
      for (int port = 1; port < `MAR_PORTS; port++) begin
        int ahead;
        int report;
        ahead = (port + 1) % `MAR_DIRS + 1;
        report = int'(s_congestion[(port-1)*`MAR_CONG_W+:`MAR_CONG_W]);
        if (report > room_most[ahead] || report < room_least[ahead])
          mar_log::error($sformatf("router (%0d,%0d) input %0d: report %0d outside %0d to %0d", node_x,
                                   node_y, port, report, room_least[ahead], room_most[ahead]));
        if (!edge_port(port) && int'(m_congestion[(port-1)*`MAR_CONG_W+:`MAR_CONG_W]) > 2 * `MAR_VC_DEPTH)
          mar_log::error($sformatf("router (%0d,%0d) output %0d: report above %0d", node_x, node_y, port,
                                   2 * `MAR_VC_DEPTH));
      end
      for (int port = 1; port < `MAR_PORTS; port++) begin
        room_most[port] = 2 * `MAR_VC_DEPTH - sent_out[port][`MAR_CLASS_RSP*2] - sent_out[port][`MAR_CLASS_RSP*2+1];
        room_least[port] = room_most[port] > held[`MAR_CLASS_RSP] ? room_most[port] - held[`MAR_CLASS_RSP] : 0;
      end

      for (int port = 0; port < `MAR_PORTS; port++) begin

        // Check the input side
        if (s_flit_valid[port]) begin
          vc = int'(s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
          taken_in[port][vc]++;
          held[vc/2]++;
          mar_probe::in_flits[node][port][vc/2]++;
          if (s_flit_head[port]) mar_probe::in_heads[node][port][vc/2]++;
          if (edge_port(port))
            mar_log::error($sformatf("router (%0d,%0d): flit arrives on edge port %0d", node_x, node_y,
                                     port));
          if (taken_in[port][vc] > `MAR_VC_DEPTH)
            mar_log::error($sformatf("router (%0d,%0d) input %0d VC %0d: %0d flits held against %0d slots",
                                     node_x, node_y, port, vc, taken_in[port][vc], `MAR_VC_DEPTH));
          if (s_flit_head[port]) headless_in[port][vc] = !s_flit_data[port*`MAR_FLIT_W+`MAR_RT_HEADER];
          owed_in[port][vc] = frame("input", port, vc, s_flit_head[port], s_flit_tail[port],
                                    s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W], owed_in[port][vc],
                                    headless_in[port][vc]);
        end
        if (s_credit_valid[port]) begin
          vc = int'(s_credit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
          taken_in[port][vc]--;
          if (taken_in[port][vc] < 0)
            mar_log::error($sformatf("router (%0d,%0d) input %0d VC %0d: credit returned for no flit",
                                     node_x, node_y, port, vc));
        end

        // Check the output side
        if (m_flit_valid[port]) begin
          vc = int'(m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
          sent_out[port][vc]++;
          held[vc/2]--;
          mar_probe::out_flits[node][port][vc/2]++;
          if (!m_flit_head[port] || !m_flit_data[port*`MAR_FLIT_W+`MAR_RT_HEADER])
            mar_probe::out_data_flits[node][port][vc/2]++;
          if (m_flit_head[port]) mar_probe::out_heads[node][port][vc/2]++;
          if (m_flit_tail[port]) mar_probe::out_tails[node][port][vc/2]++;
          if (edge_port(port))
            mar_log::error($sformatf("router (%0d,%0d): flit sent off the mesh on port %0d", node_x,
                                     node_y, port));
          if (sent_out[port][vc] > `MAR_VC_DEPTH)
            mar_log::error($sformatf("router (%0d,%0d) output %0d VC %0d: %0d flits sent without credit",
                                     node_x, node_y, port, vc, sent_out[port][vc]));
          if (held[vc/2] < 0)
            mar_log::error($sformatf("router (%0d,%0d): more class %0d flits out than in", node_x, node_y,
                                     vc / 2));
          if (m_flit_head[port]) headless_out[port][vc] = !m_flit_data[port*`MAR_FLIT_W+`MAR_RT_HEADER];
          owed_out[port][vc] = frame("output", port, vc, m_flit_head[port], m_flit_tail[port],
                                     m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W], owed_out[port][vc],
                                     headless_out[port][vc]);
        end
        for (int credit_vc = 0; credit_vc < `MAR_NUM_VC; credit_vc++) begin
          automatic int returned = int'(m_credit_return[(port*`MAR_NUM_VC+credit_vc)*`MAR_CREDIT_W+:`MAR_CREDIT_W]);
          sent_out[port][credit_vc] -= returned;
          if (sent_out[port][credit_vc] < 0)
            mar_log::error($sformatf("router (%0d,%0d) output %0d VC %0d: credit arrives for no flit",
                                     node_x, node_y, port, credit_vc));
        end
      end

      // Bound the flits held
      if (held[0] + held[1] > `MAR_PORTS * `MAR_NUM_VC * `MAR_VC_DEPTH)
        mar_log::error($sformatf("router (%0d,%0d): %0d flits held", node_x, node_y, held[0] + held[1]));
      mar_probe::router_flits[node] = held[0] + held[1];
      mar_probe::router_credits[node] = 0;
      foreach (sent_out[port, index])
        mar_probe::router_credits[node] += sent_out[port][index] + taken_in[port][index];
    end
  end

  // Name the mesh links at both ends of this router as mar_link_fault does
  function automatic int link_into(int port);
    return mar_link_fault::index(int'(node_x), int'(node_y), port - 1);
  endfunction

  function automatic int link_out_of(int port);
    int direction = port - 1;
    int next_x = int'(node_x) + int'(direction == `MAR_DIR_EAST) - int'(direction == `MAR_DIR_WEST);
    int next_y = int'(node_y) + int'(direction == `MAR_DIR_NORTH) - int'(direction == `MAR_DIR_SOUTH);
    return mar_link_fault::index(next_x, next_y, (direction + 2) % `MAR_DIRS);
  endfunction

  // Record both ends of every mesh link: flits sent for the first time and credits added at
  // the outputs, flits accepted and slots freed at the inputs
  always @(posedge clk) begin
    for (int port = 1; port < `MAR_PORTS; port++) begin
      if (edge_port(port)) continue;
      if (!rst_n) begin
        mar_probe::clear_link(link_into(port));
        mar_probe::clear_link(link_out_of(port));
      end else if (armed && mar_probe::checkers_on) begin
        automatic int sent_vc = int'(m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
        automatic int taken_vc = int'(s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
        automatic int freed_vc = int'(s_credit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
        if (m_flit_valid[port]) begin
          mar_probe::link_sent_flits[link_out_of(port)].push_back(
              {m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W], m_flit_head[port], m_flit_tail[port],
               m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]});
          mar_probe::link_sent[link_out_of(port)][sent_vc]++;
        end
        for (int vc = 0; vc < `MAR_NUM_VC; vc++)
          mar_probe::link_added[link_out_of(port)][vc] +=
              longint'(m_credit_return[(port*`MAR_NUM_VC+vc)*`MAR_CREDIT_W+:`MAR_CREDIT_W]);
        if (s_flit_valid[port]) begin
          mar_probe::link_accepted_flits[link_into(port)].push_back(
              {s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W], s_flit_head[port], s_flit_tail[port],
               s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]});
          mar_probe::link_accepted[link_into(port)][taken_vc]++;
        end
        if (s_credit_valid[port]) mar_probe::link_freed[link_into(port)][freed_vc]++;
      end
    end
  end

  // Check each input link between the edges, once both ends have recorded the cycle: every
  // accepted flit is the oldest one sent, and per VC the flits in flight and the credits
  // freed and not yet added each lie between 0 and the VC depth
  always @(negedge clk) begin
    if (rst_n && armed && mar_probe::checkers_on) begin
      for (int port = 1; port < `MAR_PORTS; port++) begin
        automatic int link;
        if (edge_port(port)) continue;
        link = link_into(port);
        while (mar_probe::link_accepted_flits[link].size() > 0) begin
          automatic logic [`MAR_VC_W+2+`MAR_FLIT_W-1:0] taken = mar_probe::link_accepted_flits[link].pop_front();
          automatic logic [`MAR_VC_W+2+`MAR_FLIT_W-1:0] sent;
          if (mar_probe::link_sent_flits[link].size() == 0) begin
            mar_log::error($sformatf("router (%0d,%0d) input %0d: accepted a flit that was never sent", node_x,
                                     node_y, port));
            continue;
          end
          sent = mar_probe::link_sent_flits[link].pop_front();
          mar_probe::link_flits_matched++;
          if (taken != sent)
            mar_log::error($sformatf("router (%0d,%0d) input %0d: accepted VC %0d head %0d tail %0d payload 0x%0h, the oldest flit sent was VC %0d head %0d tail %0d payload 0x%0h",
                                     node_x, node_y, port, taken[`MAR_FLIT_W+2+:`MAR_VC_W], taken[`MAR_FLIT_W+1],
                                     taken[`MAR_FLIT_W], taken[`MAR_FLIT_W-1:0], sent[`MAR_FLIT_W+2+:`MAR_VC_W],
                                     sent[`MAR_FLIT_W+1], sent[`MAR_FLIT_W], sent[`MAR_FLIT_W-1:0]));
        end
        for (int vc = 0; vc < `MAR_NUM_VC; vc++) begin
          automatic longint in_flight = mar_probe::link_sent[link][vc] - mar_probe::link_accepted[link][vc];
          automatic longint owed = mar_probe::link_freed[link][vc] - mar_probe::link_added[link][vc];
          if (in_flight < 0 || in_flight > `MAR_VC_DEPTH)
            mar_log::error($sformatf("router (%0d,%0d) input %0d VC %0d: %0d flits sent and not accepted", node_x,
                                     node_y, port, vc, in_flight));
          if (owed < 0 || owed > `MAR_VC_DEPTH)
            mar_log::error($sformatf("router (%0d,%0d) input %0d VC %0d: %0d credits freed and not added by the sender",
                                     node_x, node_y, port, vc, owed));
        end
      end
    end
  end

endmodule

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

endmodule

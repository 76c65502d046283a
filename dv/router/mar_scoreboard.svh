// Router scoreboard and route checker

class mar_scoreboard;
  int node_x;
  int node_y;
  mar_packet packets[int];
  mar_packet by_first[string];
  mar_packet open[`MAR_PORTS][`MAR_NUM_VC];
  int last_strict[`MAR_PORTS][`MAR_NUM_VC][`MAR_PORTS];
  int packets_added;
  int packets_done;
  int flits_in;
  int flits_out;
  int fallbacks;
  int preferred_taken;
  int turns[`MAR_PORTS][`MAR_PORTS];
  int kinds[`MAR_MODE_DP+1][2];

  function new();
    clear();
  endfunction

  function void clear();
    packets.delete();
    by_first.delete();
    for (int p = 0; p < `MAR_PORTS; p++)
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        open[p][v] = null;
        for (int o = 0; o < `MAR_PORTS; o++) last_strict[p][v][o] = -1;
      end
    packets_added = 0;
    packets_done = 0;
    flits_in = 0;
    flits_out = 0;
    fallbacks = 0;
    preferred_taken = 0;
    foreach (turns[i, o]) turns[i][o] = 0;
    foreach (kinds[m, k]) kinds[m][k] = 0;
  endfunction

  // Know a packet by the data field of its first flit, which holds a header or random data
  function string key_of(bit [`MAR_FLIT_W-1:0] flit);
    return $sformatf("%h", flit[`MAR_F_DATA]);
  endfunction

  function void add(mar_packet packet);
    string key = key_of(packet.flits[0]);
    if (by_first.exists(key))
      mar_log::error($sformatf("%s: first flit equal to that of packet %0d", packet.describe(),
                               by_first[key].serial));
    packets[packet.serial] = packet;
    by_first[key] = packet;
    packets_added++;
  endfunction

  function bit all_done();
    return packets_done == packets_added;
  endfunction

  // Check the output, VC and lookahead set of a leaving head
  function void check_route(mar_packet packet, int port, bit [`MAR_VC_W-1:0] vc,
                            bit [`MAR_FLIT_W-1:0] head);
    bit [`MAR_SET_W-1:0] set;
    bit [`MAR_SET_W-1:0] next_set;
    int next_x;
    int next_y;
    int in_vc;

    set = mar_route_model::admissible(packet.mode, node_x, node_y, packet.src_x, packet.dst_x,
                                      packet.dst_y);

    if (!set[port])
      mar_log::error($sformatf("%s: left on port %0d, admissible set %b", packet.describe(), port,
                               set));
    if (vc[`MAR_VC_CLASS] != packet.cls[0])
      mar_log::error($sformatf("%s: left on vc %0d of the other class", packet.describe(), vc));
    if (packet.strict && vc[`MAR_VC_LANE] != packet.in_lane[0])
      mar_log::error($sformatf("%s: strict packet changed lane to %0d", packet.describe(),
                               vc[`MAR_VC_LANE]));
    if (packet.strict && mar_route_model::count_of(set) == 2 &&
        port != mar_route_model::preferred(set, packet.path))
      mar_log::error($sformatf("%s: strict packet left on port %0d off its preferred axis",
                               packet.describe(), port));
    if (packet.expect_port >= 0 && port != packet.expect_port)
      mar_log::error($sformatf("%s: left on port %0d, expected port %0d", packet.describe(), port,
                               packet.expect_port));

    // Turn rules, checked apart from the set
    if (port == packet.in_port && port != `MAR_PORT_LOCAL)
      mar_log::error($sformatf("%s: U-turn on port %0d", packet.describe(), port));
    if (packet.mode == `MAR_MODE_XY && mar_route_model::is_y_port(packet.in_port) &&
        (port == `MAR_PORT_EAST || port == `MAR_PORT_WEST))
      mar_log::error($sformatf("%s: XY packet turned from Y to X", packet.describe()));
    if (packet.mode != `MAR_MODE_XY && node_x % 2 == 0 && packet.in_port == `MAR_PORT_WEST &&
        mar_route_model::is_y_port(port))
      mar_log::error($sformatf("%s: east to north or south turn in an even column",
                               packet.describe()));
    if (packet.mode != `MAR_MODE_XY && node_x % 2 == 1 && port == `MAR_PORT_WEST &&
        mar_route_model::is_y_port(packet.in_port))
      mar_log::error($sformatf("%s: north or south to west turn in an odd column",
                               packet.describe()));

    turns[packet.in_port][port]++;
    kinds[packet.mode][packet.strict]++;

    // Count loose choices between two outputs
    if (!packet.strict && mar_route_model::count_of(set) == 2 && set[port]) begin
      if (port == mar_route_model::preferred(set, packet.path)) preferred_taken++;
      else fallbacks++;
    end

    // Lookahead set of the next router
    if (port != `MAR_PORT_LOCAL && set[port]) begin
      mar_route_model::neighbor(node_x, node_y, port, next_x, next_y);
      next_set = mar_route_model::admissible(packet.mode, next_x, next_y, packet.src_x,
                                             packet.dst_x, packet.dst_y);
      if (head[`MAR_RT_SET] != next_set)
        mar_log::error($sformatf("%s: lookahead set %b on port %0d, expected %b",
                                 packet.describe(), head[`MAR_RT_SET], port, next_set));
    end

    // Strict packets of one input VC keep arrival order per output
    if (packet.strict) begin
      in_vc = packet.in_vc();
      if (packet.arrival < last_strict[packet.in_port][in_vc][port])
        mar_log::error($sformatf("%s: overtook strict packet %0d of its input vc on port %0d",
                                 packet.describe(), last_strict[packet.in_port][in_vc][port],
                                 port));
      else last_strict[packet.in_port][in_vc][port] = packet.arrival;
    end
  endfunction

  function void observe(int port, bit [`MAR_VC_W-1:0] vc, bit head, bit tail,
                        bit [`MAR_FLIT_W-1:0] data, longint cycle);
    mar_packet packet;
    bit [`MAR_FLIT_W-1:0] mask;
    bit [`MAR_FLIT_W-1:0] expected;
    string key;
    int index;

    flits_out++;

    if (head) begin
      if (open[port][vc] != null)
        mar_log::error($sformatf("port %0d vc %0d: head inside %s", port, vc,
                                 open[port][vc].describe()));
      key = key_of(data);
      if (!by_first.exists(key)) begin
        mar_log::error($sformatf("port %0d vc %0d: head of unknown packet, data field %h", port,
                                 vc, data[`MAR_F_DATA]));
        open[port][vc] = null;
        return;
      end
      packet = by_first[key];
      if (packet.out_port >= 0) begin
        mar_log::error($sformatf("%s: head left twice (ports %0d and %0d)", packet.describe(),
                                 packet.out_port, port));
        open[port][vc] = null;
        return;
      end
      packet.out_port = port;
      packet.out_vc = vc;
      check_route(packet, port, vc, data);

      // Compare all but the lookahead set, which the local port may carry as it likes.
      // A head from the injection link carries the router's time of its link cycle, in TIME units.
      mask = '1;
      mask[`MAR_RT_SET] = '0;
      expected = packet.flits[0];
      if (packet.in_port == `MAR_PORT_LOCAL)
        expected[`MAR_RT_TIME] = `MAR_TIME_W'(mar_stamp_of(packet.head_in_cycle));
      if (((data ^ expected) & mask) != 0)
        mar_log::error($sformatf("%s: head changed, strobe field %h expected %h",
                                 packet.describe(), data[`MAR_F_STRB], expected[`MAR_F_STRB]));
      open[port][vc] = packet;
    end else begin
      packet = open[port][vc];
      if (packet == null) begin
        mar_log::error($sformatf("port %0d vc %0d: data flit outside a packet", port, vc));
        return;
      end
      index = packet.flits_seen;
      if (data != packet.flits[index])
        mar_log::error($sformatf("%s: data flit %0d changed or out of order", packet.describe(),
                                 index));
    end

    index = packet.flits_seen;
    if (index >= packet.flits_sent)
      mar_log::error($sformatf("%s: flit %0d left before it entered", packet.describe(), index));
    if (tail != (index == packet.length() - 1))
      mar_log::error($sformatf("%s: tail flag %0d on flit %0d", packet.describe(), tail, index));
    packet.flits_seen++;
    packet.flit_out_cycle.push_back(cycle);
    packet.flits_out.push_back(data);

    // Close the packet on its tail
    if (tail || packet.flits_seen == packet.length()) begin
      packet.tail_out_cycle = cycle;
      open[port][vc] = null;
      packets_done++;
    end
  endfunction

  // Print which input to output turns and which modes the traffic used
  function void report_coverage();
    string line;
    for (int i = 0; i < `MAR_PORTS; i++) begin
      line = $sformatf("turns from input %0d:", i);
      for (int o = 0; o < `MAR_PORTS; o++) line = {line, $sformatf(" %5d", turns[i][o])};
      mar_log::info(line);
    end
    for (int m = 0; m <= `MAR_MODE_DP; m++)
      mar_log::info($sformatf("mode %0d: %0d strict and %0d loose packets", m, kinds[m][1],
                              kinds[m][0]));
  endfunction

  function void final_check();
    foreach (packets[serial]) begin
      if (packets[serial].flits_seen != packets[serial].length())
        mar_log::error($sformatf("%s: %0d of %0d flits left the router",
                                 packets[serial].describe(), packets[serial].flits_seen,
                                 packets[serial].length()));
    end
    for (int p = 0; p < `MAR_PORTS; p++)
      for (int v = 0; v < `MAR_NUM_VC; v++)
        if (open[p][v] != null)
          mar_log::error($sformatf("port %0d vc %0d: packet left open", p, v));
    if (flits_in != flits_out)
      mar_log::error($sformatf("%0d flits entered, %0d left", flits_in, flits_out));
  endfunction
endclass

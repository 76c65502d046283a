// Router tests

class mar_router_tests;
  // Free credits of an idle output in one class, and the report of an idle neighbor
  localparam int FULL = 2 * `MAR_VC_DEPTH;

  mar_router_env env;
  int prio_bonus;
  int share_tolerance_percent;

  function new(virtual mar_router_if vif);
    env = new(vif);
  endfunction

  // Find a strict single-output route from an input to an output
  function mar_packet route_between(int in_port, int out_port, int cls, int lane, int data_flits,
                                    bit prio = 0);
    int kinds[4] = '{KIND_XY, KIND_DP_STRICT0, KIND_DP_STRICT1, KIND_OE_STRICT};
    bit [`MAR_SET_W-1:0] set;
    int descriptor;
    int dst;

    foreach (kinds[k])
      foreach (env.candidates[in_port][kinds[k]][i]) begin
        descriptor = env.candidates[in_port][kinds[k]][i];
        dst = destination_of(descriptor);
        set = mar_route_model::admissible(kind_mode(kinds[k]), env.node_x, env.node_y,
                                          source_of(descriptor) % MESH_X, dst % MESH_X,
                                          dst / MESH_X);
        if (mar_route_model::preferred(set, kind_path(kinds[k])) == out_port)
          return env.packet_of(in_port, kinds[k], descriptor, cls, lane, data_flits, prio);
      end
    return null;
  endfunction

  // Expected output at zero load with every credit free
  function int idle_choice(mar_packet packet);
    bit [`MAR_SET_W-1:0] set;
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    if (packet.mode == `MAR_MODE_OE && !packet.strict) return mar_route_model::preferred(set, 0);
    return mar_route_model::preferred(set, packet.path);
  endfunction

  // Single flits and a full packet at zero load, every input to every output
  task latency();
    mar_packet packet;
    int pairs;
    mar_link_driver driver;

    pairs = 0;
    for (int p = 0; p < `MAR_PORTS; p++)
      for (int o = 0; o < `MAR_PORTS; o++)
        for (int length = 1; length <= `MAR_PKT_FLITS + 1; length += `MAR_PKT_FLITS) begin
          packet = route_between(p, o, pairs % 2, $urandom_range(1), length - 1);
          if (packet == null) continue;
          driver = env.drivers[p];
          driver.flit_cycles.delete();
          driver.credit_cycles.delete();
          env.send(packet);
          env.drain("latency");
          env.run(4);
          pairs++;

          // Each flit leaves three cycles after its link cycle
          for (int f = 0; f < packet.length(); f++)
            if (packet.flit_out_cycle[f] != driver.flit_cycles[f] + 3)
              mar_log::error($sformatf("%s: flit %0d on input in cycle %0d left in cycle %0d",
                                       packet.describe(), f, driver.flit_cycles[f],
                                       packet.flit_out_cycle[f]));

          // Each credit is on the wire two cycles after its link cycle
          if (driver.credit_cycles.size() != packet.length())
            mar_log::error($sformatf("%s: %0d credits returned for %0d flits", packet.describe(),
                                     driver.credit_cycles.size(), packet.length()));
          else
            for (int f = 0; f < packet.length(); f++)
              if (driver.credit_cycles[f] != driver.flit_cycles[f] + 2)
                mar_log::error($sformatf("%s: credit of flit %0d in cycle %0d, expected %0d",
                                         packet.describe(), f, driver.credit_cycles[f],
                                         driver.flit_cycles[f] + 2));
        end
    mar_log::info($sformatf("latency: %0d input and output pairs checked", pairs));
    if (pairs < 6) mar_log::error("latency: too few routes through this node");
  endtask

  // One VC streams 200 flits straight through
  task stream(int data_flits);
    mar_packet packets[$];
    mar_packet packet;
    longint first_out;
    longint first_in;
    int in_port;
    int out_port;
    int index;
    int remaining;

    // Pick a straight route, west to east or south to north
    in_port = `MAR_PORT_WEST;
    out_port = `MAR_PORT_EAST;
    if (route_between(in_port, out_port, 0, 0, 0) == null) begin
      in_port = `MAR_PORT_SOUTH;
      out_port = `MAR_PORT_NORTH;
    end

    remaining = 200;
    while (remaining > 0) begin
      packet = route_between(in_port, out_port, `MAR_CLASS_REQ, 0,
                             (remaining > data_flits) ? data_flits : remaining - 1);
      if (packet == null) begin
        mar_log::error("stream: no straight route through this node");
        return;
      end
      remaining -= packet.length();
      packets.push_back(packet);
      env.send(packet);
    end
    env.drain("stream");

    // Check for one flit per cycle on both links
    index = 0;
    first_in = env.drivers[in_port].flit_cycles[0];
    first_out = packets[0].flit_out_cycle[0];
    foreach (packets[k])
      for (int f = 0; f < packets[k].length(); f++) begin
        if (packets[k].flit_out_cycle[f] != first_out + index)
          mar_log::error($sformatf("stream: flit %0d left in cycle %0d, expected %0d", index,
                                   packets[k].flit_out_cycle[f], first_out + index));
        if (env.drivers[in_port].flit_cycles[index] != first_in + index)
          mar_log::error($sformatf("stream: flit %0d entered in cycle %0d, input short of credits",
                                   index, env.drivers[in_port].flit_cycles[index]));
        index++;
      end
    mar_log::info($sformatf("stream: %0d flits left in %0d cycles, first after %0d cycles", index,
                            packets[$].tail_out_cycle - first_out + 1, first_out - first_in));
  endtask

  // Switch key of an age, as the interface specification gives it
  function int age_key(longint age, bit prio);
    longint wrapped;
    int exponent;
    int key;
    wrapped = age % (1 << `MAR_CYCLE_W);
    if (wrapped < 4) begin
      key = int'(wrapped);
    end else begin
      exponent = 0;
      while ((wrapped >> (exponent + 1)) != 0) exponent++;
      key = 2 * exponent + int'((wrapped >> (exponent - 1)) & 1);
    end
    if (prio) key += prio_bonus;
    return (key > 31) ? 31 : key;
  endfunction

  // Smallest age of a packet whose key reaches or passes a given key
  function longint age_reaching(int key, bit prio, bit strictly);
    for (longint age = 0; age < (1 << `MAR_CYCLE_W); age++)
      if (strictly ? age_key(age, prio) > key : age_key(age, prio) >= key) return age;
    return 1 << `MAR_CYCLE_W;
  endfunction

  // Oldest age at its grant of any flit of a set of packets that left in a window
  function longint oldest_grant_age(mar_packet packets[$], longint first_cycle, longint last_cycle);
    longint oldest = 0;
    longint age;
    foreach (packets[k])
      foreach (packets[k].flit_out_cycle[f])
        if (packets[k].flit_out_cycle[f] >= first_cycle && packets[k].flit_out_cycle[f] <= last_cycle) begin
          age = packets[k].flit_out_cycle[f] - 2 - packets[k].head_in_cycle + packets[k].link_age;
          if (age > oldest) oldest = age;
        end
    return oldest;
  endfunction

  // A low-priority packet against two saturating high-priority streams
  task aging(int data_flits);
    int out_port;
    int stream_ports[$];
    int low_port;
    mar_packet low;
    mar_packet streams[$];
    mar_packet packet;
    longint oldest;
    longint wins_at;
    int bound;
    int cycles;

    out_port = `MAR_PORT_EAST;
    low_port = -1;
    for (int p = `MAR_PORTS - 1; p >= 0; p--) begin
      if (route_between(p, out_port, 0, 0, 0) == null) continue;
      if (stream_ports.size() < 2 && p != `MAR_PORT_LOCAL) stream_ports.push_back(p);
      else if (low_port < 0) low_port = p;
    end
    if (stream_ports.size() < 2 || low_port < 0) begin
      mar_log::error("aging: fewer than three inputs reach the east output here");
      return;
    end

    // Saturate the output with fresh high-priority requests on both lanes
    foreach (stream_ports[s])
      for (int k = 0; k < 60; k++) begin
        packet = route_between(stream_ports[s], out_port, `MAR_CLASS_REQ, s, `MAR_PKT_FLITS, 1);
        packet.link_age = 0;
        streams.push_back(packet);
        env.send(packet);
      end
    env.run(60);

    // A low-priority response in the other class, so it needs only the switch
    low = route_between(low_port, out_port, `MAR_CLASS_RSP, 0, data_flits, 0);
    low.link_age = 0;
    env.send(low);
    env.wait_flits(low, low.length(), "aging");
    cycles = low.tail_out_cycle - low.head_in_cycle;
    foreach (low.flit_out_cycle[f])
      mar_log::info($sformatf("aging: low-priority flit %0d left in cycle %0d", f,
                              low.flit_out_cycle[f]));

    // The low packet outranks every stream flit once its key passes the key of the oldest
    // stream flit plus the bonus. Its head is then granted and leaves two cycles later, and
    // every later flit of the packet wins at once. Flits past the buffer depth enter only on
    // credits of the first ones, so each may wait for the credit loop.
    oldest = oldest_grant_age(streams, low.head_in_cycle, low.tail_out_cycle);
    wins_at = age_reaching(age_key(oldest, 1), 0, 1);
    bound = int'(wins_at) + 2 + data_flits;
    if (data_flits >= `MAR_VC_DEPTH) bound += 5;
    mar_log::info($sformatf("aging: streams from ports %0d and %0d, low priority from %0d",
                            stream_ports[0], stream_ports[1], low_port));
    mar_log::info($sformatf("aging: oldest stream flit %0d cycles, low packet wins from age %0d",
                            oldest, wins_at));
    mar_log::info($sformatf("aging: low-priority packet took %0d cycles (bound %0d)", cycles,
                            bound));
    if (cycles > bound)
      mar_log::error($sformatf("aging: low-priority packet took %0d cycles, bound %0d", cycles,
                               bound));
    if (oldest >= 64)
      mar_log::error($sformatf("aging: a stream flit waited %0d cycles, the streams are not fresh",
                               oldest));
    env.drain("aging");
  endtask

  // Find a loose response route from an input whose only output here is a given port
  function mar_packet only_route(int in_port, int out_port, int lane, int data_flits);
    bit [`MAR_SET_W-1:0] set;
    int descriptor;
    int dst;
    foreach (env.candidates[in_port][KIND_DP_LOOSE][i]) begin
      descriptor = env.candidates[in_port][KIND_DP_LOOSE][i];
      dst = destination_of(descriptor);
      set = mar_route_model::admissible(`MAR_MODE_DP, env.node_x, env.node_y,
                                        source_of(descriptor) % MESH_X, dst % MESH_X,
                                        dst / MESH_X);
      if (set == (`MAR_SET_W'(1) << out_port))
        return env.packet_of(in_port, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, lane, data_flits,
                             0);
    end
    return null;
  endfunction

  // Find two inputs other than the local one with a single-output route to a port
  function bit two_inputs_toward(int out_port, output int first, output int second);
    first = -1;
    second = -1;
    for (int p = 1; p < `MAR_PORTS; p++)
      if (only_route(p, out_port, 0, 0) != null) begin
        if (first < 0) first = p;
        else if (second < 0) second = p;
      end
    return second >= 0;
  endfunction

  // Three flows share a saturated output. Flows 0 and 1 merged upstream and arrive on one
  // input, flow 2 arrives alone on another. Each flow keeps a fixed number of packets in
  // flight and stamps each packet with the cycle it was made, as its source router would.
  task merge_fairness();
    int out_port;
    int inputs[2];
    int flow_input[3];
    int flow_lane[3];
    int in_flight[3];
    longint flits[3];
    int window_start;
    int window_end;
    int per_flow;
    int flow_of[int];
    real share;
    real low_limit;
    real high_limit;
    mar_packet packet;
    mar_packet made[$];

    out_port = -1;
    for (int o = 1; o < `MAR_PORTS && out_port < 0; o++)
      if (two_inputs_toward(o, inputs[0], inputs[1])) out_port = o;
    if (out_port < 0) begin
      mar_log::error("merge_fairness: no output here is reached by two neighbors");
      return;
    end
    flow_input = '{inputs[0], inputs[0], inputs[1]};
    flow_lane = '{0, 1, 0};
    per_flow = 4;
    window_start = 1500;
    window_end = 6000;
    foreach (in_flight[f]) begin
      in_flight[f] = 0;
      flits[f] = 0;
    end

    // Keep each flow's packets in flight until the window ends
    while (env.cycle < window_end) begin
      foreach (in_flight[f]) begin
        in_flight[f] = 0;
        foreach (made[k])
          if (flow_of[made[k].serial] == f && made[k].flits_seen < made[k].length()) in_flight[f]++;
        while (in_flight[f] < per_flow) begin
          packet = only_route(flow_input[f], out_port, flow_lane[f], `MAR_PKT_FLITS);
          packet.flits[0][`MAR_RT_TIME] = `MAR_TIME_W'(mar_stamp_of(env.cycle));
          flow_of[packet.serial] = f;
          if (f == 2) flow_lane[f] = 1 - flow_lane[f];
          made.push_back(packet);
          env.send(packet);
          in_flight[f]++;
        end
      end
      env.step();
    end

    // Count each flow's flits on the output in the window
    foreach (made[k])
      foreach (made[k].flit_out_cycle[i])
        if (made[k].flit_out_cycle[i] >= window_start && made[k].flit_out_cycle[i] < window_end)
          flits[flow_of[made[k].serial]]++;
    low_limit = 1.0 / 3 - share_tolerance_percent / 100.0;
    high_limit = 1.0 / 3 + share_tolerance_percent / 100.0;
    mar_log::info($sformatf("merge_fairness: flows 0 and 1 on port %0d, flow 2 on port %0d, out on port %0d",
                            inputs[0], inputs[1], out_port));
    foreach (flits[f]) begin
      share = real'(flits[f]) / (window_end - window_start);
      mar_log::info($sformatf("merge_fairness: flow %0d share %0.3f of the output (%0.3f to %0.3f)",
                              f, share, low_limit, high_limit));
      if (share < low_limit || share > high_limit)
        mar_log::error($sformatf("merge_fairness: flow %0d got %0.3f of the output, expected %0.3f to %0.3f",
                                 f, share, low_limit, high_limit));
    end
    env.drain("merge_fairness");
  endtask

  // Local packets toward an output that two neighbors saturate with old packets
  task local_injection();
    int out_port;
    int inputs[2];
    int stream_age;
    int stream_key;
    longint reach;
    longint wait_cycles;
    longint oldest;
    int bound;
    int worst;
    mar_packet packet;
    mar_packet local_packets[$];
    mar_packet streams[$];

    out_port = -1;
    for (int o = 1; o < `MAR_PORTS && out_port < 0; o++)
      if (two_inputs_toward(o, inputs[0], inputs[1]) && only_route(`MAR_PORT_LOCAL, o, 0, 0) != null)
        out_port = o;
    if (out_port < 0) begin
      mar_log::error("local_injection: no output here is reached by two neighbors and the local port");
      return;
    end

    // Saturate the output with packets that were injected long ago
    stream_age = 300;
    foreach (inputs[i])
      for (int k = 0; k < 80; k++) begin
        packet = only_route(inputs[i], out_port, k % 2, `MAR_PKT_FLITS);
        packet.link_age = stream_age;
        streams.push_back(packet);
        env.send(packet);
      end
    env.run(50);

    // Inject local packets one after another
    worst = 0;
    bound = 0;
    for (int n = 0; n < 4; n++) begin
      packet = only_route(`MAR_PORT_LOCAL, out_port, n % 2, 0);
      env.send(packet);
      local_packets.push_back(packet);
      env.wait_flits(packet, 1, "local_injection");
      wait_cycles = packet.tail_out_cycle - packet.head_in_cycle;

      // The local head ties with the streams once its key reaches theirs. It then waits at
      // most for one packet of each stream to release an output VC and for one round robin
      // turn, and leaves two cycles after its grant.
      oldest = oldest_grant_age(streams, packet.head_in_cycle, packet.tail_out_cycle);
      stream_key = age_key(oldest, 0);
      reach = age_reaching(stream_key, 0, 0);
      bound = int'(reach) + 2 * 2 * streams[0].length() + 2;
      mar_log::info($sformatf("local_injection: packet %0d left after %0d cycles, streams up to age %0d, bound %0d",
                              n, wait_cycles, oldest, bound));
      if (wait_cycles > bound)
        mar_log::error($sformatf("local_injection: local packet %0d waited %0d cycles, bound %0d", n,
                                 wait_cycles, bound));
      if (wait_cycles > worst) worst = int'(wait_cycles);
    end
    mar_log::info($sformatf("local_injection: longest wait %0d cycles", worst));
    foreach (streams[k])
      if (streams[k].flits_seen == 0 && k < 10)
        mar_log::error("local_injection: the streams did not flow");
    env.drain("local_injection");
  endtask

  // Two request lanes interleave flit by flit at the local input, and a lane blocked downstream
  // lets the other lane's packet pass it
  task local_lanes();
    int out_port;
    int pairs;
    int switches;
    mar_packet packet;
    mar_packet blocked[$];
    mar_packet passing[$];
    mar_link_driver driver;

    out_port = -1;
    for (int o = 1; o < `MAR_PORTS && out_port < 0; o++)
      if (route_between(`MAR_PORT_LOCAL, o, `MAR_CLASS_REQ, 0, `MAR_PKT_FLITS) != null) out_port = o;
    if (out_port < 0) begin
      mar_log::error("local_lanes: no strict route from the local input");
      return;
    end
    driver = env.drivers[`MAR_PORT_LOCAL];

    // Send four full packets on each request lane, one flit of each lane in turn
    driver.alternate = 1;
    driver.idle_percent = 0;
    driver.flit_vcs.delete();
    for (int k = 0; k < 4; k++)
      for (int lane = 0; lane < 2; lane++)
        env.send(route_between(`MAR_PORT_LOCAL, out_port, `MAR_CLASS_REQ, lane, `MAR_PKT_FLITS));
    env.drain("local_lanes interleaved");
    pairs = 0;
    switches = 0;
    for (int f = 1; f < driver.flit_vcs.size() - `MAR_PKT_FLITS; f++) begin
      pairs++;
      if (driver.flit_vcs[f] != driver.flit_vcs[f-1]) switches++;
    end
    mar_log::info($sformatf("local_lanes: %0d of %0d flit pairs switched lanes at the local input to port %0d",
                            switches, pairs, out_port));
    if (switches * 10 < pairs * 9)
      mar_log::error("local_lanes: the lanes did not interleave flit by flit, so the case was not reached");

    // Hold lane 0's credits at the output, then send a lane 1 packet behind the blocked lane 0 packets
    env.sinks[out_port].hold[{`MAR_CLASS_REQ, 1'b0}] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      packet = route_between(`MAR_PORT_LOCAL, out_port, `MAR_CLASS_REQ, 0, `MAR_PKT_FLITS);
      blocked.push_back(packet);
      env.send(packet);
    end
    env.run(60);
    for (int k = 0; k < 2; k++) begin
      packet = route_between(`MAR_PORT_LOCAL, out_port, `MAR_CLASS_REQ, 1, `MAR_PKT_FLITS);
      passing.push_back(packet);
      env.send(packet);
    end
    env.wait_flits(passing[1], passing[1].length(), "local_lanes passing");
    mar_log::info($sformatf("local_lanes: lane 1 packets left while lane 0 held %0d of %0d flits", blocked[0].flits_seen +
                            blocked[1].flits_seen + blocked[2].flits_seen, 3 * blocked[0].length()));
    if (blocked[2].flits_seen != 0 || blocked[0].flits_seen == blocked[0].length())
      mar_log::error("local_lanes: lane 0 was not blocked while lane 1 passed, so the case was not reached");
    env.sinks[out_port].hold[{`MAR_CLASS_REQ, 1'b0}] = 1'b0;
    driver.alternate = 0;
    env.drain("local_lanes released");
  endtask

  // A loose head falls back from an output that two streams keep busy, a strict head stays
  task fallback_saturated();
    int descriptor;
    int y_port;
    int x_port;
    int feeders[$];
    bit [`MAR_SET_W-1:0] set;
    mar_packet packet;
    mar_packet streams[$];
    int busy_free;
    int thresholds[4] = '{16, 12, 8, 0};

    descriptor = two_way(KIND_DP_LOOSE);
    if (descriptor < 0) begin
      mar_log::error("fallback_saturated: no two-way route from this node");
      return;
    end
    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 0, 0, 0);
    set = mar_route_model::admissible(`MAR_MODE_DP, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);
    for (int p = 1; p < `MAR_PORTS; p++)
      if (p != y_port && route_between(p, y_port, `MAR_CLASS_RSP, 0, 0) != null) feeders.push_back(p);
    if (feeders.size() < 2) begin
      mar_log::error("fallback_saturated: fewer than two neighbors reach the Y output");
      return;
    end

    foreach (thresholds[t]) begin
      env.set_threshold(thresholds[t]);

      // Return credits as late as a neighbor router does, which leaves about eleven free
      env.sinks[y_port].min_delay = 3;

      // Keep the Y output busy from two inputs on both lanes, every credit returned at once
      streams.delete();
      for (int k = 0; k < 40; k++)
        foreach (feeders[i]) begin
          if (i > 1) continue;
          packet = route_between(feeders[i], y_port, `MAR_CLASS_RSP, k % 2, `MAR_PKT_FLITS);
          packet.link_age = 0;
          streams.push_back(packet);
          env.send(packet);
        end
      env.run(60);

      // A busy Y output keeps about eleven credits free, so loose heads on path 0 take X from
      // a threshold of 12 and stay on Y at 8 and 0. Strict heads always stay on Y. The link
      // keeps about one credit in use for each cycle of the five-cycle credit loop.
      busy_free = FULL - 5;
      for (int n = 0; n < 4; n++) begin
        packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, n % 2,
                               `MAR_PKT_FLITS, 0);
        packet.path = 1'b0;
        packet.strict = n >= 2;
        packet.build(env.node_x, env.node_y);
        packet.expect_port = (packet.strict || thresholds[t] <= busy_free) ? y_port : x_port;
        if (streams[$].flits_seen > 0)
          mar_log::error("fallback_saturated: the streams ran dry before a head was sent");
        env.send(packet);
        env.wait_flits(packet, 1, "fallback_saturated");
        mar_log::info($sformatf("fallback_saturated: threshold %0d, %s head on path 0 took %s",
                                thresholds[t], packet.strict ? "strict" : "loose",
                                (packet.out_port == y_port) ? "Y" : "X"));
        env.run(5);
      end
      env.drain("fallback_saturated");
    end
  endtask

  // Hold class-1 credits at an output with strict fillers, on both lanes in turn or on one
  task hold_credits(int out_port, int count, int lane = -1);
    mar_packet filler;
    for (int k = 0; k < count; k++) begin
      filler = route_between(`MAR_PORT_LOCAL, out_port, `MAR_CLASS_RSP, (lane < 0) ? k % 2 : lane,
                             0);
      if (filler == null) begin
        mar_log::error($sformatf("no strict route from local to port %0d", out_port));
        return;
      end
      env.send(filler);
    end
    env.sinks[out_port].hold_class(`MAR_CLASS_RSP, 1'b1);
    env.wait_done("hold credits");
  endtask

  function void release_all();
    for (int p = 0; p < `MAR_PORTS; p++) begin
      for (int v = 0; v < `MAR_NUM_VC; v++) env.sinks[p].hold[v] = 1'b0;
      env.sinks[p].report = `MAR_MEASURE_FULL;
    end
  endfunction

  // Find a loose descriptor from the local input with two admissible outputs
  function int two_way(int kind);
    return two_way_hops(kind, 0, 0);
  endfunction

  // Same, with exactly one (1) or at least two (2) hops left on each axis, or any (0)
  function int two_way_hops(int kind, int x_hops, int y_hops);
    bit [`MAR_SET_W-1:0] set;
    int descriptor;
    int dst;
    int dx;
    int dy;
    foreach (env.candidates[`MAR_PORT_LOCAL][kind][i]) begin
      descriptor = env.candidates[`MAR_PORT_LOCAL][kind][i];
      dst = destination_of(descriptor);
      set = mar_route_model::admissible(kind_mode(kind), env.node_x, env.node_y, env.node_x,
                                        dst % MESH_X, dst / MESH_X);
      dx = (dst % MESH_X > env.node_x) ? dst % MESH_X - env.node_x : env.node_x - dst % MESH_X;
      dy = (dst / MESH_X > env.node_y) ? dst / MESH_X - env.node_y : env.node_y - dst / MESH_X;
      if (mar_route_model::count_of(set) != 2) continue;
      if ((x_hops == 1 && dx != 1) || (x_hops == 2 && dx < 2)) continue;
      if ((y_hops == 1 && dy != 1) || (y_hops == 2 && dy < 2)) continue;
      return descriptor;
    end
    return -1;
  endfunction

  // One selection case: hold credits, set the threshold, send a loose packet
  task selection_case(int kind, int descriptor, bit path, int threshold, int free_y, int free_x,
                      bit expect_y);
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int x_port;

    packet = env.packet_of(`MAR_PORT_LOCAL, kind, descriptor, `MAR_CLASS_RSP, $urandom_range(1),
                           $urandom_range(`MAR_PKT_FLITS), $urandom_range(1));
    packet.path = path;
    packet.build(env.node_x, env.node_y);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);

    env.set_threshold(threshold);
    hold_credits(y_port, FULL - free_y);
    hold_credits(x_port, FULL - free_x);
    env.run(10);

    packet.expect_port = expect_y ? y_port : x_port;
    env.send(packet);
    env.wait_flits(packet, 1, "selection");
    mar_log::info($sformatf("selection: mode %0d path %0d threshold %0d, room %0d on Y, %0d on X",
                            packet.mode, path, threshold, free_y, free_x));
    mar_log::info($sformatf("selection: took %0s", (packet.out_port == y_port) ? "Y" : "X"));
    release_all();
    env.drain("selection");
    env.run(10);
  endtask

  // One selection case against the neighbors' reports and the credits held at each output
  task remote_case(int kind, int descriptor, bit path, int threshold, int free_y, int free_x,
                   int remote_y, int remote_x, bit expect_y);
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int x_port;

    packet = env.packet_of(`MAR_PORT_LOCAL, kind, descriptor, `MAR_CLASS_RSP, $urandom_range(1),
                           $urandom_range(`MAR_PKT_FLITS), $urandom_range(1));
    packet.path = path;
    packet.build(env.node_x, env.node_y);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);

    // Report a saturated link beyond a neighbor while its own buffer stays empty
    env.set_threshold(threshold);
    if (free_y < FULL) hold_credits(y_port, FULL - free_y);
    if (free_x < FULL) hold_credits(x_port, FULL - free_x);
    env.sinks[y_port].report = remote_y;
    env.sinks[x_port].report = remote_x;
    env.run(4);

    packet.expect_port = expect_y ? y_port : x_port;
    env.send(packet);
    env.wait_flits(packet, 1, "remote selection");
    mar_log::info($sformatf("remote: mode %0d %s path %0d threshold %0d, free %0d and report %0d on Y, free %0d and report %0d on X, took %0s",
                            packet.mode, packet.strict ? "strict" : "loose", path, threshold,
                            free_y, remote_y, free_x, remote_x,
                            (packet.out_port == y_port) ? "Y" : "X"));
    release_all();
    env.drain("remote selection");
    env.run(10);
  endtask

  // Fallback on the room beyond the neighbor
  task fallback_remote();
    int loose;
    int strict0;
    int strict1;
    int odd_even;
    loose = two_way_hops(KIND_DP_LOOSE, 2, 2);
    strict0 = two_way_hops(KIND_DP_STRICT0, 2, 2);
    strict1 = two_way_hops(KIND_DP_STRICT1, 2, 2);
    odd_even = two_way_hops(KIND_OE_LOOSE, 2, 2);
    if (loose < 0 || strict0 < 0 || strict1 < 0 || odd_even < 0) begin
      mar_log::error("fallback_remote: no two-way route from this node");
      return;
    end

    // Loose dual-path heads: the free credits trigger, the reports only judge the other side
    remote_case(KIND_DP_LOOSE, loose, 0, 6, 5, FULL, FULL, FULL, 0);
    remote_case(KIND_DP_LOOSE, loose, 0, 6, 5, FULL, FULL, 4, 1);
    remote_case(KIND_DP_LOOSE, loose, 0, 6, 5, FULL, 2, 4, 0);
    remote_case(KIND_DP_LOOSE, loose, 0, 6, FULL, FULL, 0, FULL, 1);
    remote_case(KIND_DP_LOOSE, loose, 0, 6, 6, FULL, 0, FULL, 1);
    remote_case(KIND_DP_LOOSE, loose, 1, 6, FULL, 5, FULL, 3, 1);
    remote_case(KIND_DP_LOOSE, loose, 1, 6, FULL, 5, 5, FULL, 0);
    remote_case(KIND_DP_LOOSE, loose, 0, 12, 11, FULL, FULL, FULL, 0);
    remote_case(KIND_DP_LOOSE, loose, 0, 12, FULL, FULL, 0, FULL, 1);

    // Threshold 0 never falls back
    remote_case(KIND_DP_LOOSE, loose, 0, 0, 1, FULL, 0, FULL, 1);
    remote_case(KIND_DP_LOOSE, loose, 1, 0, FULL, 1, FULL, 0, 0);

    // Strict heads never fall back
    remote_case(KIND_DP_STRICT0, strict0, 0, 6, 2, FULL, 0, FULL, 1);
    remote_case(KIND_DP_STRICT0, strict0, 0, 12, 2, FULL, 0, FULL, 1);
    remote_case(KIND_DP_STRICT1, strict1, 1, 6, FULL, 2, FULL, 0, 0);
    remote_case(KIND_DP_STRICT1, strict1, 1, 12, FULL, 2, FULL, 0, 0);

    // Loose odd-even heads take the larger measure
    remote_case(KIND_OE_LOOSE, odd_even, 0, 6, FULL, FULL, 3, FULL, 0);
    remote_case(KIND_OE_LOOSE, odd_even, 0, 6, FULL, FULL, FULL, 3, 1);
    remote_case(KIND_OE_LOOSE, odd_even, 0, 6, FULL, FULL, 4, 4, 1);
    remote_case(KIND_OE_LOOSE, odd_even, 0, 6, 9, FULL, FULL, FULL, 0);
  endtask

  // The local room and the report combine by taking the smaller
  task fallback_remote_local();
    int loose;
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int x_port;
    loose = two_way_hops(KIND_DP_LOOSE, 2, 2);
    if (loose < 0) begin
      mar_log::error("fallback_remote_local: no two-way route from this node");
      return;
    end
    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, loose, `MAR_CLASS_RSP, 0, 0, 0);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);

    // Room 6 on Y against a report of 7 on X: the X measure is larger
    for (int k = 0; k < 2; k++) begin
      packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, loose, `MAR_CLASS_RSP, k, 0, 0);
      packet.path = 0;
      packet.build(env.node_x, env.node_y);
      env.set_threshold(8);
      hold_credits(y_port, FULL - 6);
      env.sinks[x_port].report = (k == 0) ? 7 : 5;
      env.run(10);
      packet.expect_port = (k == 0) ? x_port : y_port;
      env.send(packet);
      env.wait_flits(packet, 1, "remote and local");
      mar_log::info($sformatf("remote: room 6 on Y, report %0d on X, took %0s",
                              env.sinks[x_port].report,
                              (packet.out_port == y_port) ? "Y" : "X"));
      release_all();
      env.drain("remote and local");
      env.run(10);
    end
  endtask

  // One case against local room and reports, logging the hops left on each axis
  task straight_case(int descriptor, bit path, int free_y, int free_x, int report_y,
                     int report_x, bit expect_y);
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int x_port;

    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP,
                           $urandom_range(1), $urandom_range(`MAR_PKT_FLITS), $urandom_range(1));
    packet.path = path;
    packet.build(env.node_x, env.node_y);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);

    // Settle the room and the reports before the head arrives
    env.set_threshold(6);
    if (free_y < FULL) hold_credits(y_port, FULL - free_y);
    if (free_x < FULL) hold_credits(x_port, FULL - free_x);
    env.sinks[y_port].report = report_y;
    env.sinks[x_port].report = report_x;
    env.run(10);

    packet.expect_port = expect_y ? y_port : x_port;
    env.send(packet);
    env.wait_flits(packet, 1, "straight selection");
    mar_log::info($sformatf("straight: to (%0d,%0d) path %0d, free %0d and report %0d on Y, free %0d and report %0d on X, took %0s",
                            packet.dst_x, packet.dst_y, path, free_y, report_y, free_x, report_x,
                            (packet.out_port == y_port) ? "Y" : "X"));
    release_all();
    env.drain("straight selection");
    env.run(10);
  endtask

  // A report counts only for a head with two or more hops left on that output's axis
  task fallback_straight();
    int y_turn;
    int x_turn;
    int both_straight;
    y_turn = two_way_hops(KIND_DP_LOOSE, 2, 1);
    x_turn = two_way_hops(KIND_DP_LOOSE, 1, 2);
    both_straight = two_way_hops(KIND_DP_LOOSE, 2, 2);
    if (y_turn < 0 || x_turn < 0 || both_straight < 0) begin
      mar_log::error("fallback_straight: this node lacks a two-way route with one hop left on an axis");
      return;
    end

    // Preferred Y with 5 free credits: a report of 0 on Y counts only when the head goes on
    straight_case(y_turn, 0, 5, FULL, 0, 3, 1);
    straight_case(both_straight, 0, 5, FULL, 0, 3, 0);

    // Preferred X: the same on east or west
    straight_case(x_turn, 1, FULL, 5, 3, 0, 0);
    straight_case(both_straight, 1, FULL, 5, 3, 0, 1);

    // Other axis: 3 free credits on Y against a report of 2 on X
    straight_case(x_turn, 0, 3, FULL, FULL, 2, 0);
    straight_case(both_straight, 0, 3, FULL, FULL, 2, 1);

    // Other axis: 5 free credits and a report of 3 on X against a report of 2 on Y
    straight_case(y_turn, 1, FULL, 5, 2, 3, 1);
    straight_case(both_straight, 1, FULL, 5, 2, 3, 0);
  endtask

  // The report on each input is the room of the output straight ahead, a cycle later
  task congestion_report();
    int counts[4] = '{3, 7, 12, FULL};
    int checked;
    int ahead;
    int expected;
    int seen;
    checked = 0;
    for (int in_port = 1; in_port < `MAR_PORTS; in_port++) begin
      ahead = mar_route_model::opposite(in_port);
      if (route_between(`MAR_PORT_LOCAL, ahead, `MAR_CLASS_RSP, 0, 0) == null) continue;
      foreach (counts[k]) begin
        int count;
        count = counts[k];
        hold_credits(ahead, count);
        env.run(4);
        expected = 2 * `MAR_VC_DEPTH - count;
        seen = int'(env.vif.s_congestion[in_port]);
        if (seen != expected)
          mar_log::error($sformatf("report on input %0d: %0d with %0d credits held at output %0d, expected %0d",
                                   in_port, seen, count, ahead, expected));
        release_all();
        env.drain("report");
        env.run(4);
        seen = int'(env.vif.s_congestion[in_port]);
        if (seen != 2 * `MAR_VC_DEPTH)
          mar_log::error($sformatf("report on input %0d: %0d after the credits returned", in_port, seen));
        checked++;
      end
    end
    mar_log::info($sformatf("report: %0d cases checked", checked));
    if (checked == 0) mar_log::error("report: no output reachable from the local input");
  endtask

  // Find an output that two mesh inputs and the local input reach on strict class-1 routes
  function int contested_output(output int inputs[$]);
    for (int o = 1; o < `MAR_PORTS; o++) begin
      inputs.delete();
      for (int p = 1; p < `MAR_PORTS; p++)
        if (route_between(p, o, `MAR_CLASS_RSP, 0, 0) != null) inputs.push_back(p);
      if (inputs.size() >= 2 && route_between(`MAR_PORT_LOCAL, o, `MAR_CLASS_RSP, 0, 0) != null)
        return o;
    end
    return -1;
  endfunction

  // Keep class-1 lane 0 of an output busy with a packet that has no credits
  task block_lane_zero(int out_port);
    mar_packet blocker;
    hold_credits(out_port, 2 * `MAR_VC_DEPTH);
    blocker = route_between(`MAR_PORT_LOCAL, out_port, `MAR_CLASS_RSP, 0, `MAR_PKT_FLITS);
    env.send(blocker);
    env.run(10);
  endtask

  // Two old heads wait for one output VC; the priority bonus counts in keys, not cycles
  task aging_prio_old();
    int out_port;
    int inputs[$];
    int low_ages[2] = '{1500, 3100};
    bit high_first[2] = '{1, 0};
    mar_packet high;
    mar_packet low;

    out_port = contested_output(inputs);
    if (out_port < 0) begin
      mar_log::error("aging_prio_old: no output with two mesh inputs here");
      return;
    end

    foreach (low_ages[c]) begin
      block_lane_zero(out_port);

      // A high-priority head of age 1000 against a low-priority one
      high = route_between(inputs[0], out_port, `MAR_CLASS_RSP, 0, 0, 1);
      high.link_age = 1000;
      low = route_between(inputs[1], out_port, `MAR_CLASS_RSP, 0, 0, 0);
      low.link_age = low_ages[c];
      env.send(high);
      env.send(low);
      env.run(20);
      release_all();
      env.wait_flits(high, 1, "aging_prio_old");
      env.wait_flits(low, 1, "aging_prio_old");
      mar_log::info($sformatf("aging_prio_old: high age 1000 left in cycle %0d, low age %0d in cycle %0d",
                              high.flit_out_cycle[0], low_ages[c], low.flit_out_cycle[0]));
      if ((high.flit_out_cycle[0] < low.flit_out_cycle[0]) != high_first[c])
        mar_log::error($sformatf("aging_prio_old: against a low-priority head of age %0d the %s head left first",
                                 low_ages[c], high_first[c] ? "low-priority" : "high-priority"));
      env.drain("aging_prio_old");
      env.run(10);
    end
  endtask

  // Age of a packet from a neighbor in a given cycle
  function longint age_at(mar_packet packet, longint cycle);
    return cycle - packet.head_in_cycle + packet.link_age;
  endfunction

  // Two heads of one class and priority, with different ages, wait for one freed output VC
  task vca_oldest_first();
    int out_port;
    int inputs[$];
    int younger_ages[3] = '{800, 1100, 1100};
    int older_ages[3] = '{1100, 1700, 1400};
    mar_packet older;
    mar_packet younger;
    mar_packet first;
    mar_packet second;
    longint freed;
    longint granted;
    longint gap;
    int follow_limit = 3;
    int older_keys[2];
    int younger_keys[2];
    bit tie;
    int cases;

    out_port = contested_output(inputs);
    if (out_port < 0) begin
      mar_log::error("vca_oldest_first: no output with two mesh inputs here");
      return;
    end
    mar_log::info($sformatf("vca_oldest_first: output %0d, inputs %0d and %0d", out_port,
                            inputs[0], inputs[1]));

    // Ages 800 and 1100 lie in adjacent keys across an octave (19 and 20), 1100 and 1700
    // across a half octave (20 and 21), and 1100 and 1400 share key 20. Each pair runs with
    // the older head on either input, so the round-robin pointer alone cannot pick the winner.
    cases = 0;
    foreach (older_ages[a])
      for (int swap = 0; swap < 2; swap++) begin
        tie = age_key(older_ages[a], 0) == age_key(younger_ages[a], 0);
        block_lane_zero(out_port);

        // Queue both heads behind the blocked VC
        older = route_between(inputs[swap], out_port, `MAR_CLASS_RSP, 0, 0, 0);
        younger = route_between(inputs[1-swap], out_port, `MAR_CLASS_RSP, 0, 0, 0);
        older.link_age = older_ages[a];
        younger.link_age = younger_ages[a];
        env.send(older);
        env.send(younger);
        env.run(20);
        if (older.flits_sent == 0 || younger.flits_sent == 0 || older.flits_seen != 0 ||
            younger.flits_seen != 0) begin
          mar_log::error("vca_oldest_first: the heads were not both waiting when the VC was freed");
          env.drain("vca_oldest_first");
          continue;
        end

        // Free the VC and wait for both heads
        freed = env.cycle;
        release_all();
        env.wait_flits(older, 1, "vca_oldest_first");
        env.wait_flits(younger, 1, "vca_oldest_first");
        if (older.flit_out_cycle[0] < younger.flit_out_cycle[0]) begin
          first = older;
          second = younger;
        end else begin
          first = younger;
          second = older;
        end
        granted = first.flit_out_cycle[0] - 2;
        gap = second.flit_out_cycle[0] - first.flit_out_cycle[0];

        // Check that the keys held from the release to the first grant
        older_keys[0] = age_key(age_at(older, freed), 0);
        older_keys[1] = age_key(age_at(older, granted), 0);
        younger_keys[0] = age_key(age_at(younger, freed), 0);
        younger_keys[1] = age_key(age_at(younger, granted), 0);
        mar_log::info($sformatf("vca_oldest_first: older age %0d (key %0d) on input %0d left in cycle %0d, younger age %0d (key %0d) on input %0d in cycle %0d",
                                age_at(older, granted), older_keys[1], older.in_port,
                                older.flit_out_cycle[0], age_at(younger, granted),
                                younger_keys[1], younger.in_port, younger.flit_out_cycle[0]));
        if (older_keys[0] != older_keys[1] || younger_keys[0] != younger_keys[1] ||
            (older_keys[1] == younger_keys[1]) != tie)
          mar_log::error($sformatf("vca_oldest_first: keys changed during the wait (older %0d to %0d, younger %0d to %0d)",
                                   older_keys[0], older_keys[1], younger_keys[0], younger_keys[1]));

        // The larger key takes the VC. On equal keys round robin may pick either head. In both
        // cases the loser must leave within one zero-load hop (3 cycles) of the winner, because
        // the winner is a single flit and its leaving frees the VC.
        if (!tie && first != older)
          mar_log::error($sformatf("vca_oldest_first: the head of age %0d on input %0d left before the one of age %0d on input %0d",
                                   age_at(younger, granted), younger.in_port,
                                   age_at(older, granted), older.in_port));
        if (gap > follow_limit)
          mar_log::error($sformatf("vca_oldest_first: the second head left %0d cycles after the first (limit %0d)",
                                   gap, follow_limit));
        env.drain("vca_oldest_first");
        env.run(10);
        cases++;
      end
    mar_log::info($sformatf("vca_oldest_first: %0d cases checked", cases));
    if (cases != 2 * $size(older_ages))
      mar_log::error($sformatf("vca_oldest_first: %0d of %0d cases ran", cases,
                               2 * $size(older_ages)));
  endtask

  // Dual-path fallback against the threshold
  task fallback_dp();
    int descriptor;
    descriptor = two_way(KIND_DP_LOOSE);
    if (descriptor < 0) begin
      mar_log::error("fallback_dp: no two-way route from this node");
      return;
    end
    selection_case(KIND_DP_LOOSE, descriptor, 0, 6, FULL, FULL, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 1, 6, FULL, FULL, 0);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 6, 6, FULL, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 6, 5, FULL, 0);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 12, 11, FULL, 0);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 12, FULL, FULL, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 6, 4, 2, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 6, 4, 4, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 0, 0, 1, FULL, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 1, 6, FULL, 5, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 1, 6, FULL, 6, 0);
    selection_case(KIND_DP_LOOSE, descriptor, 1, 6, 5, 3, 1);
    selection_case(KIND_DP_LOOSE, descriptor, 1, 3, 1, 2, 0);
  endtask

  // Free credits against one threshold: 0 never falls back, 12 catches a busy link
  task fallback_threshold(int threshold);
    int descriptor;
    int straight;
    int y_port;
    int x_port;
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;

    descriptor = two_way(KIND_DP_LOOSE);
    straight = two_way_hops(KIND_DP_LOOSE, 2, 2);
    if (descriptor < 0 || straight < 0) begin
      mar_log::error("fallback_threshold: no two-way route from this node");
      return;
    end
    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 0, 0, 0);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);
    mar_log::info($sformatf("fallback_threshold: threshold %0d, Y is port %0d, X is port %0d",
                            threshold, y_port, x_port));

    case (threshold)
      0: begin
        // One credit left and flits parked on the preferred output still keep the head there
        selection_case(KIND_DP_LOOSE, descriptor, 0, 0, 1, FULL, 1);
        selection_case(KIND_DP_LOOSE, descriptor, 1, 0, FULL, 1, 0);
        remote_case(KIND_DP_LOOSE, straight, 0, 0, 1, FULL, 0, FULL, 1);
        parked_case("threshold 0 parked on Y", descriptor, 0, 0, 6, FULL, y_port, 6, 0, 1);
        parked_case("threshold 0 parked on X", descriptor, 1, 0, FULL, 6, x_port, 6, 0, 0);
      end
      8: begin
        // Seven free credits fall back to a better output, eight stay
        selection_case(KIND_DP_LOOSE, descriptor, 0, 8, 7, FULL, 0);
        selection_case(KIND_DP_LOOSE, descriptor, 0, 8, 8, FULL, 1);
        selection_case(KIND_DP_LOOSE, descriptor, 0, 8, 7, 6, 1);
        selection_case(KIND_DP_LOOSE, descriptor, 1, 8, FULL, 8, 0);
        selection_case(KIND_DP_LOOSE, descriptor, 1, 8, 8, 7, 1);

        // Nine free credits stay even when the measure beyond reads 0
        remote_case(KIND_DP_LOOSE, straight, 0, 8, 9, FULL, 0, FULL, 1);
        remote_case(KIND_DP_LOOSE, straight, 1, 8, FULL, 9, FULL, 0, 0);

        // Six free credits with six parked flits fall back to an output with room, with
        // lane 0 of the preferred output full
        parked_case("threshold 8 parked on Y", descriptor, 0, 8, 6, 4, y_port, 6, 0, 0);
        parked_case("threshold 8 parked on X", descriptor, 1, 8, 4, 6, x_port, 6, 0, 1);
      end
      12: begin
        // Eleven free credits trigger, as on a busy link, and only a better output takes the head
        selection_case(KIND_DP_LOOSE, descriptor, 0, 12, 11, FULL, 0);
        selection_case(KIND_DP_LOOSE, descriptor, 0, 12, 11, 11, 1);
        selection_case(KIND_DP_LOOSE, descriptor, 0, 12, FULL, FULL, 1);
        selection_case(KIND_DP_LOOSE, descriptor, 1, 12, 10, 11, 0);
        selection_case(KIND_DP_LOOSE, descriptor, 1, 12, FULL, 11, 1);
        parked_case("threshold 12 parked on Y", descriptor, 0, 12, 6, 4, y_port, 2, 0, 1);
        parked_case("threshold 12 parked on Y low", descriptor, 0, 12, 6, 5, y_port, 2, 0, 0);
      end
      default: mar_log::error($sformatf("fallback_threshold: no cases for threshold %0d", threshold));
    endcase
  endtask

  // Flits parked in the router count against their output
  task fallback_parked();
    mar_packet packet;
    mar_packet parked;
    mar_packet filler;
    bit [`MAR_SET_W-1:0] set;
    int descriptor;
    int y_port;
    int x_port;
    int parked_port;

    descriptor = two_way(KIND_DP_LOOSE);
    if (descriptor < 0) begin
      mar_log::error("fallback_parked: no two-way route from this node");
      return;
    end
    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 1, 0, 0);
    packet.path = 1'b0;
    packet.build(env.node_x, env.node_y);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);

    // Find another input with a strict route to the Y output
    parked = null;
    for (int p = 1; p < `MAR_PORTS && parked == null; p++)
      if (p != y_port) begin
        parked = route_between(p, y_port, `MAR_CLASS_RSP, 0, `MAR_PKT_FLITS);
        parked_port = p;
      end
    if (parked == null) begin
      mar_log::error("fallback_parked: no input reaches the Y output");
      return;
    end

    // Use up every credit of lane 0 at the Y output
    for (int k = 0; k < `MAR_VC_DEPTH; k++) begin
      filler = route_between(`MAR_PORT_LOCAL, y_port, `MAR_CLASS_RSP, 0, 0);
      env.send(filler);
    end
    env.sinks[y_port].hold_class(`MAR_CLASS_RSP, 1'b1);
    env.wait_done("fallback_parked");

    // Fill an input buffer with a lane-0 packet allocated to the Y output
    env.send(parked);
    env.run(20);
    if (parked.flits_sent != `MAR_VC_DEPTH || parked.flits_seen != 0)
      mar_log::error($sformatf("fallback_parked: %0d flits parked, %0d left", parked.flits_sent,
                               parked.flits_seen));

    // The free credits of lane 1 alone are below the threshold, and less the parked flits
    // they leave nothing
    env.set_threshold(`MAR_THRESH_RESET);
    env.run(5);
    packet.expect_port = x_port;
    env.send(packet);
    env.wait_flits(packet, 1, "fallback_parked");
    mar_log::info($sformatf("fallback_parked: parked from port %0d, loose packet took port %0d",
                            parked_port, packet.out_port));
    release_all();
    env.drain("fallback_parked");
  endtask

  // Find an input with a strict route to an output, other than one input
  function int input_toward(int out_port, int avoid);
    for (int p = 1; p <= `MAR_PORTS; p++)
      if (p % `MAR_PORTS != out_port && p % `MAR_PORTS != avoid &&
          route_between(p % `MAR_PORTS, out_port, `MAR_CLASS_RSP, 0, 0) != null)
        return p % `MAR_PORTS;
    return -1;
  endfunction

  // Send one strict lane-0 packet toward an output and check that it stays parked
  task park(int in_port, int out_port, int length, string what, output bit parked_ok);
    mar_packet packet;
    packet = route_between(in_port, out_port, `MAR_CLASS_RSP, 0, length - 1);
    parked_ok = 1'b0;
    if (packet == null) begin
      mar_log::error($sformatf("%s: no strict route from port %0d to port %0d", what, in_port,
                               out_port));
      return;
    end
    env.send(packet);
    env.run(20);
    if (packet.flits_sent != length || packet.flits_seen != 0) begin
      mar_log::error($sformatf("%s: %0d of %0d flits parked, %0d left", what, packet.flits_sent,
                               length, packet.flits_seen));
      return;
    end
    parked_ok = 1'b1;
  endtask

  // One case of flits parked for one output while a loose packet picks between X and Y.
  // The parked packet owns lane 0 of park_port with no credits, so it is allocated there,
  // and a second packet for the same lane waits behind it with no allocation.
  task parked_case(string label, int descriptor, bit path, int threshold, int free_y,
                   int free_x, int park_port, int allocated_flits, int waiting_flits,
                   bit expect_y);
    mar_packet packet;
    mar_packet filler;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int x_port;
    int filler_port;
    int allocated_port;
    int waiting_port;
    bit parked_ok;

    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 1,
                           $urandom_range(`MAR_PKT_FLITS), $urandom_range(1));
    packet.path = path;
    packet.build(env.node_x, env.node_y);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);
    if (park_port < 0) begin
      mar_log::error($sformatf("%s: no third output to park on", label));
      return;
    end

    // Pick the inputs that fill and park
    filler_port = input_toward(park_port, -1);
    allocated_port = input_toward(park_port, -1);
    waiting_port = input_toward(park_port, allocated_port);
    if (filler_port < 0 || (waiting_flits > 0 && waiting_port < 0)) begin
      mar_log::error($sformatf("%s: too few inputs reach port %0d", label, park_port));
      return;
    end

    // Withhold credits on the loose packet's outputs. Lane 0 of the parking output fills up
    // below, so its own free credits are taken from lane 1 alone.
    env.set_threshold(threshold);
    if (park_port == y_port) hold_credits(y_port, `MAR_VC_DEPTH - free_y, 1);
    else if (free_y < FULL) hold_credits(y_port, FULL - free_y);
    if (park_port == x_port) hold_credits(x_port, `MAR_VC_DEPTH - free_x, 1);
    else if (free_x < FULL) hold_credits(x_port, FULL - free_x);

    // Use up every credit of lane 0 at the parking output
    for (int k = 0; k < `MAR_VC_DEPTH; k++) begin
      filler = route_between(filler_port, park_port, `MAR_CLASS_RSP, 0, 0);
      env.send(filler);
    end
    env.sinks[park_port].hold_class(`MAR_CLASS_RSP, 1'b1);
    env.wait_done(label);

    // Park an allocated packet, then one that waits for its VC
    park(allocated_port, park_port, allocated_flits, label, parked_ok);
    if (parked_ok && waiting_flits > 0)
      park(waiting_port, park_port, waiting_flits, label, parked_ok);

    // Send the loose packet once the measure has settled
    env.run(10);
    packet.expect_port = expect_y ? y_port : x_port;
    env.send(packet);
    env.wait_flits(packet, 1, label);
    mar_log::info($sformatf("%s: path %0d threshold %0d, free credits %0d on Y and %0d on X",
                            label, path, threshold, free_y, free_x));
    mar_log::info($sformatf("%s: %0d flits allocated and %0d waiting for port %0d, took %0s",
                            label, allocated_flits, waiting_flits, park_port,
                            (packet.out_port == y_port) ? "Y" : "X"));
    release_all();
    env.drain(label);
    env.run(10);
  endtask

  // Parked flits count only against the output their packet is allocated to
  task fallback_parked_other();
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int descriptor;
    int y_port;
    int x_port;
    int other_port;

    descriptor = two_way(KIND_DP_LOOSE);
    if (descriptor < 0) begin
      mar_log::error("fallback_parked_other: no two-way route from this node");
      return;
    end
    packet = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 1, 0, 0);
    set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                      packet.dst_x, packet.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);

    // Find a third output that two inputs reach
    other_port = -1;
    for (int o = 0; o < `MAR_PORTS && other_port < 0; o++)
      if (o != y_port && o != x_port && input_toward(o, -1) >= 0 &&
          input_toward(o, input_toward(o, -1)) >= 0)
        other_port = o;
    mar_log::info($sformatf("fallback_parked_other: Y is port %0d, X is port %0d, third is %0d",
                            y_port, x_port, other_port));

    // Check that the parking is seen on its own output
    parked_case("parked on Y", descriptor, 0, 8, 6, FULL, y_port, 3, 0, 0);

    // Flits allocated to X count against X
    parked_case("parked on X", descriptor, 0, 8, 5, 6, x_port, 3, 0, 1);
    parked_case("parked on X low", descriptor, 0, 4, 3, 6, x_port, 2, 0, 0);

    // Flits allocated to Y count against Y
    parked_case("parked on Y path 1", descriptor, 1, 8, 6, 5, y_port, 3, 0, 0);

    // Flits for a third output, allocated or waiting, count against neither
    parked_case("parked elsewhere", descriptor, 0, 9, 8, 7, other_port, 2, 2, 1);
    parked_case("parked elsewhere path 1", descriptor, 1, 9, 7, 8, other_port, 2, 2, 0);

    // Flits waiting for the X lane count against nothing
    parked_case("waiting on X", descriptor, 1, 8, 4, 6, x_port, 2, 3, 0);
    parked_case("waiting on Y", descriptor, 0, 8, 6, 4, y_port, 2, 3, 1);
  endtask

  // Class-1 measure of an output by the selection rules: the local room, or the smaller of it
  // and the report with two or more hops left on the output's axis
  function int spec_measure(int local_measure, int report, int hops);
    if (hops >= 2 && report < local_measure) return report;
    return local_measure;
  endfunction

  // Dual-path choice of a loose head by the selection rules, 1 for the Y output
  function bit spec_takes_y(bit path, int threshold, int free_y, int free_x, int measure_y,
                            int measure_x);
    if (path == 0) return !(free_y < threshold && measure_x > measure_y);
    return free_x < threshold && measure_y > measure_x;
  endfunction

  // Check the report of an output on the input opposite it
  function void check_report(int out_port, int expected, string what);
    int seen;
    seen = int'(env.vif.s_congestion[mar_route_model::opposite(out_port)]);
    mar_log::info($sformatf("%s: report of port %0d is %0d, expected %0d", what, out_port, seen,
                            expected));
    if (seen != expected)
      mar_log::error($sformatf("%s: report of port %0d on input %0d is %0d, expected %0d", what,
                               out_port, mar_route_model::opposite(out_port), seen, expected));
  endfunction

  // Find a mesh input with strict lane-0 routes to one output and to another one
  function bit tail_and_behind(int out_port, output int in_port, output int behind_port);
    for (int p = 1; p < `MAR_PORTS; p++) begin
      if (p == out_port || route_between(p, out_port, `MAR_CLASS_RSP, 0, 1) == null) continue;
      for (int o = 0; o < `MAR_PORTS; o++)
        if (o != out_port && o != p && route_between(p, o, `MAR_CLASS_RSP, 0, 5) != null) begin
          in_port = p;
          behind_port = o;
          return 1;
        end
    end
    return 0;
  endfunction

  // One case of packet A (2 flits) allocated to Y with no credit on lane 0, and packet B
  // (6 flits) for another output queued behind A's tail in the same input VC. A loose PATH 1
  // head then picks between X, with free_x free credits, and Y.
  task behind_tail_case(int descriptor, int threshold, int free_x, int in_port, int behind_port);
    mar_packet probe;
    mar_packet allocated;
    mar_packet behind;
    mar_packet filler;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int x_port;
    int filler_port;
    int free_y;
    int held_y;
    int dx;
    int dy;
    int measure_y;
    int measure_x;
    int expected_report;
    bit expect_y;

    probe = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 1,
                          $urandom_range(`MAR_PKT_FLITS), $urandom_range(1));
    probe.path = 1'b1;
    probe.build(env.node_x, env.node_y);
    set = mar_route_model::admissible(probe.mode, env.node_x, env.node_y, probe.src_x,
                                      probe.dst_x, probe.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    x_port = mar_route_model::preferred(set, 1);
    allocated = route_between(in_port, y_port, `MAR_CLASS_RSP, 0, 1);
    behind = route_between(in_port, behind_port, `MAR_CLASS_RSP, 0, 5);
    filler_port = input_toward(y_port, -1);

    // Withhold credits at X, then use up every credit of lane 0 at Y
    env.set_threshold(threshold);
    hold_credits(x_port, FULL - free_x);
    for (int k = 0; k < `MAR_VC_DEPTH; k++) begin
      filler = route_between(filler_port, y_port, `MAR_CLASS_RSP, 0, 0);
      env.send(filler);
    end
    env.sinks[y_port].hold_class(`MAR_CLASS_RSP, 1'b1);
    env.wait_done("held_flits_behind_tail");
    free_y = `MAR_VC_DEPTH;

    // Park A, allocated to Y, and check the report with A alone
    env.send(allocated);
    env.run(20);
    if (allocated.flits_sent != 2 || allocated.flits_seen != 0)
      mar_log::error($sformatf("held_flits_behind_tail: A has %0d flits in, %0d out",
                               allocated.flits_sent, allocated.flits_seen));
    held_y = allocated.flits_sent - allocated.flits_seen;
    expected_report = (free_y > held_y) ? free_y - held_y : 0;
    check_report(y_port, expected_report, "A alone");

    // Queue B behind A's tail. It waits for no allocation, so Y holds A's flits only.
    env.send(behind);
    env.run(20);
    if (behind.flits_sent != 6 || behind.flits_seen != 0)
      mar_log::error($sformatf("held_flits_behind_tail: B has %0d flits in, %0d out",
                               behind.flits_sent, behind.flits_seen));
    check_report(y_port, expected_report, "B behind A");

    // Send the loose head and expect the choice of the selection rules
    dx = (probe.dst_x > env.node_x) ? probe.dst_x - env.node_x : env.node_x - probe.dst_x;
    dy = (probe.dst_y > env.node_y) ? probe.dst_y - env.node_y : env.node_y - probe.dst_y;
    measure_y = spec_measure(free_y - held_y, env.sinks[y_port].report, dy);
    measure_x = spec_measure(free_x, env.sinks[x_port].report, dx);
    expect_y = spec_takes_y(1'b1, threshold, free_y, free_x, measure_y, measure_x);
    probe.expect_port = expect_y ? y_port : x_port;
    env.send(probe);
    env.wait_flits(probe, 1, "held_flits_behind_tail");
    mar_log::info($sformatf("held_flits_behind_tail: threshold %0d, measure %0d on Y and %0d on X, took %0s, expected %0s",
                            threshold, measure_y, measure_x,
                            (probe.out_port == y_port) ? "Y" : "X", expect_y ? "Y" : "X"));
    release_all();
    env.drain("held_flits_behind_tail");
    env.run(10);
  endtask

  // Flits of a packet queued behind an allocated tail count against no output
  task held_flits_behind_tail();
    localparam int FREE_X = 4;
    int descriptor;
    int in_port;
    int behind_port;
    int flip;
    mar_packet probe;
    bit [`MAR_SET_W-1:0] set;
    int y_port;
    int measure_y;

    descriptor = two_way(KIND_DP_LOOSE);
    if (descriptor < 0) begin
      mar_log::error("held_flits_behind_tail: no two-way route from this node");
      return;
    end
    probe = env.packet_of(`MAR_PORT_LOCAL, KIND_DP_LOOSE, descriptor, `MAR_CLASS_RSP, 1, 0, 0);
    set = mar_route_model::admissible(probe.mode, env.node_x, env.node_y, probe.src_x,
                                      probe.dst_x, probe.dst_y);
    y_port = mar_route_model::preferred(set, 0);
    if (!tail_and_behind(y_port, in_port, behind_port) || input_toward(y_port, -1) < 0) begin
      mar_log::error($sformatf("held_flits_behind_tail: no input reaches port %0d and another",
                               y_port));
      return;
    end
    mar_log::info($sformatf("held_flits_behind_tail: A from port %0d to Y port %0d, B to port %0d",
                            in_port, y_port, behind_port));

    // Find the threshold where the choice flips, with Y at 8 free credits less A's 2 flits
    measure_y = `MAR_VC_DEPTH - 2;
    flip = -1;
    for (int t = 1; t <= `MAR_THRESH_MAX && flip < 0; t++)
      if (spec_takes_y(1'b1, t, `MAR_VC_DEPTH, FREE_X, measure_y, FREE_X) !=
          spec_takes_y(1'b1, t - 1, `MAR_VC_DEPTH, FREE_X, measure_y, FREE_X))
        flip = t;
    if (flip < 0) begin
      mar_log::error("held_flits_behind_tail: the choice flips at no threshold");
      return;
    end

    // Run one threshold each side of the flip
    behind_tail_case(descriptor, flip - 1, FREE_X, in_port, behind_port);
    behind_tail_case(descriptor, flip, FREE_X, in_port, behind_port);
  endtask

  // Odd-even loose: more room wins, Y on a tie
  task fallback_oe();
    int descriptor;
    descriptor = two_way(KIND_OE_LOOSE);
    if (descriptor < 0) begin
      mar_log::error("fallback_oe: no two-way route from this node");
      return;
    end
    selection_case(KIND_OE_LOOSE, descriptor, 0, 6, FULL, FULL, 1);
    selection_case(KIND_OE_LOOSE, descriptor, 1, 6, FULL, FULL, 1);
    selection_case(KIND_OE_LOOSE, descriptor, 0, 6, 9, FULL, 0);
    selection_case(KIND_OE_LOOSE, descriptor, 1, 6, FULL, 9, 1);
    selection_case(KIND_OE_LOOSE, descriptor, 0, 12, 9, 9, 1);
    selection_case(KIND_OE_LOOSE, descriptor, 1, 0, 7, 8, 0);
    selection_case(KIND_OE_LOOSE, descriptor, 0, 12, 8, 7, 1);
    selection_case(KIND_OE_LOOSE, descriptor, 1, 0, 11, FULL, 0);
  endtask

  // A source in the destination's column never splits, even when congested
  task same_column();
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int descriptor;
    int only_port;
    int sent;

    env.set_threshold(12);
    sent = 0;
    for (int p = 0; p < `MAR_PORTS; p++)
      for (int k = 0; k < ROUTE_KINDS; k++)
        foreach (env.candidates[p][k][i]) begin
          descriptor = env.candidates[p][k][i];
          if (source_of(descriptor) % MESH_X != destination_of(descriptor) % MESH_X) continue;
          if (source_of(descriptor) == destination_of(descriptor)) continue;
          if ($urandom_range(2) != 0) continue;
          packet = env.packet_of(p, k, descriptor, `MAR_CLASS_RSP,
                                 $urandom_range(1), $urandom_range(`MAR_PKT_FLITS),
                                 $urandom_range(1));
          set = mar_route_model::admissible(packet.mode, env.node_x, env.node_y, packet.src_x,
                                            packet.dst_x, packet.dst_y);
          only_port = mar_route_model::port_of(set);
          if (only_port == `MAR_PORT_LOCAL) continue;

          // Congest the only output so that a loose packet would rather fall back
          hold_credits(only_port, 8);
          packet.expect_port = only_port;
          env.send(packet);
          env.wait_flits(packet, 1, "same column");
          release_all();
          env.drain("same column");
          sent++;
        end
    mar_log::info($sformatf("same column: %0d packets sent through a congested only output",
                            sent));
    if (sent == 0) mar_log::error("same column: no packet in a destination column passes here");
  endtask

  // Every route kind from every input, alone at zero load
  task route_table();
    mar_packet packet;
    int descriptor;
    int sent;
    int cls;

    env.set_threshold(6);
    sent = 0;
    for (int p = 0; p < `MAR_PORTS; p++)
      for (int k = 0; k < ROUTE_KINDS; k++)
        for (int n = 0; n < 12; n++) begin
          descriptor = env.pick(p, k);
          if (descriptor < 0) break;
          cls = kind_strict(k) ? $urandom_range(1) : `MAR_CLASS_RSP;
          packet = env.packet_of(p, k, descriptor, cls, $urandom_range(1),
                                 $urandom_range(`MAR_PKT_FLITS), $urandom_range(1));
          packet.expect_port = idle_choice(packet);
          env.send(packet);
          env.drain("route table");
          env.run(3);
          sent++;
        end
    mar_log::info($sformatf("route table: %0d packets checked", sent));
  endtask

  // Every TIME against a set of router times in both priorities, with the age wrapping or not
  task age_key_table();
    longint router_times[$];
    longint age;
    int checked;
    int wrapped;
    int expected;
    bit key_seen[32];
    bit [`MAR_CYCLE_W-1:0] mesh_time;

    // Take the ends and middle of the time range, unit edges and random times
    router_times = '{0, 1, 6, 7, 8, 4095, 4096, 16383, 16384, 32759, 32766, 32767};
    repeat (8) router_times.push_back($urandom_range((1 << `MAR_CYCLE_W) - 1));
    checked = 0;
    wrapped = 0;
    foreach (router_times[t])
      for (int stamp = 0; stamp < (1 << `MAR_TIME_W); stamp++)
        for (int prio = 0; prio < 2; prio++) begin
          mesh_time = `MAR_CYCLE_W'(router_times[t]);
          env.vif.key_mesh_time = mesh_time;
          env.vif.key_packet_time = `MAR_TIME_W'(stamp);
          env.vif.key_prio = prio[0];
          #1;

          // The key is used a cycle later, so it is that of the age one cycle on
          age = router_times[t] + 1 - (longint'(stamp) << `MAR_TIME_SHIFT);
          if (age < 0 || age >= (1 << `MAR_CYCLE_W)) wrapped++;
          age = age % (1 << `MAR_CYCLE_W);
          if (age < 0) age += 1 << `MAR_CYCLE_W;
          expected = age_key(age, prio[0]);
          key_seen[expected] = 1;
          if (int'(env.vif.key_value) != expected)
            mar_log::error($sformatf("age key: time %0d, TIME %0d (age %0d) priority %0d gave key %0d, expected %0d",
                                     router_times[t], stamp, age, prio, env.vif.key_value, expected));
          checked++;
        end
    mar_log::info($sformatf("age key: %0d keys checked at %0d router times, %0d of them across the wrap of the time",
                            checked, router_times.size(), wrapped));

    // Check that the set reached every key and both sides of the wrap
    if (wrapped == 0) mar_log::error("age key: no age crossed the wrap of the time");
    foreach (key_seen[k])
      if (!key_seen[k]) mar_log::error($sformatf("age key: key %0d never expected", k));
  endtask

  // A response without a head flit from (1,0) to (4,2) leaves router (1,0) east with the set {E}
  // of (2,0), which only the source column in the router fields gives
  task headless_source_column();
    mar_packet packet;
    bit [`MAR_SET_W-1:0] set;
    int north;
    int lengths[3] = '{`MAR_PKT_FLITS, 2, 5};
    int cases;

    if (env.node_x != 1 || env.node_y != 0) begin
      mar_log::error("headless_source_column: runs at node (1,0) only");
      return;
    end
    set = mar_route_model::admissible(`MAR_MODE_DP, 2, 0, 1, 4, 2);
    if (set != `MAR_SET_EAST)
      mar_log::error($sformatf("headless_source_column: model set %b at (2,0)", set));
    north = `MAR_PORT_NORTH;
    cases = 0;

    // Dual-path on PATH 1, dual-path on PATH 0 with north congested, odd-even with north congested
    for (int mode_case = 0; mode_case < 3; mode_case++)
      foreach (lengths[l]) begin
        env.set_threshold(`MAR_THRESH_RESET);
        packet = env.make_packet(`MAR_PORT_LOCAL, (mode_case == 2) ? `MAR_MODE_OE : `MAR_MODE_DP,
                                 1'b0, mode_case == 0, `MAR_CLASS_RSP, $urandom_range(1), 1, 0, 4,
                                 2, lengths[l]);
        if (!packet.headless() || packet.flits[0][`MAR_RT_HEADER])
          mar_log::error($sformatf("%s: built with a head flit", packet.describe()));
        if (mode_case > 0) hold_credits(north, 7);
        env.run(10);
        packet.expect_port = `MAR_PORT_EAST;
        env.send(packet);
        env.wait_flits(packet, packet.length(), "headless_source_column");
        if (packet.flits_out[0][`MAR_RT_SET] != `MAR_SET_EAST)
          mar_log::error($sformatf("%s: set %b for (2,0), expected {E}", packet.describe(),
                                   packet.flits_out[0][`MAR_RT_SET]));
        mar_log::info($sformatf("headless_source_column: mode %0d path %0d, %0d flits, left on port %0d with set %b",
                                packet.mode, packet.path, packet.length(), packet.out_port,
                                packet.flits_out[0][`MAR_RT_SET]));
        release_all();
        env.drain("headless_source_column");
        env.run(5);
        cases++;
      end
    mar_log::info($sformatf("headless_source_column: %0d cases checked", cases));
  endtask

  // The first flit of a response without a head flit keeps its data field while SET is
  // rewritten, and the second keeps the reorder fields in its strobe field
  task headless_passthrough();
    mar_packet packet;
    bit [`MAR_SET_W-1:0] sent_set;
    bit [`MAR_SET_W-1:0] left_set;
    bit [`MAR_STRB_W-1:0] order;
    int kinds[3] = '{KIND_XY, KIND_OE_LOOSE, KIND_DP_LOOSE};
    int descriptor;
    int sent;
    int rewritten;
    int order_unlike_set;

    sent = 0;
    rewritten = 0;
    order_unlike_set = 0;
    env.set_threshold(6);
    for (int p = 0; p < `MAR_PORTS; p++)
      foreach (kinds[k])
        for (int n = 0; n < 8; n++) begin
          descriptor = env.pick(p, kinds[k]);
          if (descriptor < 0) break;
          packet = env.packet_of(p, kinds[k], descriptor, `MAR_CLASS_RSP, $urandom_range(1),
                                 2 + $urandom_range(`MAR_PKT_FLITS - 2), $urandom_range(1));
          if (kinds[k] == KIND_XY) begin
            packet.strict = 1'b0;
            packet.build(env.node_x, env.node_y);
          end
          env.send(packet);
          env.drain("headless_passthrough");
          env.run(3);
          sent++;

          // Compare the strobe fields by hand, the data fields are checked on every flit
          sent_set = packet.flits[0][`MAR_RT_SET];
          left_set = packet.flits_out[0][`MAR_RT_SET];
          order = packet.flits[1][`MAR_F_STRB];
          if (packet.flits_out[0][`MAR_F_DATA] != packet.flits[0][`MAR_F_DATA])
            mar_log::error($sformatf("%s: data field of the first flit changed", packet.describe()));
          if (packet.flits_out[1][`MAR_F_STRB] != order)
            mar_log::error($sformatf("%s: reorder fields %h left as %h", packet.describe(), order,
                                     packet.flits_out[1][`MAR_F_STRB]));
          for (int f = 2; f < packet.length(); f++)
            if (packet.flits_out[f][`MAR_F_STRB] != '0)
              mar_log::error($sformatf("%s: strobe field of flit %0d not zero", packet.describe(), f));
          if (packet.out_port != `MAR_PORT_LOCAL) begin
            if (left_set != sent_set) rewritten++;
            if (order[`MAR_SET_W-1:0] != left_set) order_unlike_set++;
          end
        end
    mar_log::info($sformatf("headless_passthrough: %0d packets, SET rewritten in %0d, reorder bits unlike the new set in %0d",
                            sent, rewritten, order_unlike_set));
    if (rewritten == 0 || order_unlike_set == 0)
      mar_log::error("headless_passthrough: no packet changed its set, so the case was not reached");
  endtask

  // Count the flits of a packet that did not leave one zero-load hop after their link cycle
  function int off_pace(mar_packet packet);
    off_pace = 0;
    if (packet.flit_out_cycle.size() != packet.length()) return packet.length();
    foreach (packet.flit_out_cycle[f])
      if (packet.flit_out_cycle[f] != packet.flit_in_cycle[f] + 3) off_pace++;
  endfunction

  // Requests blocked at an output hold neither the VCs nor the switch that responses need
  task class_isolation();
    int out_port;
    int inputs[$];
    int sources[2];
    mar_packet packet;
    mar_packet requests[$];
    mar_packet responses[$];
    int requests_out;
    int late;

    out_port = contested_output(inputs);
    if (out_port < 0) begin
      mar_log::error("class_isolation: no output with two mesh inputs here");
      return;
    end
    sources = '{inputs[0], inputs[1]};
    mar_log::info($sformatf("class_isolation: output %0d, inputs %0d and %0d", out_port,
                            sources[0], sources[1]));

    // Block class 0 at the output with both request lanes allocated to packets of the first input
    env.sinks[out_port].hold_class(`MAR_CLASS_REQ, 1'b1);
    for (int lane = 0; lane < 2; lane++)
      for (int k = 0; k < 2; k++) begin
        packet = route_between(sources[0], out_port, `MAR_CLASS_REQ, lane, `MAR_PKT_FLITS);
        packet.link_age = 0;
        requests.push_back(packet);
        env.send(packet);
      end
    env.run(20);

    // Queue old high-priority request heads on the second input, waiting for those VCs
    for (int lane = 0; lane < 2; lane++) begin
      packet = route_between(sources[1], out_port, `MAR_CLASS_REQ, lane, `MAR_PKT_FLITS, 1);
      packet.link_age = 3000;
      requests.push_back(packet);
      env.send(packet);
    end
    env.run(20);

    // Check that both request lanes are stuck with full input buffers on both inputs
    if (requests[0].flits_seen != `MAR_VC_DEPTH || requests[1].flits_seen != 0 ||
        requests[2].flits_seen != `MAR_VC_DEPTH || requests[3].flits_seen != 0 ||
        requests[4].flits_seen != 0 || requests[4].flits_sent != `MAR_VC_DEPTH ||
        requests[5].flits_seen != 0 || requests[5].flits_sent != `MAR_VC_DEPTH) begin
      mar_log::error("class_isolation: the requests were not blocked as planned, so the case was not reached");
      env.sinks[out_port].hold_class(`MAR_CLASS_REQ, 1'b0);
      return;
    end
    requests_out = env.scoreboard.flits_out;

    // Send young responses through both inputs to the same output, one at a time
    foreach (sources[s]) begin
      for (int lane = 0; lane < 2; lane++)
        responses.push_back(route_between(sources[s], out_port, `MAR_CLASS_RSP, lane, 0));
      packet = only_route(sources[s], out_port, 0, `MAR_PKT_FLITS);
      if (packet == null)
        packet = route_between(sources[s], out_port, `MAR_CLASS_RSP, 1, `MAR_PKT_FLITS);
      responses.push_back(packet);
    end
    foreach (responses[r]) begin
      responses[r].link_age = 0;
      env.send(responses[r]);
      env.wait_flits(responses[r], responses[r].length(), "class_isolation");
      env.run(3);
      late = off_pace(responses[r]);
      mar_log::info($sformatf("class_isolation: %s left with %0d of %0d flits late",
                              responses[r].describe(), late, responses[r].length()));
      if (late > 0)
        mar_log::error($sformatf("class_isolation: %s waited behind blocked requests, %0d flits later than 3 cycles",
                                 responses[r].describe(), late));
      requests_out += responses[r].length();
    end

    // Check that the requests stayed blocked while the responses passed
    if (env.scoreboard.flits_out != requests_out)
      mar_log::error("class_isolation: a request moved while the responses passed, so the case was not kept");
    mar_log::info($sformatf("class_isolation: %0d responses passed %0d blocked requests",
                            responses.size(), requests.size()));
    env.sinks[out_port].hold_class(`MAR_CLASS_REQ, 1'b0);
    env.drain("class_isolation");
  endtask

  // A speculative head loses the switch to a body flit of a packet that holds its VC, whatever
  // their ages, and ranks by age once it holds its own VC
  task nonspeculative_first();
    int out_port;
    int inputs[$];
    mar_packet body;
    mar_packet head;
    longint start;
    longint head_out;
    int late;
    int cases;

    out_port = contested_output(inputs);
    if (out_port < 0) begin
      mar_log::error("nonspeculative_first: no output with two mesh inputs here");
      return;
    end

    cases = 0;
    for (int old_body = 0; old_body < 2; old_body++) begin
      body = route_between(inputs[0], out_port, `MAR_CLASS_REQ, 0, `MAR_PKT_FLITS, old_body);
      body.link_age = old_body ? 3000 : 0;
      head = route_between(inputs[1], out_port, `MAR_CLASS_RSP, 0, 0, !old_body);
      head.link_age = old_body ? 0 : 3000;

      // Send the head in the link cycle of the fourth flit of the body packet
      env.send(body);
      start = env.cycle;
      while (body.flits_sent < 3) begin
        env.step();
        if (env.cycle - start > env.hang_limit) env.finish_test("hang");
      end
      env.send(head);
      env.wait_flits(body, body.length(), "nonspeculative_first");
      env.wait_flits(head, 1, "nonspeculative_first");
      head_out = head.flit_out_cycle[0];

      // Check that the body flits entered back to back and one of them met the head
      foreach (body.flit_in_cycle[f])
        if (body.flit_in_cycle[f] != body.flit_in_cycle[0] + f || head.head_in_cycle != body.flit_in_cycle[3]) begin
          mar_log::error("nonspeculative_first: the body flits did not meet the head, so the case was not reached");
          break;
        end

      mar_log::info($sformatf("nonspeculative_first: %s body from input %0d, %s head from input %0d, head entered in cycle %0d and left in %0d, body tail left in %0d",
                              old_body ? "old" : "young", inputs[0], old_body ? "young" : "old",
                              inputs[1], head.head_in_cycle, head_out, body.tail_out_cycle));

      // The body flit that met the head wins its first request
      if (head_out == head.head_in_cycle + 3)
        mar_log::error($sformatf("nonspeculative_first: the %s speculative head left at zero load ahead of a body flit holding its VC",
                                 old_body ? "young" : "old"));

      // An old head wins the next cycle, a young one waits for the tail of the old body
      late = off_pace(body);
      if (!old_body && (head_out != head.head_in_cycle + 4 || late != body.length() - 4))
        mar_log::error($sformatf("nonspeculative_first: the old head left %0d cycles after its link cycle with %0d body flits late, expected 4 and %0d",
                                 head_out - head.head_in_cycle, late, body.length() - 4));
      if (old_body && (head_out != body.tail_out_cycle + 1 || late != 0))
        mar_log::error($sformatf("nonspeculative_first: the young head left in cycle %0d with %0d body flits late, expected cycle %0d and none",
                                 head_out, late, body.tail_out_cycle + 1));
      env.drain("nonspeculative_first");
      env.run(10);
      cases++;
    end
    mar_log::info($sformatf("nonspeculative_first: %0d cases checked", cases));
  endtask

  // Give back one request credit of a lane at an output and expect one flit on it 3 cycles later,
  // or 4 on a mesh output, whose neighbour frees the slot a cycle before its reverse word carries it
  task return_credit(int out_port, int lane, ref longint expected[$]);
    bit [`MAR_VC_W-1:0] vc;
    vc = {`MAR_CLASS_REQ, lane[0]};
    env.sinks[out_port].hold[vc] = 1'b0;
    env.step();
    env.sinks[out_port].hold[vc] = 1'b1;
    if (!env.vif.m_credit_valid[out_port] || env.vif.m_credit_vc[out_port] != vc)
      mar_log::error($sformatf("credit_reuse: the sink gave back no credit on vc %0d in cycle %0d",
                               vc, env.cycle));
    expected.push_back(env.cycle + ((out_port == `MAR_PORT_LOCAL) ? 3 : 4));
  endtask

  // Output cycles of the flits of some packets, in order, from a given flit of the first
  function void out_cycles(mar_packet packets[$], int from, ref longint cycles[$]);
    cycles.delete();
    foreach (packets[k])
      foreach (packets[k].flit_out_cycle[f])
        if (k > 0 || f >= from) cycles.push_back(packets[k].flit_out_cycle[f]);
  endfunction

  // A credit counts at the end of the cycle it arrives, and only for its own VC
  task credit_reuse();
    int in_port;
    int out_port;
    int gaps[8] = '{1, 1, 3, 2, 5, 1, 4, 1};
    int lane_one_gaps[4] = '{2, 1, 1, 3};
    mar_packet lanes[2][$];
    mar_packet packet;
    longint expected[$];
    longint seen[$];
    int lane_zero_out;
    int lane_one_out;

    // Find a request route that leaves by a mesh output, from a neighbor where there is one
    in_port = -1;
    for (int o = 1; o < `MAR_PORTS && in_port < 0; o++)
      for (int n = 1; n <= `MAR_PORTS && in_port < 0; n++)
        if (n % `MAR_PORTS != o && route_between(n % `MAR_PORTS, o, `MAR_CLASS_REQ, 0, 0) != null) begin
          in_port = n % `MAR_PORTS;
          out_port = o;
        end
    if (in_port < 0) begin
      mar_log::error("credit_reuse: no request route through this node");
      return;
    end

    // Use up the credits of both request lanes, with two packets waiting behind on each
    env.sinks[out_port].hold_class(`MAR_CLASS_REQ, 1'b1);
    for (int lane = 0; lane < 2; lane++)
      for (int k = 0; k < 2; k++) begin
        packet = route_between(in_port, out_port, `MAR_CLASS_REQ, lane, `MAR_PKT_FLITS);
        lanes[lane].push_back(packet);
        env.send(packet);
      end
    env.run(40);
    if (lanes[0][0].flits_seen != `MAR_VC_DEPTH || lanes[1][0].flits_seen != `MAR_VC_DEPTH ||
        lanes[0][1].flits_seen != 0 || lanes[1][1].flits_seen != 0) begin
      mar_log::error("credit_reuse: the request lanes did not fill up, so the case was not reached");
      env.sinks[out_port].hold_class(`MAR_CLASS_REQ, 1'b0);
      return;
    end

    // Return lane 0 credits one at a time, some in consecutive cycles
    foreach (gaps[g]) begin
      env.run(gaps[g] - 1);
      return_credit(out_port, 0, expected);
    end
    env.run(10);
    out_cycles(lanes[0], `MAR_VC_DEPTH, seen);
    lane_zero_out = seen.size();
    if (seen != expected)
      mar_log::error($sformatf("credit_reuse: lane 0 flits left in cycles %p after credits, expected %p",
                               seen, expected));
    if (lanes[1][0].flits_seen != `MAR_VC_DEPTH)
      mar_log::error("credit_reuse: a lane 0 credit let a lane 1 flit leave");

    // Return lane 1 credits while lane 0 still has flits waiting
    expected.delete();
    foreach (lane_one_gaps[g]) begin
      env.run(lane_one_gaps[g] - 1);
      return_credit(out_port, 1, expected);
    end
    env.run(10);
    out_cycles(lanes[1], `MAR_VC_DEPTH, seen);
    lane_one_out = seen.size();
    if (seen != expected)
      mar_log::error($sformatf("credit_reuse: lane 1 flits left in cycles %p after credits, expected %p",
                               seen, expected));
    out_cycles(lanes[0], `MAR_VC_DEPTH, seen);
    if (seen.size() != lane_zero_out)
      mar_log::error("credit_reuse: a lane 1 credit let a lane 0 flit leave");

    mar_log::info($sformatf("credit_reuse: input %0d to output %0d, %0d lane 0 and %0d lane 1 flits left on time after their credits",
                            in_port, out_port, lane_zero_out, lane_one_out));
    env.sinks[out_port].hold_class(`MAR_CLASS_REQ, 1'b0);
    env.drain("credit_reuse");
  endtask

  // Send a loose response toward an output whose lane 0 is taken, and expect lane 1 at zero load
  task loose_on_lane_one(int in_port, int out_port, int in_lane, string what);
    mar_packet packet;
    int late;
    packet = only_route(in_port, out_port, in_lane, `MAR_PKT_FLITS);
    env.send(packet);
    env.wait_flits(packet, packet.length(), "loose_free_lane");
    late = off_pace(packet);
    mar_log::info($sformatf("loose_free_lane: %s, %s left on vc %0d with %0d flits late", what,
                            packet.describe(), packet.out_vc, late));
    if (packet.out_vc != {`MAR_CLASS_RSP, 1'b1})
      mar_log::error($sformatf("loose_free_lane: %s, %s left on vc %0d, expected the free lane 1",
                               what, packet.describe(), packet.out_vc));
    if (late > 0)
      mar_log::error($sformatf("loose_free_lane: %s, %s had %0d flits later than 3 cycles", what,
                               packet.describe(), late));
  endtask

  // A loose packet takes the free lane of its class while the other one is allocated
  task loose_free_lane();
    int out_port;
    int loose_port;
    int strict_port;
    mar_packet packet;
    mar_packet holder;

    // Find a loose single-output route and a strict route from another input to one output,
    // taking the loose one from a neighbor where there is one
    out_port = -1;
    for (int o = 1; o < `MAR_PORTS && out_port < 0; o++)
      for (int n = 1; n <= `MAR_PORTS && out_port < 0; n++)
        if (n % `MAR_PORTS != o && only_route(n % `MAR_PORTS, o, 0, `MAR_PKT_FLITS) != null)
          for (int k = 0; k < `MAR_PORTS && out_port < 0; k++)
            if (k != o && k != n % `MAR_PORTS && route_between(k, o, `MAR_CLASS_RSP, 0, 0) != null) begin
              out_port = o;
              loose_port = n % `MAR_PORTS;
              strict_port = k;
            end
    if (out_port < 0) begin
      mar_log::error("loose_free_lane: no output with a loose and a strict route here");
      return;
    end
    mar_log::info($sformatf("loose_free_lane: output %0d, loose input %0d, strict input %0d",
                            out_port, loose_port, strict_port));

    // Lane 0 allocated to a packet with no credits
    for (int k = 0; k < `MAR_VC_DEPTH; k++)
      env.send(route_between(strict_port, out_port, `MAR_CLASS_RSP, 0, 0));
    env.sinks[out_port].hold[{`MAR_CLASS_RSP, 1'b0}] = 1'b1;
    env.wait_done("loose_free_lane");
    holder = route_between(strict_port, out_port, `MAR_CLASS_RSP, 0, `MAR_PKT_FLITS);
    env.send(holder);
    env.run(20);
    if (holder.flits_sent != `MAR_VC_DEPTH || holder.flits_seen != 0)
      mar_log::error("loose_free_lane: the lane 0 packet was not held, so the first case was not reached");
    loose_on_lane_one(loose_port, out_port, 0, "lane 0 without credits");
    loose_on_lane_one(loose_port, out_port, 1, "lane 0 without credits");
    if (holder.flits_seen != 0)
      mar_log::error("loose_free_lane: the lane 0 packet moved, so the first case was not kept");
    env.sinks[out_port].hold[{`MAR_CLASS_RSP, 1'b0}] = 1'b0;
    env.drain("loose_free_lane");
    env.run(10);

    // Lane 0 allocated to a packet whose head has left and whose body has not arrived
    holder = route_between(strict_port, out_port, `MAR_CLASS_RSP, 0, `MAR_PKT_FLITS);
    env.send(holder);
    env.step();
    env.drivers[strict_port].idle_percent = 100;
    env.wait_flits(holder, 1, "loose_free_lane");
    env.run(3);
    if (holder.flits_sent != 1)
      mar_log::error("loose_free_lane: the body of the lane 0 packet was sent, so the second case was not reached");
    loose_on_lane_one(loose_port, out_port, 0, "lane 0 with credits, body not arrived");
    loose_on_lane_one(loose_port, out_port, 1, "lane 0 with credits, body not arrived");
    if (holder.flits_seen != 1)
      mar_log::error("loose_free_lane: the lane 0 packet moved, so the second case was not kept");
    env.drivers[strict_port].idle_percent = 0;
    env.drain("loose_free_lane");
  endtask

  // Random traffic on every input with random backpressure
  function void queue_random(int per_input, int max_idle);
    mar_packet packet;
    for (int p = 0; p < `MAR_PORTS; p++) begin
      env.drivers[p].idle_percent = $urandom_range(max_idle);
      env.sinks[p].min_delay = $urandom_range(2);
      env.sinks[p].max_extra = $urandom_range(12);
      env.sinks[p].stall_percent = $urandom_range(40);
      for (int k = 0; k < per_input; k++) begin
        packet = env.random_packet(p);
        if (packet != null) env.send(packet);
      end
    end
    env.set_threshold($urandom_range(`MAR_THRESH_MAX));
    mar_log::info($sformatf("random: %0d packets queued", env.scoreboard.packets_added));
  endfunction

  task random_traffic(int stop_after = 0);
    int sink_port;
    int hold_vc;
    longint hold_until[`MAR_PORTS][`MAR_NUM_VC];
    longint last_change;
    int last_out;

    foreach (hold_until[p, v]) hold_until[p][v] = 0;

    last_change = env.cycle;
    last_out = env.scoreboard.flits_out;
    while (!env.scoreboard.all_done()) begin
      env.step();
      if (stop_after > 0 && env.cycle >= stop_after) return;

      // Congest a random output VC now and then
      if ($urandom_range(99) < 2) begin
        sink_port = $urandom_range(`MAR_PORTS - 1);
        hold_vc = $urandom_range(`MAR_NUM_VC - 1);
        env.sinks[sink_port].hold[hold_vc] = 1'b1;
        hold_until[sink_port][hold_vc] = env.cycle + $urandom_range(200);
      end
      for (int p = 0; p < `MAR_PORTS; p++)
        for (int v = 0; v < `MAR_NUM_VC; v++)
          if (env.cycle >= hold_until[p][v]) env.sinks[p].hold[v] = 1'b0;
      if ($urandom_range(999) == 0) env.set_threshold($urandom_range(`MAR_THRESH_MAX));

      // Change a neighbor's report now and then
      if ($urandom_range(99) == 0)
        env.sinks[$urandom_range(`MAR_PORTS - 1)].report = $urandom_range(`MAR_MEASURE_FULL);

      if (env.scoreboard.flits_out != last_out) begin
        last_out = env.scoreboard.flits_out;
        last_change = env.cycle;
      end
      if (env.cycle - last_change > env.hang_limit) begin
        mar_log::error($sformatf("random: no flit left for %0d cycles", env.hang_limit));
        env.report_stuck();
        env.finish_test("hang");
      end
    end
    release_all();
    env.drain("random");
    env.scoreboard.report_coverage();
    mar_log::info($sformatf("random: %0d packets and %0d flits left", env.scoreboard.packets_done,
                            env.scoreboard.flits_out));
    mar_log::info($sformatf("random: %0d preferred and %0d fallback choices",
                            env.scoreboard.preferred_taken, env.scoreboard.fallbacks));
  endtask

  // Reset under load, then a full load on the clean router
  task reset_mid_traffic(int per_input);
    queue_random(per_input, 70);
    random_traffic(300 + $urandom_range(200));
    mar_log::info($sformatf("reset: %0d of %0d packets out, %0d flits in flight",
                            env.scoreboard.packets_done, env.scoreboard.packets_added,
                            env.scoreboard.flits_in - env.scoreboard.flits_out));
    env.reset_assert();

    // Queue before the release so that the first cycle carries flits
    queue_random(per_input, 0);
    env.reset_release(16 + $urandom_range(8));
    random_traffic();
  endtask

  // Credits back on every input equal the flits taken
  function void check_credits();
    for (int p = 0; p < `MAR_PORTS; p++)
      for (int v = 0; v < `MAR_NUM_VC; v++)
        if (env.drivers[p].credits_back[v] != env.drivers[p].flits_sent[v])
          mar_log::error($sformatf("input %0d vc %0d: %0d credits returned for %0d flits", p, v,
                                   env.drivers[p].credits_back[v],
                                   env.drivers[p].flits_sent[v]));
  endfunction

  task run();
    string name;
    int x;
    int y;
    int seed;
    int packets;
    int max_idle;
    int threshold;

    // Read the test selection
    name = "random";
    x = 2;
    y = 2;
    seed = 1;
    packets = 100;
    max_idle = 70;
    prio_bonus = 2;
    share_tolerance_percent = 5;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("X=%d", x));
    void'($value$plusargs("Y=%d", y));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PACKETS=%d", packets));
    void'($value$plusargs("MAX_IDLE=%d", max_idle));
    threshold = 6;
    void'($value$plusargs("THRESH=%d", threshold));
    void'($value$plusargs("PRIO_BONUS=%d", prio_bonus));
    void'($value$plusargs("SHARE_TOLERANCE=%d", share_tolerance_percent));
    test_name = $sformatf("%s node (%0d,%0d) seed %0d", name, x, y, seed);
    void'($urandom(seed));
    mar_log::info($sformatf("start %s", test_name));

    env.place(x, y);
    env.set_threshold(6);
    env.reset();

    case (name)
      "latency": latency();
      "stream": stream(`MAR_PKT_FLITS);
      "stream_single": stream(0);
      "aging": aging(0);
      "aging_long": aging(`MAR_PKT_FLITS);
      "merge_fairness": merge_fairness();
      "local_injection": local_injection();
      "local_lanes": local_lanes();
      "fallback_saturated": fallback_saturated();
      "fallback_dp": fallback_dp();
      "fallback_threshold": fallback_threshold(threshold);
      "fallback_oe": fallback_oe();
      "fallback_remote": fallback_remote();
      "fallback_remote_local": fallback_remote_local();
      "fallback_straight": fallback_straight();
      "congestion_report": congestion_report();
      "aging_prio_old": aging_prio_old();
      "vca_oldest_first": vca_oldest_first();
      "fallback_parked": fallback_parked();
      "fallback_parked_other": fallback_parked_other();
      "held_flits_behind_tail": held_flits_behind_tail();
      "same_column": same_column();
      "route_table": route_table();
      "age_key_table": age_key_table();
      "headless_source_column": headless_source_column();
      "headless_passthrough": headless_passthrough();
      "class_isolation": class_isolation();
      "nonspeculative_first": nonspeculative_first();
      "credit_reuse": credit_reuse();
      "loose_free_lane": loose_free_lane();
      "random": begin
        queue_random(packets, max_idle);
        random_traffic();
      end
      "reset_mid_traffic": reset_mid_traffic(packets);
      default: mar_log::error($sformatf("unknown test %s", name));
    endcase

    // Final checks after the router is empty
    release_all();
    env.drain("final drain");
    env.run(20);
    env.scoreboard.final_check();
    check_credits();

    if (mar_log::errors == 0)
      $display("RESULT PASS %s (%0d packets, %0d cycles)", test_name,
               env.scoreboard.packets_done, env.cycle);
    else $display("RESULT FAIL %s (%0d errors)", test_name, mar_log::errors);
  endtask
endclass

// Router test environment

class mar_router_env;
  virtual mar_router_if vif;
  mar_link_driver drivers[`MAR_PORTS];
  mar_link_sink sinks[`MAR_PORTS];
  mar_scoreboard scoreboard;
  int node_x;
  int node_y;
  longint cycle;
  longint max_cycles;
  int hang_limit;
  int next_serial;
  int candidates[`MAR_PORTS][ROUTE_KINDS][$];

  function new(virtual mar_router_if vif);
    this.vif = vif;
    scoreboard = new();
    for (int p = 0; p < `MAR_PORTS; p++) begin
      drivers[p] = new(vif, scoreboard, p);
      sinks[p] = new(vif, scoreboard, p);
    end
    max_cycles = 400000;
    hang_limit = 3000;
    next_serial = 1;
  endfunction

  // Record which packet descriptors can legally enter each input port
  function void build_candidates();
    bit seen[MESH_X][MESH_Y][`MAR_PORTS];
    int stack_x[$];
    int stack_y[$];
    int stack_port[$];
    bit [`MAR_PORTS-1:0] found;
    bit [`MAR_SET_W-1:0] set;
    int x;
    int y;
    int in_port;
    int next_x;
    int next_y;

    for (int p = 0; p < `MAR_PORTS; p++)
      for (int k = 0; k < ROUTE_KINDS; k++) candidates[p][k].delete();

    for (int k = 0; k < ROUTE_KINDS; k++)
      for (int src = 0; src < MESH_X * MESH_Y; src++)
        for (int dst = 0; dst < MESH_X * MESH_Y; dst++) begin
          foreach (seen[i, j, q]) seen[i][j][q] = 1'b0;
          found = '0;
          stack_x.push_back(src % MESH_X);
          stack_y.push_back(src / MESH_X);
          stack_port.push_back(`MAR_PORT_LOCAL);

          // Walk every route the kind allows
          while (stack_x.size() > 0) begin
            x = stack_x.pop_back();
            y = stack_y.pop_back();
            in_port = stack_port.pop_back();
            if (seen[x][y][in_port]) continue;
            seen[x][y][in_port] = 1'b1;
            if (x == node_x && y == node_y) found[in_port] = 1'b1;
            set = mar_route_model::admissible(kind_mode(k), x, y, src % MESH_X, dst % MESH_X,
                                              dst / MESH_X);
            if (kind_strict(k) && mar_route_model::count_of(set) == 2) begin
              set = '0;
              set[mar_route_model::preferred(
                  mar_route_model::admissible(kind_mode(k), x, y, src % MESH_X, dst % MESH_X,
                                              dst / MESH_X), kind_path(k))] = 1'b1;
            end
            for (int o = 1; o < `MAR_PORTS; o++)
              if (set[o]) begin
                mar_route_model::neighbor(x, y, o, next_x, next_y);
                stack_x.push_back(next_x);
                stack_y.push_back(next_y);
                stack_port.push_back(mar_route_model::opposite(o));
              end
          end

          for (int p = 0; p < `MAR_PORTS; p++)
            if (found[p]) candidates[p][k].push_back(descriptor_of(src, dst));
        end
  endfunction

  function void place(int x, int y);
    node_x = x;
    node_y = y;
    scoreboard.node_x = x;
    scoreboard.node_y = y;
    build_candidates();
  endfunction

  function void set_threshold(int threshold);
    vif.cfg_threshold = threshold;
  endfunction

  task reset(int cycles = 8);
    reset_assert();
    reset_release(cycles);
  endtask

  // Assert reset and forget every packet in flight
  function void reset_assert();
    vif.rst_n = 1'b0;
    vif.node_x = node_x;
    vif.node_y = node_y;
    for (int p = 0; p < `MAR_PORTS; p++) begin
      drivers[p].clear();
      drivers[p].drive_idle();
      sinks[p].clear();
      vif.m_credit_valid[p] = 1'b0;
      vif.m_credit_vc[p] = '0;
      vif.m_congestion[p] = `MAR_MEASURE_FULL;
    end
    scoreboard.clear();
  endfunction

  task reset_release(int cycles);
    repeat (cycles) @(negedge vif.clk);

    // Release reset with the first cycle's traffic already on the links
    vif.rst_n = 1'b1;
    cycle = 0;
    work();
  endtask

  task step();
    @(negedge vif.clk);
    work();
  endtask

  task work();
    cycle++;
    mar_log::cycle = cycle;

    for (int p = 0; p < `MAR_PORTS; p++) sinks[p].step(cycle);
    for (int p = 0; p < `MAR_PORTS; p++) drivers[p].step(cycle);

    if (cycle % 1000 == 0)
      mar_log::info($sformatf("progress: %0d flits in, %0d out, %0d of %0d packets done",
                              scoreboard.flits_in, scoreboard.flits_out, scoreboard.packets_done,
                              scoreboard.packets_added));
    if (cycle >= max_cycles) begin
      mar_log::error($sformatf("watchdog: %0d cycles", cycle));
      finish_test("watchdog");
    end
  endtask

  task run(int cycles);
    repeat (cycles) step();
  endtask

  function bit idle();
    if (!scoreboard.all_done()) return 0;
    for (int p = 0; p < `MAR_PORTS; p++) begin
      if (drivers[p].busy() || !drivers[p].credits_home()) return 0;
      if (!sinks[p].empty()) return 0;
    end
    return 1;
  endfunction

  // Run until every packet has left and every credit is home
  task drain(string what = "drain");
    longint last_change;
    int last_out;
    last_change = cycle;
    last_out = scoreboard.flits_out;
    while (!idle()) begin
      step();
      if (scoreboard.flits_out != last_out) begin
        last_out = scoreboard.flits_out;
        last_change = cycle;
      end
      if (cycle - last_change > hang_limit) begin
        mar_log::error($sformatf("%s: no flit left for %0d cycles, %0d of %0d packets done", what,
                                 hang_limit, scoreboard.packets_done, scoreboard.packets_added));
        report_stuck();
        finish_test("hang");
      end
    end
  endtask

  // Run until every packet has left, credits or not
  task wait_done(string what);
    longint start;
    start = cycle;
    while (!scoreboard.all_done()) begin
      step();
      if (cycle - start > hang_limit) begin
        mar_log::error($sformatf("%s: packets did not leave in %0d cycles", what, hang_limit));
        report_stuck();
        finish_test("hang");
      end
    end
  endtask

  // Run until the first flits of a packet have left
  task wait_flits(mar_packet packet, int count, string what);
    longint start;
    start = cycle;
    while (packet.flits_seen < count) begin
      step();
      if (cycle - start > hang_limit) begin
        mar_log::error($sformatf("%s: %s did not leave in %0d cycles", what, packet.describe(),
                                 hang_limit));
        report_stuck();
        finish_test("hang");
      end
    end
  endtask

  function void report_stuck();
    foreach (scoreboard.packets[serial])
      if (scoreboard.packets[serial].flits_seen != scoreboard.packets[serial].length())
        mar_log::info($sformatf("stuck: %s, %0d flits sent, %0d left",
                                scoreboard.packets[serial].describe(),
                                scoreboard.packets[serial].flits_sent,
                                scoreboard.packets[serial].flits_seen));
  endfunction

  // Create a packet entering this node
  function mar_packet make_packet(int in_port, int mode, bit strict, bit path, int cls, int lane,
                                  int src_x, int src_y, int dst_x, int dst_y, int data_flits,
                                  bit prio = 0);
    mar_packet packet = new();
    packet.serial = next_serial++;
    packet.in_port = in_port;
    packet.mode = mode;
    packet.strict = strict;
    packet.path = path;
    packet.cls = cls;
    packet.in_lane = lane;
    packet.src_x = src_x;
    packet.src_y = src_y;
    packet.dst_x = dst_x;
    packet.dst_y = dst_y;
    packet.data_flits = data_flits;
    packet.prio = prio;
    packet.build(node_x, node_y);
    return packet;
  endfunction

  function void send(mar_packet packet);
    scoreboard.add(packet);
    drivers[packet.in_port].enqueue(packet);
  endfunction

  // Pick a legal descriptor of a kind for an input, or -1
  function int pick(int in_port, int kind);
    if (candidates[in_port][kind].size() == 0) return -1;
    return candidates[in_port][kind][$urandom_range(candidates[in_port][kind].size() - 1)];
  endfunction

  // Build a packet of a kind from a picked descriptor
  function mar_packet packet_of(int in_port, int kind, int descriptor, int cls, int lane,
                                int data_flits, bit prio);
    bit path;
    path = kind_strict(kind) ? kind_path(kind) : $urandom_range(1);
    return make_packet(in_port, kind_mode(kind), kind_strict(kind), path, cls, lane,
                       source_of(descriptor) % MESH_X, source_of(descriptor) / MESH_X,
                       destination_of(descriptor) % MESH_X, destination_of(descriptor) / MESH_X,
                       data_flits, prio);
  endfunction

  // Draw a random packet for an input, shaped like the traffic the interfaces send
  function mar_packet random_packet(int in_port);
    int cls;
    int mode;
    bit strict;
    int kind;
    int descriptor;
    int data_flits;

    for (int attempt = 0; attempt < 50; attempt++) begin
      cls = $urandom_range(1);
      mode = $urandom_range(2);
      strict = (cls == `MAR_CLASS_REQ) || ($urandom_range(1) == 0);
      if (mode == `MAR_MODE_XY) kind = KIND_XY;
      else if (mode == `MAR_MODE_OE) kind = strict ? KIND_OE_STRICT : KIND_OE_LOOSE;
      else kind = strict ? ($urandom_range(1) ? KIND_DP_STRICT1 : KIND_DP_STRICT0) : KIND_DP_LOOSE;
      descriptor = pick(in_port, kind);
      if (descriptor < 0) continue;

      // Read responses and requests carry 0 to 8 data flits, write responses none
      if (cls == `MAR_CLASS_RSP && strict) data_flits = 0;
      else data_flits = $urandom_range(`MAR_PKT_FLITS);

      random_packet = packet_of(in_port, kind, descriptor, cls, $urandom_range(1), data_flits,
                                $urandom_range(1));

      // XY carries both kinds, and its loose packets any path
      if (kind == KIND_XY && !strict) begin
        random_packet.strict = 1'b0;
        random_packet.path = $urandom_range(1);
        random_packet.build(node_x, node_y);
      end
      return random_packet;
    end
    return null;
  endfunction

  function void finish_test(string reason);
    $display("RESULT FAIL %s (%0d errors, %s)", test_name, mar_log::errors, reason);
    $finish;
  endfunction
endclass

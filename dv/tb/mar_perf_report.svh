// Performance windows and reports

class mar_perf_report;
  mar_env env;
  string label;
  int nodes;

  // Count AXI handshakes per tile, from the port monitors
  longint s_reads_issued[64];
  longint s_reads_done[64];
  longint s_read_beats[64];
  longint m_reads_issued[64];
  longint m_reads_done[64];

  // Sum occupancy per tile over the window, sampled every mesh cycle
  longint s_inflight_sum[64];
  longint s_inflight_max[64];
  longint m_inflight_sum[64];
  longint m_inflight_max[64];
  longint rob_reserved_sum[64];
  longint rob_reserved_max[64];
  longint rob_filled_sum[64];
  longint rob_filled_max[64];
  longint rob_estimate_max[64];
  longint samples = 0;
  bit sampling = 0;

  // Count write handshakes and stalls per tile, in tile cycles
  longint s_cycles[64];
  longint s_aw_stall[64];
  longint s_w_stall[64];
  longint s_w_idle[64];
  longint s_w_beats[64];
  longint s_writes_done[64];
  longint s_round_trip_sum[64];
  longint s_writes_inflight_sum[64];
  longint s_aw_time[64][bit [7:0]][$];
  longint s_aw_total[64];
  longint s_b_total[64];
  longint m_cycles[64];
  longint m_w_beats[64];
  longint m_w_stall[64];
  longint m_w_idle[64];
  longint m_aw_count[64];
  longint m_b_count[64];

  // Keep link counts from the start of the window
  longint start_flits[64][5][2];
  longint start_data_flits[64][5][2];
  longint start_in_flits[64][5][2];
  longint start_cycle;
  int window;

  function new(mar_env env, string label);
    this.env = env;
    this.label = label;
    nodes = env.nodes;
  endfunction

  function void line(string text);
    $display("%s: %s", label, text);
  endfunction

  // Watch s_axi and m_axi reads on every tile, and sample occupancy every mesh cycle
  task start_monitors();
    mar_perf::trips_on = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_manager(index);
        watch_memory(index);
      join_none
    end
    fork
      sample_loop();
    join_none
  endtask

  task watch_manager(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    forever begin
      @(posedge port.clk);
      if (port.arvalid && port.arready) begin
        s_reads_issued[tile]++;
        mar_perf::note_read_accepted(tile, port.arid, port.araddr);
      end
      if (port.rvalid && port.rready) begin
        s_read_beats[tile]++;
        if (port.rlast) begin
          s_reads_done[tile]++;
          mar_perf::note_read_last(tile, port.rid);
        end
      end
    end
  endtask

  task watch_memory(int tile);
    virtual mar_axi_if #(.ID_W(14)) port = env.memories[tile].vif;
    forever begin
      @(posedge port.clk);
      if (port.arvalid && port.arready) begin
        m_reads_issued[tile]++;
        mar_perf::note_memory_ar(tile, port.arid);
      end
      if (port.rvalid && port.rready && port.rlast) begin
        m_reads_done[tile]++;
        mar_perf::note_memory_last(tile, port.rid);
      end
    end
  endtask

  // Watch s_axi and m_axi writes on every tile
  task start_write_monitors();
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_manager_writes(index);
        watch_memory_writes(index);
      join_none
    end
  endtask

  task watch_manager_writes(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    longint issued;
    forever begin
      @(posedge port.clk);
      if (port.awvalid === 1'b1 && port.awready === 1'b1) begin
        s_aw_time[tile][port.awid].push_back(mar_probe::mesh_cycle);
        s_aw_total[tile]++;
      end
      if (port.bvalid === 1'b1 && port.bready === 1'b1 && s_aw_time[tile].exists(port.bid) &&
          s_aw_time[tile][port.bid].size() > 0) begin
        issued = s_aw_time[tile][port.bid].pop_front();
        s_b_total[tile]++;
        if (sampling) begin
          s_writes_done[tile]++;
          s_round_trip_sum[tile] += mar_probe::mesh_cycle - issued;
        end
      end
      if (!sampling) continue;
      s_cycles[tile]++;
      s_writes_inflight_sum[tile] += s_aw_total[tile] - s_b_total[tile];
      if (port.awvalid === 1'b1 && port.awready !== 1'b1) s_aw_stall[tile]++;
      if (port.wvalid !== 1'b1) s_w_idle[tile]++;
      else if (port.wready !== 1'b1) s_w_stall[tile]++;
      else s_w_beats[tile]++;
    end
  endtask

  task watch_memory_writes(int tile);
    virtual mar_axi_if #(.ID_W(14)) port = env.memories[tile].vif;
    forever begin
      @(posedge port.clk);
      if (!sampling) continue;
      m_cycles[tile]++;
      if (port.awvalid === 1'b1 && port.awready === 1'b1) m_aw_count[tile]++;
      if (port.bvalid === 1'b1 && port.bready === 1'b1) m_b_count[tile]++;
      if (port.wvalid !== 1'b1) m_w_idle[tile]++;
      else if (port.wready !== 1'b1) m_w_stall[tile]++;
      else m_w_beats[tile]++;
    end
  endtask

  // Take the reservation from the reorder buffer's own slot count. The older estimate from the
  // links and s_axi still counts a slot after it is given back at read-out, while its beats cross
  // to the tile, so its peak can pass 128. It is printed beside the count in the summary only.
  task sample_loop();
    longint value;
    forever begin
      env.mesh_cycles(1);
      if (!sampling) continue;
      samples++;
      for (int tile = 0; tile < nodes; tile++) begin
        value = s_reads_issued[tile] - s_reads_done[tile];
        s_inflight_sum[tile] += value;
        if (value > s_inflight_max[tile]) s_inflight_max[tile] = value;
        value = m_reads_issued[tile] - m_reads_done[tile];
        m_inflight_sum[tile] += value;
        if (value > m_inflight_max[tile]) m_inflight_max[tile] = value;
        value = mar_perf::rob_used[tile];
        rob_reserved_sum[tile] += value;
        if (value > rob_reserved_max[tile]) rob_reserved_max[tile] = value;
        value = mar_perf::read_flits_issued[tile] - (s_read_beats[tile] + 1) / 2;
        if (value > rob_estimate_max[tile]) rob_estimate_max[tile] = value;
        value = mar_probe::out_data_flits[tile][0][1] - (s_read_beats[tile] + 1) / 2;
        rob_filled_sum[tile] += value;
        if (value > rob_filled_max[tile]) rob_filled_max[tile] = value;
      end
    end
  endtask

  // Open a measurement window
  function void open_window();
    mar_perf::clear();
    foreach (start_flits[node, port, class_index]) begin
      start_flits[node][port][class_index] = mar_probe::out_flits[node][port][class_index];
      start_data_flits[node][port][class_index] = mar_probe::out_data_flits[node][port][class_index];
      start_in_flits[node][port][class_index] = mar_probe::in_flits[node][port][class_index];
    end
    for (int tile = 0; tile < 64; tile++) begin
      s_inflight_sum[tile] = 0;
      s_inflight_max[tile] = 0;
      m_inflight_sum[tile] = 0;
      m_inflight_max[tile] = 0;
      rob_reserved_sum[tile] = 0;
      rob_reserved_max[tile] = 0;
      rob_filled_sum[tile] = 0;
      rob_filled_max[tile] = 0;
      rob_estimate_max[tile] = 0;
      s_cycles[tile] = 0;
      s_aw_stall[tile] = 0;
      s_w_stall[tile] = 0;
      s_w_idle[tile] = 0;
      s_w_beats[tile] = 0;
      s_writes_done[tile] = 0;
      s_round_trip_sum[tile] = 0;
      s_writes_inflight_sum[tile] = 0;
      m_cycles[tile] = 0;
      m_w_beats[tile] = 0;
      m_w_stall[tile] = 0;
      m_w_idle[tile] = 0;
      m_aw_count[tile] = 0;
      m_b_count[tile] = 0;
    end
    samples = 0;
    sampling = 1;
    mar_perf::trips_kept = 1;
    start_cycle = mar_probe::mesh_cycle;
  endfunction

  function void close_window();
    sampling = 0;
    mar_perf::trips_kept = 0;
    window = int'(mar_probe::mesh_cycle - start_cycle);
  endfunction

  // Read window figures
  function real read_rate(int tile);
    return real'(mar_probe::out_data_flits[tile][0][1] - start_data_flits[tile][0][1]) / window;
  endfunction

  function real inject_rate(int tile, int class_index);
    return real'(mar_probe::in_flits[tile][0][class_index] - start_in_flits[tile][0][class_index]) / window;
  endfunction

  function real link_load(int tile, int port, int class_index);
    return real'(mar_probe::out_flits[tile][port][class_index] - start_flits[tile][port][class_index]) / window;
  endfunction

  function bit edge_port(int tile, int port);
    int x = tile % env.mesh_x;
    int y = tile / env.mesh_x;
    case (port)
      `MAR_PORT_NORTH: return y == env.mesh_y - 1;
      `MAR_PORT_EAST: return x == env.mesh_x - 1;
      `MAR_PORT_SOUTH: return y == 0;
      default: return x == 0;
    endcase
  endfunction

  // Print per-tile figures as a grid, north row first
  function void grid(string title, real values[64]);
    string row;
    line(title);
    row = "| y\\x |";
    for (int x = 0; x < env.mesh_x; x++) row = {row, $sformatf(" %5d |", x)};
    $display("%s", row);
    for (int y = env.mesh_y - 1; y >= 0; y--) begin
      row = $sformatf("| %3d |", y);
      for (int x = 0; x < env.mesh_x; x++) row = {row, $sformatf(" %5.3f |", values[env.node(x, y)])};
      $display("%s", row);
    end
  endfunction

  function string load_cell(int tile, int port, int class_index);
    real load;
    if (edge_port(tile, port)) return "     - ";
    if (class_index < 0) load = link_load(tile, port, 0) + link_load(tile, port, 1);
    else load = link_load(tile, port, class_index);
    return $sformatf(" %5.3f ", load);
  endfunction

  // Print the load of every mesh link, leaving each node, in flits per cycle
  function void link_table(string title, int class_index);
    real worst = 0;
    string where = "";
    line(title);
    $display("| node | x | y | north | east  | south | west  |");
    for (int tile = 0; tile < nodes; tile++) begin
      $display("| %4d | %0d | %0d |%s|%s|%s|%s|", tile, tile % env.mesh_x, tile / env.mesh_x,
               load_cell(tile, `MAR_PORT_NORTH, class_index), load_cell(tile, `MAR_PORT_EAST, class_index),
               load_cell(tile, `MAR_PORT_SOUTH, class_index), load_cell(tile, `MAR_PORT_WEST, class_index));
      for (int port = 1; port < 5; port++) begin
        real load = class_index < 0 ? link_load(tile, port, 0) + link_load(tile, port, 1) :
            link_load(tile, port, class_index);
        if (!edge_port(tile, port) && load > worst) begin
          worst = load;
          where = $sformatf("(%0d,%0d) port %0d", tile % env.mesh_x, tile / env.mesh_x, port);
        end
      end
    end
    line($sformatf("busiest link %5.3f flits per cycle, leaving %s", worst, where));
  endfunction

  // Print the loose heads that had two admissible outputs, per router and per output taken
  function void choice_table();
    longint choices = 0;
    longint off = 0;
    string row;
    string names[5] = '{"local", "north", "east", "south", "west"};
    line("loose heads with two admissible outputs, per router, and per output taken (two-way heads / of those off their PATH axis)");
    $display("| node | x | y | two-way | off PATH axis | took Y |     north |      east |     south |      west |");
    for (int tile = 0; tile < nodes; tile++) begin
      row = $sformatf("| %4d | %0d | %0d | %7d | %13d | %6d |", tile, tile % env.mesh_x, tile / env.mesh_x,
                      mar_perf::two_way[tile], mar_perf::off_path[tile], mar_perf::took_y[tile]);
      for (int port = 1; port < 5; port++)
        row = {row, $sformatf(" %9s |", $sformatf("%0d/%0d", mar_perf::two_way_out[tile][port],
                                                   mar_perf::off_path_out[tile][port]))};
      $display("%s", row);
      choices += mar_perf::two_way[tile];
      off += mar_perf::off_path[tile];
    end
    line($sformatf("%0d two-way loose heads, %0d (%0.1f%%) left off their PATH axis", choices, off,
                   choices == 0 ? 0.0 : 100.0 * off / choices));
  endfunction

  // Segments of a read's round trip, each between two stamps
  typedef struct {
    string name;
    mar_trip::stamp_e from;
    mar_trip::stamp_e to;
  } segment_t;

  function automatic void segments(bit detail, output segment_t list[$]);
    list.delete();
    if (!detail) begin
      list.push_back('{"request", mar_trip::AR_ACCEPTED, mar_trip::REQUEST_EJECTED});
      list.push_back('{"target", mar_trip::REQUEST_EJECTED, mar_trip::RESPONSE_DONE});
      list.push_back('{"inject wait", mar_trip::RESPONSE_DONE, mar_trip::RESPONSE_INJECTED});
      list.push_back('{"response", mar_trip::RESPONSE_INJECTED, mar_trip::RESPONSE_EJECTED});
      list.push_back('{"release", mar_trip::RESPONSE_EJECTED, mar_trip::R_LAST});
      list.push_back('{"round trip", mar_trip::AR_ACCEPTED, mar_trip::R_LAST});
      list.push_back('{"slot trip", mar_trip::REQUEST_INJECTED, mar_trip::R_LAST});
      return;
    end
    list.push_back('{"to link", mar_trip::AR_ACCEPTED, mar_trip::REQUEST_INJECTED});
    list.push_back('{"req mesh", mar_trip::REQUEST_INJECTED, mar_trip::REQUEST_EJECTED});
    list.push_back('{"entry", mar_trip::REQUEST_EJECTED, mar_trip::TARGET_ACCEPTED});
    list.push_back('{"to memory", mar_trip::TARGET_ACCEPTED, mar_trip::MEMORY_AR});
    list.push_back('{"memory", mar_trip::MEMORY_AR, mar_trip::MEMORY_LAST});
    list.push_back('{"back", mar_trip::MEMORY_LAST, mar_trip::RESPONSE_DONE});
    list.push_back('{"in order", mar_trip::RESPONSE_DONE, mar_trip::RESPONSE_RELEASED});
    list.push_back('{"to router", mar_trip::RESPONSE_RELEASED, mar_trip::RESPONSE_INJECTED});
    list.push_back('{"rsp mesh", mar_trip::RESPONSE_INJECTED, mar_trip::RESPONSE_EJECTED});
    list.push_back('{"release", mar_trip::RESPONSE_EJECTED, mar_trip::R_LAST});
  endfunction

  function automatic real segment_mean(int tile, segment_t segment);
    longint sum = 0;
    int count = mar_perf::finished[tile].size();
    foreach (mar_perf::finished[tile][index])
      sum += mar_perf::finished[tile][index].stamp[segment.to] - mar_perf::finished[tile][index].stamp[segment.from];
    return count == 0 ? 0.0 : real'(sum) / count;
  endfunction

  function automatic longint segment_p95(int tile, segment_t segment);
    longint values[$];
    foreach (mar_perf::finished[tile][index])
      values.push_back(mar_perf::finished[tile][index].stamp[segment.to] - mar_perf::finished[tile][index].stamp[segment.from]);
    if (values.size() == 0) return 0;
    values.sort();
    return values[(values.size() * 95 + 99) / 100 - 1];
  endfunction

  // Print each tile's read round trip split at the mesh and interface stamps, in mesh cycles.
  // A read counts when its last R beat leaves s_axi inside the window.
  function void trip_tables(real rates[64]);
    segment_t main[$];
    segment_t detail[$];
    segment_t shares[$];
    string row;
    int order[$];
    int reads = 0;
    segments(0, main);
    segments(1, detail);
    line("read round trip per tile, mean / 95th percentile in mesh cycles: request (s_axi AR to request head ejected at the target), target (to the last R beat in at the target), inject wait (to the response head on the router input), response (to the response head ejected at the requester), release (to the last R beat on s_axi); the slot trip runs from request injection, when the reorder slots are held");
    row = "| tile | rate  | reads |";
    foreach (main[index]) row = {row, $sformatf(" %11s |", main[index].name)};
    $display("%s", row);
    for (int tile = 0; tile < nodes; tile++) begin
      row = $sformatf("| %4d | %5.3f | %5d |", tile, rates[tile], mar_perf::finished[tile].size());
      foreach (main[index])
        row = {row, $sformatf(" %11s |", $sformatf("%0.0f/%0d", segment_mean(tile, main[index]), segment_p95(tile, main[index])))};
      $display("%s", row);
      reads += mar_perf::finished[tile].size();
    end
    line("the same reads split further, mean in mesh cycles: to link (s_axi AR to request injection), req mesh, entry (waiting for a target read slot), to memory (slot to the memory AR handshake), memory (AR to the last R beat at the memory), back (last R beat through the crossing), in order (waiting to be released after older reads and the lane), to router, rsp mesh, release");
    row = "| tile |";
    foreach (detail[index]) row = {row, $sformatf(" %9s |", detail[index].name)};
    $display("%s", row);
    for (int tile = 0; tile < nodes; tile++) begin
      row = $sformatf("| %4d |", tile);
      foreach (detail[index]) row = {row, $sformatf(" %9.1f |", segment_mean(tile, detail[index]))};
      $display("%s", row);
    end

    // Name the largest share of the slot trip for the slowest tiles
    for (int tile = 0; tile < nodes; tile++) order.push_back(tile);
    order.sort() with (rates[item]);
    shares.push_back(detail[1]);
    for (int index = 1; index < 5; index++) shares.push_back(main[index]);
    for (int rank = 0; rank < 3 && rank < nodes; rank++) begin
      int tile = order[rank];
      real total = segment_mean(tile, main[6]);
      real largest = 0;
      int which = 0;
      foreach (shares[index])
        if (segment_mean(tile, shares[index]) > largest) begin
          largest = segment_mean(tile, shares[index]);
          which = index;
        end
      line($sformatf("tile %0d at %0.3f: round trip %0.0f, slot trip %0.0f cycles, largest share of the slot trip %s %0.0f cycles (%0.0f%%), 128 reorder flits over the slot trip give %0.3f",
                     tile, rates[tile], segment_mean(tile, main[5]), total, shares[which].name, largest,
                     total == 0 ? 0.0 : 100.0 * largest / total, total == 0 ? 0.0 : 128.0 / total));
    end
    line($sformatf("%0d reads timed, %0d split bursts left out, %0d heads or reads without a match", reads,
                   mar_perf::trips_split, mar_perf::trips_unmatched));
    if (reads == 0) mar_log::error("no read was timed through the mesh");
    if (mar_perf::trips_unmatched != 0)
      mar_log::error($sformatf("%0d read heads or reads could not be matched to their AR", mar_perf::trips_unmatched));
  endfunction

  // Print reads in flight and reorder-buffer use against the interface limits
  function void interface_table();
    real worst_inflight = 0;
    real worst_rob = 0;
    real worst_estimate = 0;
    line($sformatf("reads in flight and reorder-buffer flits, mean and peak over %0d cycles", samples));
    $display("| tile | s_axi reads | peak | m_axi reads | peak | ROB reserved | peak | ROB filled | peak |");
    for (int tile = 0; tile < nodes; tile++) begin
      real inflight = real'(s_inflight_sum[tile]) / samples;
      real reserved = real'(rob_reserved_sum[tile]) / samples;
      if (mar_perf::rob_sampled)
        $display("| %4d | %11.1f | %4d | %11.1f | %4d | %12.1f | %4d | %10.1f | %4d |", tile, inflight,
                 s_inflight_max[tile], real'(m_inflight_sum[tile]) / samples, m_inflight_max[tile], reserved,
                 rob_reserved_max[tile], real'(rob_filled_sum[tile]) / samples, rob_filled_max[tile]);
      else
        $display("| %4d | %11.1f | %4d | %11.1f | %4d | %12s | %4s | %10.1f | %4d |", tile, inflight,
                 s_inflight_max[tile], real'(m_inflight_sum[tile]) / samples, m_inflight_max[tile], "n/a", "n/a",
                 real'(rob_filled_sum[tile]) / samples, rob_filled_max[tile]);
      if (s_inflight_max[tile] > worst_inflight) worst_inflight = s_inflight_max[tile];
      if (rob_reserved_max[tile] > worst_rob) worst_rob = rob_reserved_max[tile];
      if (rob_estimate_max[tile] > worst_estimate) worst_estimate = rob_estimate_max[tile];
    end
    if (mar_perf::rob_sampled)
      line($sformatf("peak reads in flight %0.0f of 32, peak ROB reservation %0.0f of 128 slots (%0.0f by the link estimate)",
                     worst_inflight, worst_rob, worst_estimate));
    else
      line($sformatf("peak reads in flight %0.0f of 32, ROB reservation not sampled in a build with the reorder buffer in a library (TB_LIBRARIES=0 samples it), %0.0f of 128 slots by the link estimate",
                     worst_inflight, worst_estimate));
  endfunction

  // Print ejection use and waits of one class per target
  function void ejection_table(int class_index);
    line($sformatf("class %0d ejection link per target: use, wait per flit beyond the three-cycle hop, cycles with a VC out of credit",
                   class_index));
    $display("| tile | flits per cycle | wait per flit | VC full cycles |");
    for (int tile = 0; tile < nodes; tile++) begin
      longint flits = mar_perf::waited_flits[tile][0][class_index];
      $display("| %4d | %15.3f | %13.2f | %14d |", tile, link_load(tile, 0, class_index),
               flits == 0 ? 0.0 : real'(mar_perf::wait_cycles[tile][0][class_index]) / flits,
               mar_perf::eject_full_cycles[tile][class_index]);
    end
  endfunction

  // Print the mean wait per flit on every mesh output of one class
  function void wait_summary(int class_index);
    longint cycles = 0;
    longint flits = 0;
    longint eject_cycles = 0;
    longint eject_flits = 0;
    for (int tile = 0; tile < nodes; tile++) begin
      for (int port = 1; port < 5; port++) begin
        cycles += mar_perf::wait_cycles[tile][port][class_index];
        flits += mar_perf::waited_flits[tile][port][class_index];
      end
      eject_cycles += mar_perf::wait_cycles[tile][0][class_index];
      eject_flits += mar_perf::waited_flits[tile][0][class_index];
    end
    line($sformatf("class %0d wait per flit beyond the three-cycle hop: %0.2f cycles on mesh links, %0.2f on ejection links",
                   class_index, flits == 0 ? 0.0 : real'(cycles) / flits,
                   eject_flits == 0 ? 0.0 : real'(eject_cycles) / eject_flits));
  endfunction

  function real share(longint count, longint cycles);
    return cycles == 0 ? 0.0 : real'(count) / cycles;
  endfunction

  // Print the write path per tile: the s_axi port, why the request side holds AW, W and
  // packets, the write round trip, and the target's m_axi port
  function void write_path_table();
    longint total[mar_perf::WRITE_COUNTS];
    longint port_cycles = 0;
    longint port_aw_stall = 0;
    longint port_w_stall = 0;
    longint port_w_idle = 0;
    longint trips = 0;
    longint trip_sum = 0;
    line("s_axi writes per tile: AW stalled, W beats, W stalled and W idle as shares of tile cycles, writes in flight from AW to B, round trip from AW to B in mesh cycles");
    $display("| tile | AW stalled | W beats | W stalled | W idle | in flight | round trip |");
    for (int tile = 0; tile < nodes; tile++) begin
      $display("| %4d | %10.3f | %7.3f | %9.3f | %6.3f | %9.1f | %10.1f |", tile, share(s_aw_stall[tile], s_cycles[tile]),
               share(s_w_beats[tile], s_cycles[tile]), share(s_w_stall[tile], s_cycles[tile]),
               share(s_w_idle[tile], s_cycles[tile]), share(s_writes_inflight_sum[tile], s_cycles[tile]),
               share(s_round_trip_sum[tile], s_writes_done[tile]));
      port_cycles += s_cycles[tile];
      port_aw_stall += s_aw_stall[tile];
      port_w_stall += s_w_stall[tile];
      port_w_idle += s_w_idle[tile];
      trips += s_writes_done[tile];
      trip_sum += s_round_trip_sum[tile];
    end
    line("request side per tile, shares of mesh cycles: staged AW waiting (table full, same ID to another tile, no free group, split busy with the previous burst), W waiting at the crossing (no piece, packing buffer full, packet records full), complete packet waiting (link busy with a packet, regulator, link register held), gaps inside a packet (buffer empty), local link refusing a request flit (no credit, response class chosen), write table entries in use");
    $display("| tile | AW wait | full | same ID | no group | split | W wait | no piece | buffer | records | pkt wait | busy | regulator | held | gap | empty | no credit | response | table |");
    for (int tile = 0; tile < nodes; tile++) begin
      longint counts[mar_perf::WRITE_COUNTS];
      foreach (counts[index]) begin
        counts[index] = mar_perf::write_count[tile][index];
        total[index] += counts[index];
      end
      $display("| %4d | %7.3f | %4.3f | %7.3f | %8.3f | %5.3f | %6.3f | %8.3f | %6.3f | %7.3f | %8.3f | %4.3f | %9.3f | %4.3f | %3.3f | %5.3f | %9.3f | %8.3f | %5.1f |",
               tile, share(counts[mar_perf::AW_WAIT], window), share(counts[mar_perf::AW_TABLE_FULL], window),
               share(counts[mar_perf::AW_SAME_ID], window), share(counts[mar_perf::AW_NO_GROUP], window),
               share(counts[mar_perf::AW_SPLIT_BUSY], window), share(counts[mar_perf::W_WAIT], window),
               share(counts[mar_perf::W_NO_PIECE], window), share(counts[mar_perf::W_BUFFER_FULL], window),
               share(counts[mar_perf::W_RECORDS_FULL], window), share(counts[mar_perf::PKT_WAIT], window),
               share(counts[mar_perf::PKT_LINK_BUSY], window), share(counts[mar_perf::PKT_REGULATOR], window),
               share(counts[mar_perf::PKT_LINK_HELD], window), share(counts[mar_perf::DATA_GAP], window),
               share(counts[mar_perf::DATA_EMPTY], window), share(counts[mar_perf::PORT_NO_CREDIT], window),
               share(counts[mar_perf::PORT_RESPONSE], window), share(counts[mar_perf::TABLE_SUM], window));
    end
    line("target m_axi writes per tile: AW and B per cycle, W beats, W stalled and W idle as shares of tile cycles");
    $display("| tile | AW | B | W beats | W stalled | W idle |");
    for (int tile = 0; tile < nodes; tile++)
      $display("| %4d | %5.3f | %5.3f | %7.3f | %9.3f | %6.3f |", tile, share(m_aw_count[tile], m_cycles[tile]),
               share(m_b_count[tile], m_cycles[tile]), share(m_w_beats[tile], m_cycles[tile]),
               share(m_w_stall[tile], m_cycles[tile]), share(m_w_idle[tile], m_cycles[tile]));
    line($sformatf("write path, all tiles: s_axi AW stalled %0.3f, W stalled %0.3f, W idle %0.3f of tile cycles, round trip %0.1f mesh cycles",
                   share(port_aw_stall, port_cycles), share(port_w_stall, port_cycles), share(port_w_idle, port_cycles),
                   share(trip_sum, trips)));
    line($sformatf("write path, all tiles, shares of mesh cycles: AW waiting %0.3f (table full %0.3f, same ID %0.3f, no group %0.3f, split busy %0.3f), W waiting %0.3f (no piece %0.3f, buffer full %0.3f, records full %0.3f)",
                   share(total[mar_perf::AW_WAIT], window * nodes), share(total[mar_perf::AW_TABLE_FULL], window * nodes),
                   share(total[mar_perf::AW_SAME_ID], window * nodes), share(total[mar_perf::AW_NO_GROUP], window * nodes),
                   share(total[mar_perf::AW_SPLIT_BUSY], window * nodes), share(total[mar_perf::W_WAIT], window * nodes),
                   share(total[mar_perf::W_NO_PIECE], window * nodes), share(total[mar_perf::W_BUFFER_FULL], window * nodes),
                   share(total[mar_perf::W_RECORDS_FULL], window * nodes)));
    line($sformatf("write path, all tiles, shares of mesh cycles: packet waiting %0.3f (link busy %0.3f, regulator %0.3f, link register held %0.3f), gaps in a packet %0.3f (buffer empty %0.3f), request flit refused %0.3f (no credit) and %0.3f (response class), write table %0.1f of 32 entries",
                   share(total[mar_perf::PKT_WAIT], window * nodes), share(total[mar_perf::PKT_LINK_BUSY], window * nodes),
                   share(total[mar_perf::PKT_REGULATOR], window * nodes), share(total[mar_perf::PKT_LINK_HELD], window * nodes),
                   share(total[mar_perf::DATA_GAP], window * nodes), share(total[mar_perf::DATA_EMPTY], window * nodes),
                   share(total[mar_perf::PORT_NO_CREDIT], window * nodes), share(total[mar_perf::PORT_RESPONSE], window * nodes),
                   share(total[mar_perf::TABLE_SUM], window * nodes)));
    alloc_lines();
  endfunction

  // Print the switch allocator's missed matches and the cost of pinning a group to one lane
  function void alloc_lines();
    longint total[mar_perf::ALLOC_COUNTS];
    if (!mar_perf::alloc_sampled) begin
      line("switch allocation and lane pinning not sampled in a build with the router in a library (TB_LIBRARIES=0 samples them)");
      return;
    end
    for (int tile = 0; tile < nodes; tile++)
      foreach (total[index]) total[index] += mar_perf::alloc_count[tile][index];
    line($sformatf("switch allocation, all routers: an input had a VC with a flit, a credit and its VC in %0.3f of input cycles, and sent nothing although that VC's output was idle in %0.3f of input cycles (%0.3f of those ready)",
                   share(total[mar_perf::INPUT_READY], window * nodes * 5), share(total[mar_perf::INPUT_MISSED], window * nodes * 5),
                   share(total[mar_perf::INPUT_MISSED], total[mar_perf::INPUT_READY])));
    line($sformatf("lane pinning, all routers: strict request heads waiting for a VC %0.3f per router cycle, of which waiting for their own lane while the other request VC at that output was free %0.3f per router cycle (%0.3f of the waits)",
                   share(total[mar_perf::STRICT_WAIT], window * nodes), share(total[mar_perf::STRICT_OTHER_FREE], window * nodes),
                   share(total[mar_perf::STRICT_OTHER_FREE], total[mar_perf::STRICT_WAIT])));
  endfunction

  // Print how long write packets stay in the network, by hop count
  function void tail_table();
    int count[11];
    longint tail_sum[11];
    longint packet_sum[11];
    int sorted[$];
    int total = mar_perf::tail_cycles.size();
    line("write packets, tail injection to tail ejection and head injection to tail ejection, both cycles counted");
    $display("| hops | packets | tail cycles | packet cycles | zero load 3h+4 |");
    foreach (mar_perf::tail_cycles[index]) begin
      int hops = mar_perf::packet_hops[index];
      if (hops > 10) continue;
      count[hops]++;
      tail_sum[hops] += mar_perf::tail_cycles[index];
      packet_sum[hops] += mar_perf::packet_cycles[index];
    end
    for (int hops = 0; hops <= 10; hops++)
      if (count[hops] > 0)
        $display("| %4d | %7d | %11.1f | %13.1f | %14d |", hops, count[hops], real'(tail_sum[hops]) / count[hops],
                 real'(packet_sum[hops]) / count[hops], 3 * hops + 4);
    if (total == 0) begin
      mar_log::error("no write packet was timed through the network");
      return;
    end
    sorted = mar_perf::tail_cycles;
    sorted.sort();
    line($sformatf("%0d write packets: tail in the network median %0d, 90th percentile %0d, longest %0d cycles", total,
                   sorted[total / 2], sorted[total * 9 / 10], sorted[total - 1]));
  endfunction

endclass

// AXI rule tests

class mar_axi_rule_tests;
  mar_tests tests;
  mar_env env;
  int nodes;

  function new(mar_tests tests);
    this.tests = tests;
    env = tests.env;
    nodes = tests.nodes;
  endfunction

  // Handshakes seen at the m_axi ports, in mesh cycles
  localparam int EVENT_AW = 0;
  localparam int EVENT_AR = 1;
  localparam int EVENT_B = 2;
  localparam int EVENT_RLAST = 3;

  typedef struct {
    int tile;
    int kind;
    bit [13:0] id;
    bit lock;
    bit [7:0] len;
    longint cycle;
  } memory_event_t;

  memory_event_t memory_events[$];
  bit watching = 0;

  // Pairs of same_id_two_targets, and locked pieces of exclusive_shapes
  int reached;
  int pairs;
  int locked_pieces;

  function void note(int tile, int kind, bit [13:0] id, bit lock, bit [7:0] len);
    memory_event_t entry;
    entry.tile = tile;
    entry.kind = kind;
    entry.id = id;
    entry.lock = lock;
    entry.len = len;
    entry.cycle = mar_probe::mesh_cycle;
    memory_events.push_back(entry);
  endfunction

  task watch_memory(int tile);
    virtual mar_axi_if #(.ID_W(14)) port = env.memories[tile].vif;
    while (watching) begin
      @(posedge port.clk);
      if (port.awvalid === 1'b1 && port.awready === 1'b1) note(tile, EVENT_AW, port.awid, port.awlock, port.awlen);
      if (port.arvalid === 1'b1 && port.arready === 1'b1) note(tile, EVENT_AR, port.arid, port.arlock, port.arlen);
      if (port.bvalid === 1'b1 && port.bready === 1'b1) note(tile, EVENT_B, port.bid, 1'b0, 8'd0);
      if (port.rvalid === 1'b1 && port.rready === 1'b1 && port.rlast === 1'b1)
        note(tile, EVENT_RLAST, port.rid, 1'b0, 8'd0);
    end
  endtask

  task start_watch();
    memory_events.delete();
    watching = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_memory(index);
      join_none
    end
  endtask

  // Find the first or last handshake of one kind and ID at one memory, or -1
  function longint event_cycle(int tile, int kind, bit [13:0] id, bit last);
    longint found = -1;
    foreach (memory_events[index]) begin
      memory_event_t entry = memory_events[index];
      if (entry.tile != tile || entry.kind != kind || entry.id != id) continue;
      if (found < 0 || last) found = entry.cycle;
    end
    return found;
  endfunction

  // Send one burst of an ID toward each of two tiles, the first of them far and slow or near,
  // and judge the stall and the response order from both memories and the requester
  task same_id_pair(int requester, bit write, bit [7:0] id, int first_dest, int second_dest,
                    bit [39:0] first_addr, bit [39:0] second_addr);
    string kind = write ? "write" : "read";
    bit [13:0] wide_id = {6'(requester), id};
    int request = write ? EVENT_AW : EVENT_AR;
    int response = write ? EVENT_B : EVENT_RLAST;
    longint first_answered;
    longint second_taken;
    mar_axi_txn first = tests.make(write, id, first_addr, 31, 4);
    mar_axi_txn second = tests.make(write, id, second_addr, 3, 4);

    env.managers[requester].submit(first);
    env.managers[requester].submit(second);
    tests.wait_done(first);
    tests.wait_done(second);
    env.mesh_cycles(20);
    pairs++;

    // Find the last response of the first burst at its memory and the second request at its own
    first_answered = event_cycle(first_dest, response, wide_id, 1);
    second_taken = event_cycle(second_dest, request, wide_id, 0);
    env.progress($sformatf("ID 0x%0h %s to tile %0d then tile %0d: second accepted on s_axi at cycle %0d, first answered by its memory at %0d, second taken by its memory at %0d",
                           id, kind, first_dest, second_dest, second.issue_cycle, first_answered, second_taken));
    if (first_answered < 0 || second_taken < 0) begin
      mar_log::error($sformatf("ID 0x%0h %s: a memory handshake of the pair was not seen", id, kind));
      return;
    end

    // Hold the second request until the first group has nothing in flight
    if (second_taken <= first_answered)
      mar_log::error($sformatf("ID 0x%0h %s: tile %0d memory took the second burst at cycle %0d, before tile %0d memory answered the first at %0d",
                               id, kind, second_dest, second_taken, first_dest, first_answered));

    // Return the two responses in issue order
    if (!(first.done && second.done && first.done_time < second.done_time))
      mar_log::error($sformatf("ID 0x%0h %s: the second burst finished on s_axi before the first", id, kind));
    if (write && first.expected_resp == second.expected_resp)
      mar_log::error($sformatf("ID 0x%0h write: both Bs expected %0d, so their order is not visible", id,
                               first.expected_resp));

    // Count the pair only if the second burst was accepted while the first was in flight
    if (second.issued && second.issue_cycle < first_answered) reached++;
  endtask

  // Same-ID stall between two mapped tiles, seen at both memories and at s_axi
  task same_id_two_targets();
    int requester = 0;
    int far = nodes - 1;
    int near = 1;
    reached = 0;
    pairs = 0;
    env.memories[far].latency = 600;
    start_watch();
    for (int round = 0; round < 4; round++) begin
      bit far_first = round < 2;
      int first_dest = far_first ? far : near;
      int second_dest = far_first ? near : far;
      bit [7:0] id = 8'(8'h50 + round);
      bit [39:0] first_addr = mar_ref_model::tile_address(first_dest, 40'h14_0000 + 40'(round) * 40'h1000);
      bit [39:0] second_addr = mar_ref_model::tile_address(second_dest, 40'h15_0000 + 40'(round) * 40'h1000);

      // Fail the second piece of the first burst in even rounds and the second burst in odd rounds
      if (round % 2 == 0) tests.add_error_range(first_dest, first_addr + 40'h100, first_addr + 40'h1FF);
      else tests.add_error_range(second_dest, second_addr, second_addr + 40'hFF);

      env.progress($sformatf("round %0d: ID 0x%0h writes tile %0d (memory latency %0d) and then tile %0d, then reads both back",
                             round, id, first_dest, env.memories[first_dest].latency, second_dest));
      same_id_pair(requester, 1, id, first_dest, second_dest, first_addr, second_addr);
      same_id_pair(requester, 0, id, first_dest, second_dest, first_addr, second_addr);
    end
    watching = 0;
    env.memories[far].latency = 40;
    env.progress($sformatf("%0d of %0d pairs had the second burst accepted while the first was in flight", reached,
                           pairs));
    if (reached != pairs)
      mar_log::error($sformatf("the second burst was accepted while the first was in flight in only %0d of %0d pairs, so the case was not reached",
                               reached, pairs));
  endtask

  // Run one exclusive pair, and check the codes and the pieces at the memory
  task exclusive_pair(int requester, int dest, bit [7:0] id, bit [39:0] addr, int len, int size,
                      bit [1:0] expected);
    bit [13:0] wide_id = {6'(requester), id};
    int seen_before = memory_events.size();
    int pieces = 0;
    mar_axi_txn read_txn = tests.make(0, id, addr, len, size);
    mar_axi_txn write_txn = tests.make(1, id, addr, len, size);
    read_txn.lock = 1;
    write_txn.lock = 1;
    tests.transfer(requester, read_txn);
    tests.transfer(requester, write_txn);
    foreach (read_txn.rresp[beat])
      if (read_txn.rresp[beat] != expected) begin
        mar_log::error($sformatf("%s: beat %0d RRESP %0d, expected %0d", read_txn.describe(), beat,
                                 read_txn.rresp[beat], expected));
        break;
      end
    if (write_txn.bresp != expected)
      mar_log::error($sformatf("%s: BRESP %0d, expected %0d", write_txn.describe(), write_txn.bresp, expected));

    // Expect each exclusive burst as one locked piece with the master's length
    for (int index = seen_before; index < memory_events.size(); index++) begin
      memory_event_t entry = memory_events[index];
      if (entry.id != wide_id || !(entry.kind inside {EVENT_AW, EVENT_AR}) || !entry.lock) continue;
      pieces++;
      if (entry.tile != dest || entry.len != 8'(len))
        mar_log::error($sformatf("exclusive %s of tile %0d at 0x%010h len %0d: locked piece at tile %0d with len %0d",
                                 entry.kind == EVENT_AW ? "write" : "read", requester, addr, len, entry.tile,
                                 entry.len));
    end
    if (dest >= 0 && pieces != 2)
      mar_log::error($sformatf("exclusive pair of tile %0d at 0x%010h len %0d size %0d: %0d locked pieces at the memory, expected 2",
                               requester, addr, len, size, pieces));
    locked_pieces += pieces;
  endtask

  // Exclusive pairs of every size and length up to 128 bytes, narrow ones included
  task exclusive_shapes();
    int far = nodes - 1;
    int centre = env.node(env.mesh_x / 2, env.mesh_y / 2);
    int streams[4][2] = '{'{0, 0}, '{0, far}, '{centre, centre}, '{centre, far}};
    int shapes = 0;
    bit [39:0] error_addr = mar_ref_model::tile_address(far, 40'h16_F000);
    locked_pieces = 0;
    start_watch();

    // Keep split reads of another ID on tile 0's R channel, so exclusive beats interleave with OKAY ones
    tests.feeding = 1;
    tests.start_feed(0, 0, mar_ref_model::tile_address(far, 40'h17_0000), 8'h6F, 1, 31, 1);

    env.progress("exclusive pairs of 1 to 16 beats and 1 to 16 bytes per beat, up to 128 bytes, from two tiles to their own and the far tile");
    fork
      begin
        for (int stream = 0; stream < 4; stream++) begin
          automatic int index = stream;
          fork
            begin
              int requester = streams[index][0];
              int dest = streams[index][1];
              bit [7:0] id = 8'(8'h60 + 2 * index);
              int shape = 0;
              for (int size = 0; size <= 4; size++)
                for (int beats = 1; beats <= 16; beats *= 2) begin
                  int total = beats << size;
                  bit [39:0] addr;
                  if (total > 128) continue;
                  addr = mar_ref_model::tile_address(dest, 40'h16_0000 + 40'(index) * 40'h2000 + 40'(shape) * 40'h100 +
                                                     40'((shape % (256 / total)) * total));
                  exclusive_pair(requester, dest, id, addr, beats - 1, size, `MAR_RESP_EXOKAY);
                  shape++;
                  shapes++;
                end
            end
          join_none
        end
        wait fork;
      end
    join
    tests.feeding = 0;

    // Exclusive pairs that meet a failing window and an unmapped address
    tests.add_error_range(far, error_addr, error_addr + 40'hFF);
    env.progress("an exclusive pair on a failing window, then one on an unmapped address");
    exclusive_pair(0, far, 8'h68, error_addr + 40'h40, 1, 4, `MAR_RESP_SLVERR);
    exclusive_pair(0, -1, 8'h68, 40'h20_0000_0040, 1, 4, `MAR_RESP_DECERR);
    watching = 0;

    env.progress($sformatf("%0d exclusive pairs answered, %0d locked pieces taken by the memories", shapes + 2,
                           locked_pieces));
    if (locked_pieces != 2 * (shapes + 1))
      mar_log::error($sformatf("%0d locked pieces reached the memories, expected %0d, so the exclusive case was not reached",
                               locked_pieces, 2 * (shapes + 1)));
  endtask

  // Write and read back WRAP bursts at every start beat, and INCR bursts that cross a window
  task split_boundary_sweep();
    int far = nodes - 1;
    mar_axi_txn writes[$];
    mar_axi_txn reads[$];
    mar_axi_txn unmapped[$];
    mar_axi_txn txn;
    int wraps_split = 0;
    int planned_split = 0;
    int pieces = 0;
    int write_pieces_before = env.memories[far].write_bursts;
    int read_pieces_before = env.memories[far].read_bursts;
    int slot = 0;
    bit idle;

    // WRAP at each beat of its wrap region, for every size and length
    for (int size = 0; size <= 4; size++)
      for (int beats = 2; beats <= 16; beats *= 2) begin
        int total = beats << size;
        for (int start = 0; start < beats; start++) begin
          bit [39:0] region = 40'h18_0000 + 40'(slot) * 40'h100 + 40'((slot % (256 / total)) * total);
          txn = tests.make(1, 8'(slot % 4), mar_ref_model::tile_address(far, region + 40'(start << size)), beats - 1,
                           size, `MAR_BURST_WRAP, slot % 2 ? 100 : 50);
          writes.push_back(txn);
          if (start != 0) planned_split++;
          slot++;
        end
      end

    // INCR from 1 to 16 bytes below a window boundary, long enough to cross it
    for (int size = 0; size <= 4; size++)
      for (int below = 1; below <= 16; below++) begin
        int bytes = 1 << size;
        bit [39:0] start = 40'h18_0000 + 40'(slot) * 40'h100 + 40'h100 - 40'(below);
        int len = (below + bytes - 1) / bytes;
        txn = tests.make(1, 8'(slot % 4), mar_ref_model::tile_address(far, start), len, size, `MAR_BURST_INCR, 100);
        writes.push_back(txn);
        slot++;
      end

    env.progress($sformatf("%0d WRAP and INCR writes to tile %0d, %0d WRAP bursts off their boundary", writes.size(),
                           far, planned_split));
    foreach (writes[index]) begin
      env.managers[0].submit(writes[index]);
      pieces += writes[index].packets();
    end
    env.wait_idle(tests.idle_limit, idle);

    env.progress("read every burst back with the same shape");
    foreach (writes[index]) begin
      txn = tests.make(0, writes[index].id, writes[index].addr, writes[index].len, writes[index].size,
                       writes[index].burst);
      reads.push_back(txn);
      env.managers[0].submit(txn);
    end
    env.wait_idle(tests.idle_limit, idle);

    // Decode errors of WRAP bursts off their boundary, which split like mapped ones
    env.progress("WRAP reads and writes at an unmapped address, at every start beat");
    for (int beats = 4; beats <= 16; beats *= 4)
      for (int start = 1; start < beats; start++)
        for (int write = 0; write < 2; write++) begin
          txn = tests.make(write, 8'h4, 40'h20_0000_0000 + 40'(beats * 256) + 40'(start * 16), beats - 1, 4,
                           `MAR_BURST_WRAP);
          unmapped.push_back(txn);
          env.managers[0].submit(txn);
        end
    env.wait_idle(tests.idle_limit, idle);

    // Count the WRAP bursts that came back whole after a split
    foreach (reads[index]) begin
      txn = reads[index];
      if (txn.burst != `MAR_BURST_WRAP || txn.packets() != 2) continue;
      if (txn.done && txn.rresp.size() == txn.beats() && txn.rresp[0] == `MAR_RESP_OKAY) wraps_split++;
    end

    // Expect DECERR on every beat and B of the unmapped bursts
    foreach (unmapped[index]) begin
      txn = unmapped[index];
      if (!txn.done || (txn.write ? txn.bresp != `MAR_RESP_DECERR
                                  : txn.rresp.size() != txn.beats() || txn.rresp[0] != `MAR_RESP_DECERR))
        mar_log::error($sformatf("%s: not answered with DECERR", txn.describe()));
    end
    env.progress($sformatf("%0d write pieces and %0d read pieces at tile %0d for %0d packets each way, %0d split WRAP reads returned whole",
                           env.memories[far].write_bursts - write_pieces_before,
                           env.memories[far].read_bursts - read_pieces_before, far, pieces, wraps_split));
    if (env.memories[far].write_bursts - write_pieces_before != pieces ||
        env.memories[far].read_bursts - read_pieces_before != pieces)
      mar_log::error($sformatf("tile %0d memory took %0d write and %0d read pieces, expected %0d each", far,
                               env.memories[far].write_bursts - write_pieces_before,
                               env.memories[far].read_bursts - read_pieces_before, pieces));
    if (wraps_split != planned_split)
      mar_log::error($sformatf("%0d of %0d WRAP reads off their boundary returned whole with OKAY, so the split case was not reached",
                               wraps_split, planned_split));
  endtask

  // Hold RREADY low behind reads of n beats, and bound the reads injected by the tables and
  // the finished reads that the R crossing can hold
  task crossing_read_bursts();
    int requester = 0;
    int far = nodes - 1;
    int offered = 56;
    mar_axi_manager manager = env.managers[requester];
    bit idle;
    manager.max_reads = 64;
    for (int beats = 2; beats <= 8; beats *= 2) begin
      longint accepted_before = manager.ar_handshakes;
      longint accepted;
      int injected = 0;
      int most = `MAR_OUTSTANDING + 1 + 8 / beats;
      bit held;

      env.progress($sformatf("offer %0d reads of %0d beats over two IDs with RREADY low", offered, beats));
      manager.rready_percent = 0;
      mar_probe::clear_head_log();
      mar_probe::head_log_on = 1;
      for (int index = 0; index < offered; index++) begin
        int dest = index % 2 ? 1 : far;
        bit [39:0] addr = mar_ref_model::tile_address(dest, 40'h1A_0000 + 40'(beats) * 40'h1000 + 40'(index) * 40'h80);
        manager.submit(tests.make(0, 8'(8'h70 + index % 2), addr, beats - 1, 4));
      end
      tests.settle_handshakes(requester, 0, accepted);
      accepted -= accepted_before;
      mar_probe::head_log_on = 0;
      held = manager.vif.rvalid === 1'b1 && manager.vif.rready === 1'b0;

      // Count the read requests injected while nothing was taken on R
      foreach (mar_probe::injected_heads[requester][index])
        if (mar_probe::injected_heads[requester][index].kind == `MAR_PKT_RD_REQ) injected++;
      env.progress($sformatf("reads of %0d beats: %0d accepted on s_axi, %0d injected, at most %0d allowed (%0d in the table and %0d finished in the crossing)",
                             beats, accepted, injected, most, `MAR_OUTSTANDING, 1 + 8 / beats));
      if (injected > most)
        mar_log::error($sformatf("%0d reads of %0d beats injected with RREADY low, at most %0d allowed", injected, beats,
                                 most));
      if (injected < `MAR_OUTSTANDING)
        mar_log::error($sformatf("only %0d reads of %0d beats injected with RREADY low, the table holds %0d", injected,
                                 beats, `MAR_OUTSTANDING));
      if (!held || accepted <= injected)
        mar_log::error($sformatf("reads of %0d beats: RVALID %0b held %0b, %0d accepted and %0d injected, so the limit was not reached",
                                 beats, manager.vif.rvalid, held, accepted, injected));

      manager.rready_percent = 100;
      env.wait_idle(tests.idle_limit, idle);
    end
  endtask

  // Reset window of a mesh reset alone, as the port watchers see it
  bit window_watch_on = 0;
  bit window_reset_on = 0;
  time window_asserted;
  time mesh_period;
  int window_offers;
  int window_taken;

  // Watch one tile's ports through a mesh reset alone, sampling each tile cycle in its middle.
  // After the window of four mesh and four tile cycles from the assertion, and while the mesh
  // domain is in reset, s_axi must take no AW, W or AR and hold AWREADY, ARREADY and WREADY low,
  // and m_axi must present no new AW or AR. Owed W beats are dropped only once the port reopens.
  task watch_reset_window(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    virtual mar_axi_if #(.ID_W(14)) memory = env.memories[tile].vif;
    time previous = 0;
    time period = 0;
    time window_end;
    time edge_time;
    bit aw_held = 0;
    bit ar_held = 0;
    bit closed;
    while (window_watch_on) begin
      @(negedge port.clk);
      if (previous != 0) period = $time - previous;
      previous = $time;
      window_end = window_asserted + 4 * mesh_period + 4 * period;
      edge_time = $time + period / 2;
      closed = period != 0 && window_reset_on && env.resets.mesh_domain_rst_n !== 1'b1;

      // Count what the port was offered after the window, and took in it
      if (closed && edge_time > window_end && (port.awvalid === 1'b1 || port.arvalid === 1'b1 || port.wvalid === 1'b1))
        window_offers++;
      if (closed && edge_time <= window_end &&
          ((port.awvalid && port.awready) || (port.arvalid && port.arready) || (port.wvalid && port.wready)))
        window_taken++;

      // Check the ports once the window has passed
      if (closed && edge_time > window_end) begin
        if (port.awvalid === 1'b1 && port.awready === 1'b1)
          mar_log::error($sformatf("tile %0d s_axi took an AW %0d ps after the mesh reset was asserted, window %0d ps",
                                   tile, edge_time - window_asserted, window_end - window_asserted));
        if (port.arvalid === 1'b1 && port.arready === 1'b1)
          mar_log::error($sformatf("tile %0d s_axi took an AR %0d ps after the mesh reset was asserted, window %0d ps",
                                   tile, edge_time - window_asserted, window_end - window_asserted));
        if (port.wvalid === 1'b1 && port.wready === 1'b1)
          mar_log::error($sformatf("tile %0d s_axi took a W beat %0d ps after the mesh reset was asserted, window %0d ps",
                                   tile, edge_time - window_asserted, window_end - window_asserted));
      end
      if (closed && $time - period / 2 > window_end) begin
        if (port.awready !== 1'b0 || port.arready !== 1'b0 || port.wready !== 1'b0)
          mar_log::error($sformatf("tile %0d s_axi AWREADY %b ARREADY %b WREADY %b %0d ps after the mesh reset was asserted, window %0d ps",
                                   tile, port.awready, port.arready, port.wready, $time - period / 2 - window_asserted,
                                   window_end - window_asserted));
        if (memory.awvalid === 1'b1 && !aw_held)
          mar_log::error($sformatf("tile %0d m_axi presented a new AW %0d ps after the mesh reset was asserted, window %0d ps",
                                   tile, $time - period / 2 - window_asserted, window_end - window_asserted));
        if (memory.arvalid === 1'b1 && !ar_held)
          mar_log::error($sformatf("tile %0d m_axi presented a new AR %0d ps after the mesh reset was asserted, window %0d ps",
                                   tile, $time - period / 2 - window_asserted, window_end - window_asserted));
      end
      aw_held = memory.awvalid === 1'b1 && memory.awready !== 1'b1;
      ar_held = memory.arvalid === 1'b1 && memory.arready !== 1'b1;
    end
  endtask

  // Check PREADY of every APB port low in every mesh cycle in which the mesh domain is in reset
  int ready_in_reset = 0;
  int apb_reset_cycles = 0;

  task watch_pready();
    while (window_watch_on) begin
      @(negedge env.resets.mesh_clk);
      if (env.resets.mesh_domain_rst_n === 1'b1) continue;
      apb_reset_cycles++;
      for (int tile = 0; tile < nodes; tile++)
        if (env.apbs[tile].vif.pready !== 1'b0) begin
          ready_in_reset++;
          if (ready_in_reset <= 4)
            mar_log::error($sformatf("tile %0d PREADY %b in mesh cycle %0d with the mesh domain in reset", tile,
                                     env.apbs[tile].vif.pready, mar_probe::mesh_cycle));
        end
    end
  endtask

  // Reset the mesh alone three times under traffic with W beats offered ahead of their AW, and
  // watch the ports through each reset
  task mesh_reset_window_ports();
    time start_time;
    bit idle;
    @(posedge env.resets.mesh_clk);
    start_time = $time;
    @(posedge env.resets.mesh_clk);
    mesh_period = $time - start_time;
    foreach (env.managers[tile]) env.managers[tile].early_w_percent = 50;
    window_watch_on = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_reset_window(index);
      join_none
    end
    fork
      watch_pready();
    join_none

    for (int round = 0; round < 3; round++) begin
      tests.random_traffic(`MAR_MODE_DP, 16, 20);
      env.mesh_cycles(150 + 7 * round);
      tests.require_open(tests.open_anywhere(), $sformatf("mesh reset %0d", round + 1));
      window_offers = 0;
      window_taken = 0;
      window_asserted = $time;
      window_reset_on = 1;
      env.reset_mesh(40);
      while (env.resets.mesh_domain_rst_n !== 1'b1) env.mesh_cycles(1);
      window_reset_on = 0;
      env.progress($sformatf("mesh reset %0d: %0d port cycles offered a transfer after the window, %0d transfers taken in the window",
                             round + 1, window_offers, window_taken));
      if (window_offers == 0)
        mar_log::error($sformatf("mesh reset %0d: no s_axi port offered a transfer after the window, so the case was not reached",
                                 round + 1));
      env.wait_idle(tests.idle_limit, idle);
    end
    window_watch_on = 0;
    env.mesh_cycles(2);
    env.progress($sformatf("%0d mesh cycles in reset watched on every APB port, PREADY high in %0d", apb_reset_cycles,
                           ready_in_reset));
    if (apb_reset_cycles == 0) mar_log::error("no mesh cycle in reset was watched");
    foreach (env.managers[tile]) env.managers[tile].early_w_percent = 25;
  endtask

  // Watch one tile's ports through its own reset, sampling each tile cycle in its middle. From
  // the second cycle of the tile domain's synchronized reset to its end, s_axi must hold AWREADY,
  // ARREADY, WREADY, RVALID and BVALID low, and m_axi must present no AW, W or AR. The first
  // cycle is excused, because a side's outputs clear one edge after it samples its reset.
  int tile_reset_cycles_watched;

  task watch_tile_reset(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    virtual mar_axi_if #(.ID_W(14)) memory = env.memories[tile].vif;
    int cycles_in_reset = 0;
    while (window_watch_on) begin
      @(negedge port.clk);
      cycles_in_reset = port.domain_rst_n === 1'b0 ? cycles_in_reset + 1 : 0;
      if (cycles_in_reset < 2) continue;
      tile_reset_cycles_watched++;
      if (port.awready !== 1'b0 || port.arready !== 1'b0 || port.wready !== 1'b0 || port.rvalid !== 1'b0 ||
          port.bvalid !== 1'b0)
        mar_log::error($sformatf("tile %0d s_axi AWREADY %b ARREADY %b WREADY %b RVALID %b BVALID %b in cycle %0d of its tile domain reset",
                                 tile, port.awready, port.arready, port.wready, port.rvalid, port.bvalid,
                                 cycles_in_reset));
      if (memory.awvalid !== 1'b0 || memory.wvalid !== 1'b0 || memory.arvalid !== 1'b0)
        mar_log::error($sformatf("tile %0d m_axi AWVALID %b WVALID %b ARVALID %b in cycle %0d of its tile domain reset",
                                 tile, memory.awvalid, memory.wvalid, memory.arvalid, cycles_in_reset));
    end
  endtask

  // Reset one tile alone in mid traffic, for 2 and for 24 mesh cycles, while other tiles read
  // and write it and its memory holds requests, and watch its ports through each reset
  task tile_reset_ports();
    int target = env.node(env.mesh_x / 2, env.mesh_y / 2);
    int lengths[3] = '{2, 24, 3};
    bit idle;
    foreach (env.managers[tile]) env.managers[tile].early_w_percent = 50;
    window_watch_on = 1;
    tile_reset_cycles_watched = 0;
    fork
      watch_tile_reset(target);
    join_none

    foreach (lengths[round]) begin
      int watched = tile_reset_cycles_watched;
      tests.random_traffic(`MAR_MODE_DP, 16, 20);
      for (int index = 0; index < 8; index++) begin
        int other = (target + 1 + index) % nodes;
        env.managers[other].submit(tests.random_txn(other, target, index % 2, 4));
        env.managers[target].submit(tests.random_txn(target, other, index % 2, 4));
      end
      env.mesh_cycles(120 + 5 * round);
      tests.require_open(tests.open_around(target),
                         $sformatf("the %0d-cycle reset of tile %0d", lengths[round], target));
      env.progress($sformatf("tile %0d reset for %0d mesh cycles", target, lengths[round]));
      env.reset_tile(target, lengths[round]);
      while (env.managers[target].vif.domain_rst_n !== 1'b1) env.mesh_cycles(1);
      env.progress($sformatf("tile %0d out of its domain reset, %0d tile cycles of it checked", target,
                             tile_reset_cycles_watched - watched));
      if (tile_reset_cycles_watched == watched)
        mar_log::error($sformatf("no tile cycle of the %0d-cycle reset of tile %0d was checked", lengths[round], target));
      env.wait_isolation_end(target);
      env.wait_idle(tests.idle_limit, idle);
    end
    window_watch_on = 0;
    env.mesh_cycles(2);
    foreach (env.managers[tile]) env.managers[tile].early_w_percent = 25;
  endtask
endclass

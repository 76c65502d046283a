// Mesh link protection tests

class mar_link_tests;
  mar_tests tests;
  mar_env env;
  int nodes;

  string direction_names[4] = '{"north", "east", "south", "west"};

  function new(mar_tests tests);
    this.tests = tests;
    env = tests.env;
    nodes = tests.nodes;
  endfunction

  function int opposite(int direction);
    return (direction + 2) % `MAR_DIRS;
  endfunction

  // Find the neighbour of a node in one direction, or return 0 at the mesh edge
  function bit neighbour(int x, int y, int direction, output int next_x, output int next_y);
    next_x = x + (direction == `MAR_DIR_EAST ? 1 : (direction == `MAR_DIR_WEST ? -1 : 0));
    next_y = y + (direction == `MAR_DIR_NORTH ? 1 : (direction == `MAR_DIR_SOUTH ? -1 : 0));
    return next_x >= 0 && next_x < env.mesh_x && next_y >= 0 && next_y < env.mesh_y;
  endfunction

  function bit [11:0] count_offset(int direction);
    return `MAR_REG_LINK_CNT_NORTH + 12'(4 * direction);
  endfunction

  function bit [31:0] inject_value(bit arm, bit enable_a, int bit_a, bit enable_b, int bit_b, int direction);
    return {3'b0, 9'(bit_b), 3'b0, 9'(bit_a), 2'b0, 2'(direction), 1'b0, enable_b, enable_a, arm};
  endfunction

  // Access a register outside the reference model, with the PSLVERR the specification gives
  task write_expect(int tile, bit [11:0] offset, bit [31:0] data, bit expected_error, string what);
    bit error;
    env.apbs[tile].write(offset, data, error);
    if (error != expected_error)
      mar_log::error($sformatf("tile %0d %s: write 0x%03h = 0x%08h gave PSLVERR %0d, expected %0d", tile, what, offset,
                               data, error, expected_error));
  endtask

  task read_checked(int tile, bit [11:0] offset, output bit [31:0] data);
    bit error;
    env.apbs[tile].read(offset, data, error);
    if (error) mar_log::error($sformatf("tile %0d: PSLVERR on a read of 0x%03h", tile, offset));
  endtask

  // Drive two APB transfers with a given number of idle cycles between them. With no gap the
  // second access phase is in cycle t + 2 of a first one in cycle t.
  task apb_pair(int tile, bit first_write, bit [11:0] first_offset, bit [31:0] first_data, int gap,
                bit second_write, bit [11:0] second_offset, bit [31:0] second_data, output bit first_error,
                output bit [31:0] second_read, output bit second_error);
    virtual mar_apb_if vif = env.apbs[tile].vif;
    env.apbs[tile].busy.get();

    // Present the first transfer
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= first_write;
    vif.paddr <= first_offset;
    vif.pwdata <= first_data;
    vif.pstrb <= first_write ? 4'hF : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    if (vif.pready !== 1'b1) mar_log::error($sformatf("tile %0d: PREADY low in an access phase", tile));
    first_error = vif.pslverr;

    // Idle between the transfers when asked
    if (gap > 0) begin
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      repeat (gap) @(posedge vif.clk);
    end

    // Present the second transfer
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= second_write;
    vif.paddr <= second_offset;
    vif.pwdata <= second_data;
    vif.pstrb <= second_write ? 4'hF : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    if (vif.pready !== 1'b1) mar_log::error($sformatf("tile %0d: PREADY low in an access phase", tile));
    second_read = vif.prdata;
    second_error = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    env.apbs[tile].busy.put();
  endtask

  // Compare every mesh input's counts with what the channels injected since the last mesh reset.
  // CORRECTED is exact. The number of requests depends on whether a word lands in a replay wait,
  // so REQUESTS is held between two bounds: an uncorrectable word with no other on its link in
  // the cycles before it must raise one, and no request is raised without an uncorrectable word
  // in either direction of the link, each raising at most one, including a timeout it causes.
  task check_link_counts(string what);
    int corrected;
    int uncorrectable;
    int reverse_corrected;
    int reverse_uncorrectable;
    int counted_corrected = 0;
    int counted_requests = 0;
    int inputs = 0;
    int expected_logged[64];
    bit [31:0] data;
    mar_link_fault::totals(corrected, uncorrectable, reverse_corrected, reverse_uncorrectable);
    env.progress($sformatf("%s: injected %0d corrected and %0d uncorrectable forward words, %0d corrected and %0d uncorrectable reverse words on %0d links",
                           what, corrected, uncorrectable, reverse_corrected, reverse_uncorrectable,
                           mar_link_fault::links_present));
    if (mar_link_fault::links_present != 2 * (env.mesh_x * (env.mesh_y - 1) + env.mesh_y * (env.mesh_x - 1)))
      mar_log::error($sformatf("%0d corrupting link channels in the build, expected one per mesh link",
                               mar_link_fault::links_present));
    foreach (expected_logged[tile]) expected_logged[tile] = 0;

    for (int y = 0; y < env.mesh_y; y++)
      for (int x = 0; x < env.mesh_x; x++)
        for (int direction = 0; direction < `MAR_DIRS; direction++) begin
          int link = mar_link_fault::index(x, y, direction);
          int sender_x;
          int sender_y;
          int requests;
          int least;
          int most;
          if (!neighbour(x, y, direction, sender_x, sender_y)) continue;
          inputs++;
          read_checked(env.node(x, y), count_offset(direction), data);
          requests = int'(data[31:16]);
          counted_corrected += int'(data[15:0]);
          counted_requests += requests;
          least = mar_link_fault::forward_quiet_uncorrectable[link];
          most = mar_link_fault::forward_uncorrectable[link] + mar_link_fault::reverse_uncorrectable[link];
          if (int'(data[15:0]) != (mar_link_fault::forward_corrected[link] > 'hFFFF ? 'hFFFF : mar_link_fault::forward_corrected[link]))
            mar_log::error($sformatf("%s: %s CORRECTED %0d, %0d corrected words injected", what,
                                     mar_link_fault::describe(link), data[15:0], mar_link_fault::forward_corrected[link]));
          if (requests < least || requests > most)
            mar_log::error($sformatf("%s: %s REQUESTS %0d, expected %0d to %0d from %0d uncorrectable forward words (%0d apart from others) and %0d uncorrectable reverse words",
                                     what, mar_link_fault::describe(link), requests, least, most,
                                     mar_link_fault::forward_uncorrectable[link], least,
                                     mar_link_fault::reverse_uncorrectable[link]));
          expected_logged[env.node(x, y)] += mar_link_fault::forward_uncorrectable[link];
          expected_logged[env.node(sender_x, sender_y)] += mar_link_fault::reverse_uncorrectable[link];
        end
    env.progress($sformatf("%s: %0d mesh inputs counted %0d corrected words and %0d replay requests", what, inputs,
                           counted_corrected, counted_requests));
    env.progress($sformatf("%s: %0d accepted flits matched with the flits sent on their links", what,
                           mar_probe::link_flits_matched));
    if (mar_probe::link_flits_matched == 0)
      mar_log::error($sformatf("%s: no accepted flit was matched with its sender, so the links were not checked", what));

    // Check that nothing failed and that every uncorrectable word reached the log
    for (int tile = 0; tile < nodes; tile++) begin
      int logged;
      read_checked(tile, `MAR_REG_LINK_STATUS, data);
      if (data != 0) mar_log::error($sformatf("%s: tile %0d LINK_STATUS 0x%08h with no failed link", what, tile, data));
      read_checked(tile, `MAR_REG_ERR_STATUS, data);
      if (data[6]) mar_log::error($sformatf("%s: tile %0d ERR_STATUS 0x%08h reports a link failure", what, tile, data));
      logged = int'(data[0]) + int'(data[31:16]);
      if (data[31:16] != 16'hFFFF && logged < expected_logged[tile])
        mar_log::error($sformatf("%s: tile %0d logged %0d errors, fewer than its %0d uncorrectable link words", what,
                                 tile, logged, expected_logged[tile]));
    end
  endtask

  // Run random traffic over corrupted links, drain, then compare the link counts
  task random_errors(int per_tile, int backpressure);
    bit idle;
    int corrected;
    int uncorrectable;
    int reverse_corrected;
    int reverse_uncorrectable;
    if (mar_link_fault::links_present == 0)
      mar_log::error("no corrupting link channel in the build, so no link was corrupted");
    env.progress($sformatf("link errors in %0d forward and %0d reverse words per million, %s patterns",
                           mar_link_fault::forward_rate[mar_link_fault::index(0, 0, `MAR_DIR_NORTH)],
                           mar_link_fault::reverse_rate[mar_link_fault::index(0, 0, `MAR_DIR_NORTH)],
                           mar_link_fault::flip_bits == 0 ? "one- and two-bit" : $sformatf("%0d-bit", mar_link_fault::flip_bits)));
    tests.random_traffic(`MAR_MODE_DP, per_tile, backpressure);
    env.wait_idle(tests.idle_limit, idle);
    mar_link_fault::enabled = 0;
    env.mesh_cycles(64);
    mar_link_fault::totals(corrected, uncorrectable, reverse_corrected, reverse_uncorrectable);
    if (corrected == 0 || uncorrectable == 0 || reverse_corrected == 0 || reverse_uncorrectable == 0)
      mar_log::error($sformatf("too few link errors to test: %0d corrected, %0d uncorrectable forward, %0d and %0d reverse",
                               corrected, uncorrectable, reverse_corrected, reverse_uncorrectable));
    check_link_counts("after the drain");
  endtask

  // Reset the mesh in mid traffic on corrupted links, then run more traffic and compare the counts
  task errors_mesh_reset();
    bit idle;
    tests.mesh_reset_alone();
    env.progress("more traffic after the mesh reset");
    tests.random_traffic(`MAR_MODE_DP, 10, 20);
    env.wait_idle(tests.idle_limit, idle);
    mar_link_fault::enabled = 0;
    env.mesh_cycles(64);
    check_link_counts("after the mesh reset");
  endtask

  // Keep traffic through one node while a test injects, from each neighbour to the node opposite
  bit feeding = 0;

  task feed_through(int centre_x, int centre_y);
    int sent = 0;
    while (feeding) begin
      for (int direction = 0; direction < `MAR_DIRS; direction++) begin
        int from_x;
        int from_y;
        int to_x;
        int to_y;
        if (!neighbour(centre_x, centre_y, direction, from_x, from_y)) continue;
        if (!neighbour(centre_x, centre_y, opposite(direction), to_x, to_y)) continue;
        if (env.managers[env.node(from_x, from_y)].outstanding() < 6) begin
          env.managers[env.node(from_x, from_y)].submit(
              tests.random_txn(env.node(from_x, from_y), env.node(to_x, to_y), $urandom_range(1), 4));
          sent++;
        end
      end
      env.mesh_cycles(8);
    end
    env.progress($sformatf("%0d transactions sent through the node", sent));
  endtask

  // Arm one injection and compare the neighbour's counts and log with the outcomes table
  task inject_case(int tile, int direction, string what, bit enable_a, int bit_a, bit enable_b, int bit_b,
                   int check_arm, int expect_corrected, int expect_requests);
    int x = tile % env.mesh_x;
    int y = tile / env.mesh_x;
    int far_x;
    int far_y;
    int far;
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] second;
    bit [31:0] value;
    bit first_error;
    bit second_error;
    bit edge_output;
    string place;
    edge_output = !neighbour(x, y, direction, far_x, far_y);
    far = env.node(far_x, far_y);
    place = $sformatf("tile %0d %s output, %s", tile, direction_names[direction], what);
    value = inject_value(1, enable_a, bit_a, enable_b, bit_b, direction);
    if (!edge_output) begin
      read_checked(far, count_offset(opposite(direction)), count_before);
      write_expect(far, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    end

    // Arm, then read or write back to back to see ARM at the specified cycles
    case (check_arm)
      0: begin
        apb_pair(tile, 1, `MAR_REG_LINK_INJECT, value, 0, 0, `MAR_REG_LINK_INJECT, 0, first_error, second,
                 second_error);
        if (second != value || second_error)
          mar_log::error($sformatf("%s: LINK_INJECT read 0x%08h PSLVERR %0d in cycle t + 2, expected 0x%08h", place,
                                   second, second_error, value));
      end
      1: begin
        apb_pair(tile, 1, `MAR_REG_LINK_INJECT, value, 1, 0, `MAR_REG_LINK_INJECT, 0, first_error, second,
                 second_error);
        if (second != (value & ~32'h1) || second_error)
          mar_log::error($sformatf("%s: LINK_INJECT read 0x%08h PSLVERR %0d in cycle t + 3, expected 0x%08h", place,
                                   second, second_error, value & ~32'h1));
      end
      default: begin
        apb_pair(tile, 1, `MAR_REG_LINK_INJECT, value, 0, 1, `MAR_REG_LINK_INJECT,
                 inject_value(1, 1, 7, 1, 9, opposite(direction)), first_error, second, second_error);
        if (!second_error)
          mar_log::error($sformatf("%s: a write to LINK_INJECT in cycle t + 2 was taken while ARM reads 1", place));
      end
    endcase
    if (first_error) mar_log::error($sformatf("%s: arming write refused", place));
    env.mesh_cycles(30);

    // Check that ARM cleared and the fields stayed
    read_checked(tile, `MAR_REG_LINK_INJECT, second);
    if (second != (value & ~32'h1))
      mar_log::error($sformatf("%s: LINK_INJECT 0x%08h after the flip, expected 0x%08h", place, second,
                               value & ~32'h1));
    if (edge_output) return;

    // Check the neighbour's counts and log
    read_checked(far, count_offset(opposite(direction)), count_after);
    read_checked(far, `MAR_REG_ERR_STATUS, status);
    read_checked(far, `MAR_REG_ERR_INFO, info);
    if (int'(count_after[15:0]) - int'(count_before[15:0]) != expect_corrected ||
        int'(count_after[31:16]) - int'(count_before[31:16]) != expect_requests)
      mar_log::error($sformatf("%s: tile %0d %s input counted %0d corrected and %0d requests, expected %0d and %0d",
                               place, far, direction_names[opposite(direction)], count_after[15:0] - count_before[15:0],
                               count_after[31:16] - count_before[31:16], expect_corrected, expect_requests));
    if (expect_requests > 0) begin
      if (status[0] != 1 || status[5:4] != `MAR_ERR_TYPE_FWD_WORD || status[3:1] != 0 || status[6] ||
          status[31:16] != 0 || info != 32'(opposite(direction)) << 16)
        mar_log::error($sformatf("%s: tile %0d ERR_STATUS 0x%08h ERR_INFO 0x%08h, expected one TYPE 1 entry with DIR %0d",
                                 place, far, status, info, opposite(direction)));
    end else if (status != 0) begin
      mar_log::error($sformatf("%s: tile %0d ERR_STATUS 0x%08h with no uncorrectable word", place, far, status));
    end
  endtask

  // Run the outcomes table on every output of one node
  task inject_all_outputs(int tile, string load);
    for (int direction = 0; direction < `MAR_DIRS; direction++) begin
      int data_a = $urandom_range(255);
      int data_b = (data_a + 1 + $urandom_range(253)) % 256;
      int control_a = 256 + $urandom_range(47);
      int control_b = 256 + (control_a - 256 + 1 + $urandom_range(45)) % 48;
      int check_a = 304 + $urandom_range(9);
      env.progress($sformatf("%s: injecting on the %s output of tile %0d", load, direction_names[direction], tile));
      inject_case(tile, direction, $sformatf("data bit %0d", data_a), 1, data_a, 0, 0, 0, 1, 0);
      inject_case(tile, direction, $sformatf("control bit %0d", control_a), 0, 0, 1, control_a, 1, 1, 0);
      inject_case(tile, direction, $sformatf("data check bit %0d", check_a), 1, check_a, 0, 0, 0, 1, 0);
      inject_case(tile, direction, "VALID", 1, `MAR_FWD_VALID, 0, 0, 0, 1, 0);
      inject_case(tile, direction, $sformatf("data bits %0d and %0d", data_a, data_b), 1, data_a, 1, data_b, 2, 0, 1);
      inject_case(tile, direction, $sformatf("control bits %0d and %0d", control_a, control_b), 1, control_a, 1,
                  control_b, 0, 0, 1);
      inject_case(tile, direction, $sformatf("data bit %0d and control bit %0d", data_a, control_a), 1, data_a, 1,
                  control_a, 1, 1, 0);
      inject_case(tile, direction, $sformatf("bit %0d twice", control_a), 1, control_a, 1, control_a, 0, 0, 0);
      inject_case(tile, direction, "no bit enabled", 0, data_a, 0, data_b, 0, 0, 0);
    end
  endtask

  // Arm LINK_INJECT on every output of the centre node, idle and under traffic
  task inject_apb();
    int centre_x = env.mesh_x / 2;
    int centre_y = env.mesh_y / 2;
    int centre = env.node(centre_x, centre_y);
    bit [31:0] data;
    bit [31:0] stored;
    bit idle;

    // Check the refused writes and a write with ARM clear
    env.progress("refused LINK_INJECT writes");
    stored = inject_value(0, 1, 313, 1, 0, `MAR_DIR_EAST);
    write_expect(centre, `MAR_REG_LINK_INJECT, stored, 0, "fields with ARM clear");
    write_expect(centre, `MAR_REG_LINK_INJECT, inject_value(0, 1, 314, 0, 0, 0), 1, "BIT_A 314");
    write_expect(centre, `MAR_REG_LINK_INJECT, inject_value(1, 1, 5, 1, 511, 0), 1, "BIT_B 511 with ARM");
    read_checked(centre, `MAR_REG_LINK_INJECT, data);
    if (data != stored)
      mar_log::error($sformatf("LINK_INJECT 0x%08h after refused writes, expected 0x%08h", data, stored));
    write_expect(centre, `MAR_REG_LINK_INJECT, 32'hFFFF_FFFE & ~inject_value(0, 0, 511, 0, 511, 0), 0,
                 "reserved bits");
    read_checked(centre, `MAR_REG_LINK_INJECT, data);
    if (data != 32'h0000_0036)
      mar_log::error($sformatf("LINK_INJECT 0x%08h after a write of every bit but ARM and the indices, expected 0x00000036",
                               data));

    // Check the table on an idle mesh, then under traffic through the node
    inject_all_outputs(centre, "idle");
    feeding = 1;
    fork
      feed_through(centre_x, centre_y);
    join_none
    env.mesh_cycles(200);
    inject_all_outputs(centre, "traffic");
    feeding = 0;
    env.wait_idle(tests.idle_limit, idle);

    // Flip words on the two outputs of a corner that leave the mesh
    env.progress("injecting on the outputs at the mesh edge");
    inject_case(0, `MAR_DIR_SOUTH, "edge output", 1, 3, 0, 0, 0, 0, 0);
    inject_case(0, `MAR_DIR_WEST, "edge output", 1, 3, 1, 4, 1, 0, 0);
  endtask

  // Hold one link failed with every forward word uncorrectable, then let it recover
  task failure_irq();
    int centre_x = env.mesh_x / 2;
    int centre_y = env.mesh_y / 2;
    int centre = env.node(centre_x, centre_y);
    int sender = env.node(centre_x + 1, centre_y);
    int beyond = env.node(centre_x - 1, centre_y);
    int link = mar_link_fault::index(centre_x, centre_y, `MAR_DIR_EAST);
    logic [`MAR_FWD_W-1:0] stuck = '0;
    mar_axi_txn sent[$];
    bit [31:0] data;
    bit [31:0] info;
    longint first_bad;
    longint seen = -1;
    longint last_clear = -1;
    bit idle;
    stuck[0] = 1'b1;
    stuck[1] = 1'b1;

    // Check the threshold field rules
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'h0, 1, "FAIL_THRESH 0");
    read_checked(centre, `MAR_REG_LINK_CTRL, data);
    if (data != 32'h8) mar_log::error($sformatf("LINK_CTRL 0x%08h after a refused write, expected the reset value 8", data));

    // Enable only the link interrupt, with an empty log
    write_expect(centre, `MAR_REG_IRQ_ENABLE, 32'h2, 0, "IRQ_ENABLE.LINK");
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");

    // Keep traffic on the link, westward through the centre
    for (int index = 0; index < 24; index++) begin
      mar_axi_txn txn = tests.random_txn(sender, index % 3 == 0 ? centre : beyond, index % 2, 4);
      env.managers[sender].submit(txn);
      sent.push_back(txn);
    end
    env.mesh_cycles(40);
    env.progress("every forward word on the east input of the centre uncorrectable");
    mar_link_fault::forward_stuck[link] = stuck;

    // Poll LINK_STATUS until the failure shows
    for (int poll = 0; poll < 100 && seen < 0; poll++) begin
      read_checked(centre, `MAR_REG_LINK_STATUS, data);
      if (data[`MAR_DIR_EAST]) seen = mar_probe::mesh_cycle;
      else begin
        last_clear = mar_probe::mesh_cycle;
        if (env.resets.irq[centre] !== 1'b0)
          mar_log::error("irq high with only IRQ_ENABLE.LINK set and no link failure logged");
      end
      if (data & ~(32'h1 << `MAR_DIR_EAST))
        mar_log::error($sformatf("LINK_STATUS 0x%08h with only the east input failing", data));
    end
    first_bad = mar_link_fault::first_forward_uncorrectable[link];
    env.progress($sformatf("first bad word in cycle %0d, LINK_STATUS.FAILED read 0 in cycle %0d and 1 in cycle %0d",
                           first_bad, last_clear, seen));
    if (seen < 0) mar_log::error("LINK_STATUS.FAILED never set with every forward word uncorrectable");
    else if (seen < first_bad + 112 || seen > first_bad + 112 + 12 || last_clear > first_bad + 116)
      mar_log::error($sformatf("link failure seen in cycle %0d, %0d cycles after the first bad word, expected 112 to 124",
                               seen, seen - first_bad));

    // Check the log, the count of requests and the interrupt
    read_checked(centre, `MAR_REG_LINK_CNT_EAST, data);
    if (data[31:16] < 8)
      mar_log::error($sformatf("LINK_CNT_EAST REQUESTS %0d at the failure, expected 8 or more", data[31:16]));
    read_checked(centre, `MAR_REG_ERR_STATUS, data);
    read_checked(centre, `MAR_REG_ERR_INFO, info);
    env.progress($sformatf("at the failure ERR_STATUS 0x%08h ERR_INFO 0x%08h", data, info));
    if (data[0] != 1 || data[5:4] != `MAR_ERR_TYPE_FWD_WORD || data[3:1] != 0 || !data[6] || data[31:16] == 0 ||
        info != (32'(`MAR_DIR_EAST) << 16))
      mar_log::error($sformatf("ERR_STATUS 0x%08h ERR_INFO 0x%08h, expected a TYPE 1 entry from the east, LINK_FAIL and a count",
                               data, info));
    env.mesh_cycles(2);
    if (env.resets.irq[centre] !== 1'b1) mar_log::error("irq low after a link failure with IRQ_ENABLE.LINK set");

    // Release the fault and wait for the recovery
    env.mesh_cycles(100);
    mar_link_fault::forward_stuck[link] = '0;
    env.progress("fault released");
    seen = -1;
    for (int poll = 0; poll < 40 && seen < 0; poll++) begin
      read_checked(centre, `MAR_REG_LINK_STATUS, data);
      if (!data[`MAR_DIR_EAST]) seen = mar_probe::mesh_cycle;
    end
    if (seen < 0) mar_log::error("LINK_STATUS.FAILED still set 160 cycles after the fault was released");
    foreach (sent[index]) tests.wait_done(sent[index]);
    foreach (sent[index]) tests.check_completed(sent[index], "the link failure");
    read_checked(centre, `MAR_REG_ERR_STATUS, data);
    if (data[0] != 1 || !data[6] || data[5:4] != `MAR_ERR_TYPE_FWD_WORD)
      mar_log::error($sformatf("ERR_STATUS 0x%08h after the recovery, expected the entry and LINK_FAIL kept", data));
    if (env.resets.irq[centre] !== 1'b1) mar_log::error("irq low after the recovery with the log not cleared");
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    read_checked(centre, `MAR_REG_ERR_STATUS, data);
    if (data != 0) mar_log::error($sformatf("ERR_STATUS 0x%08h after the clear", data));
    env.mesh_cycles(2);
    if (env.resets.irq[centre] !== 1'b0) mar_log::error("irq high after the log was cleared");

    // With a threshold of 1 the failure comes with the first bad word and takes the empty log
    env.progress("FAIL_THRESH 1: the failure and the first bad word in one cycle");
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'h1, 0, "FAIL_THRESH 1");
    mar_link_fault::forward_stuck[link] = stuck;
    env.mesh_cycles(20);
    read_checked(centre, `MAR_REG_LINK_STATUS, data);
    if (data != (32'h1 << `MAR_DIR_EAST)) mar_log::error($sformatf("LINK_STATUS 0x%08h with FAIL_THRESH 1", data));
    read_checked(centre, `MAR_REG_ERR_STATUS, data);
    read_checked(centre, `MAR_REG_ERR_INFO, info);
    env.progress($sformatf("ERR_STATUS 0x%08h ERR_INFO 0x%08h", data, info));
    if (data[0] != 1 || data[5:4] != `MAR_ERR_TYPE_LINK_FAIL || data[3:1] != 0 || !data[6] || data[31:16] == 0 ||
        info != (32'(`MAR_DIR_EAST) << 16))
      mar_log::error($sformatf("ERR_STATUS 0x%08h ERR_INFO 0x%08h, expected a TYPE 2 entry from the east with LINK_FAIL",
                               data, info));
    if (env.resets.irq[centre] !== 1'b1) mar_log::error("irq low after a link failure with IRQ_ENABLE.LINK set");
    mar_link_fault::forward_stuck[link] = '0;
    env.mesh_cycles(40);
    read_checked(centre, `MAR_REG_LINK_STATUS, data);
    if (data != 0) mar_log::error($sformatf("LINK_STATUS 0x%08h after the idle link recovered", data));
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'h8, 0, "FAIL_THRESH 8");
    write_expect(centre, `MAR_REG_IRQ_ENABLE, 32'h0, 0, "IRQ_ENABLE");

    // Send traffic over the recovered link
    for (int index = 0; index < 8; index++) begin
      mar_axi_txn txn = tests.random_txn(sender, beyond, index % 2, 4);
      env.managers[sender].submit(txn);
      sent.push_back(txn);
    end
    env.wait_idle(tests.idle_limit, idle);
  endtask

  // Count cycles with irq high on any tile while the threshold-1 case runs
  bit watching_irq = 0;
  int irq_high_cycles = 0;

  task watch_irq();
    while (watching_irq) begin
      @(negedge env.resets.mesh_clk);
      for (int tile = 0; tile < nodes; tile++) if (env.resets.irq[tile] !== 1'b0) irq_high_cycles++;
    end
  endtask

  // Flip two data bits of one idle word from tile 0 to tile 1 with FAIL_THRESH 1 on tile 1.
  // The one replay request reaches the threshold, so the failure and the uncorrectable word
  // meet the empty log in one cycle, and the capture order gives the failure.
  task failure_threshold_one();
    int sender = env.node(0, 0);
    int receiver = env.node(1, 0);
    bit [31:0] inject = 32'h0050_0317;
    bit [31:0] expected_status = 32'h0001_0061;
    bit [31:0] expected_info = 32'(`MAR_DIR_WEST) << 16;
    bit [31:0] data;

    // Check the injection value against its fields: ARM, EN_A, EN_B, DIR east, BIT_A 3, BIT_B 5
    if (inject != inject_value(1, 1, 3, 1, 5, `MAR_DIR_EAST))
      mar_log::error($sformatf("LINK_INJECT value 0x%08h does not hold the fields of the case, 0x%08h", inject,
                               inject_value(1, 1, 3, 1, 5, `MAR_DIR_EAST)));
    watching_irq = 1;
    irq_high_cycles = 0;
    fork
      watch_irq();
    join_none

    env.progress($sformatf("tile %0d: LINK_CTRL = 0x1, FAIL_THRESH 1", receiver));
    env.write_register(receiver, `MAR_REG_LINK_CTRL, 32'h1);
    env.progress($sformatf("tile %0d: LINK_INJECT = 0x%08h, two data bits of one word toward tile %0d", sender,
                           inject, receiver));
    env.write_register(sender, `MAR_REG_LINK_INJECT, inject);
    env.mesh_cycles(20);

    // Read the log of the receiver 20 cycles after the arming write
    read_checked(receiver, `MAR_REG_ERR_STATUS, data);
    env.progress($sformatf("tile %0d ERR_STATUS 0x%08h", receiver, data));
    if (data != expected_status)
      mar_log::error($sformatf("tile %0d ERR_STATUS 0x%08h, expected 0x%08h (VALID, TYPE 2 link failure, LINK_FAIL, COUNT 1)",
                               receiver, data, expected_status));
    read_checked(receiver, `MAR_REG_ERR_INFO, data);
    if (data != expected_info)
      mar_log::error($sformatf("tile %0d ERR_INFO 0x%08h, expected 0x%08h (DIR 3, west)", receiver, data,
                               expected_info));
    for (bit [11:0] offset = `MAR_REG_ERR_ADDR_LO; offset <= `MAR_REG_ERR_ADDR_HI; offset += 4) begin
      read_checked(receiver, offset, data);
      if (data != 0)
        mar_log::error($sformatf("tile %0d register 0x%03h reads 0x%08h for a link entry, expected 0", receiver,
                                 offset, data));
    end

    // Check that the one word reached the west input as an uncorrectable word
    read_checked(receiver, `MAR_REG_LINK_CNT_WEST, data);
    if (data != 32'h0001_0000)
      mar_log::error($sformatf("tile %0d LINK_CNT_WEST 0x%08h, expected 0x00010000 (REQUESTS 1, CORRECTED 0), so the case was not reached as stated",
                               receiver, data));

    // Check that the wait ended at the next good idle word, which clears FAILED
    read_checked(receiver, `MAR_REG_LINK_STATUS, data);
    if (data != 0)
      mar_log::error($sformatf("tile %0d LINK_STATUS 0x%08h 20 cycles after one bad word on an idle link, expected 0",
                               receiver, data));
    for (int tile = 0; tile < nodes; tile++) begin
      if (tile == receiver) continue;
      read_checked(tile, `MAR_REG_ERR_STATUS, data);
      if (data != 0) mar_log::error($sformatf("tile %0d ERR_STATUS 0x%08h, expected an empty log", tile, data));
    end

    // Check irq, low with IRQ_ENABLE at reset, then on each enable bit in turn
    watching_irq = 0;
    env.mesh_cycles(1);
    if (irq_high_cycles != 0)
      mar_log::error($sformatf("irq high in %0d cycles, summed over the tiles, with IRQ_ENABLE at its reset value 0",
                               irq_high_cycles));
    env.write_register(receiver, `MAR_REG_IRQ_ENABLE, 32'h2);
    tests.check_irq_level(receiver, 1, 10, "LINK_FAIL with IRQ_ENABLE.LINK");
    env.write_register(receiver, `MAR_REG_IRQ_ENABLE, 32'h1);
    tests.check_irq_level(receiver, 1, 10, "VALID with IRQ_ENABLE.ERR");
    env.write_register(receiver, `MAR_REG_IRQ_ENABLE, 32'h0);
    tests.check_irq_level(receiver, 0, 10, "IRQ_ENABLE cleared");

    // Clear the log with both enables set, then restore the reset values
    env.write_register(receiver, `MAR_REG_IRQ_ENABLE, 32'h3);
    write_expect(receiver, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    read_checked(receiver, `MAR_REG_ERR_STATUS, data);
    if (data != 0) mar_log::error($sformatf("tile %0d ERR_STATUS 0x%08h after the clear", receiver, data));
    tests.check_irq_level(receiver, 0, 10, "log cleared with both enables set");
    env.write_register(receiver, `MAR_REG_IRQ_ENABLE, 32'h0);
    env.write_register(receiver, `MAR_REG_LINK_CTRL, 32'(`MAR_LINK_FAIL_RESET));
  endtask

  // Flip two data bits of one word on each chosen link of a node in the same cycle, with every
  // log empty, and compare the entry the node captures with the capture order. Bit d of forward
  // picks the input in direction d, and bit d of reverse the reverse word into output d.
  task capture_case(int x, int y, string what, bit [3:0] forward, bit [3:0] reverse, bit [1:0] kind,
                    int direction, int count);
    int centre = env.node(x, y);
    int links[$];
    logic [`MAR_FWD_W-1:0] two_bits = '0;
    bit [31:0] expected_status;
    bit [31:0] expected_info;
    bit [31:0] data;
    bit [31:0] info;
    longint counts_before[$];
    two_bits[0] = 1'b1;
    two_bits[1] = 1'b1;

    // Corrupt the words of one cycle
    env.progress($sformatf("node (%0d,%0d): %s in one cycle", x, y, what));
    @(negedge env.resets.mesh_clk);
    for (int direction_index = 0; direction_index < `MAR_DIRS; direction_index++) begin
      int next_x;
      int next_y;
      int link;
      if (!neighbour(x, y, direction_index, next_x, next_y)) continue;
      if (forward[direction_index]) begin
        link = mar_link_fault::index(x, y, direction_index);
        mar_link_fault::forward_stuck[link] = two_bits;
        links.push_back(link);
        counts_before.push_back(mar_link_fault::forward_uncorrectable[link]);
      end
      if (reverse[direction_index]) begin
        link = mar_link_fault::index(next_x, next_y, opposite(direction_index));
        mar_link_fault::reverse_stuck[link] = `MAR_REV_W'(two_bits);
        links.push_back(-1 - link);
        counts_before.push_back(mar_link_fault::reverse_uncorrectable[link]);
      end
    end
    @(negedge env.resets.mesh_clk);
    for (int link = 0; link < mar_link_fault::LINKS; link++) begin
      mar_link_fault::forward_stuck[link] = '0;
      mar_link_fault::reverse_stuck[link] = '0;
    end
    env.mesh_cycles(40);

    // Check that each chosen word, and only that one, was uncorrectable, all in one cycle
    foreach (links[index]) begin
      int link = links[index] < 0 ? -1 - links[index] : links[index];
      bit reverse_word = links[index] < 0;
      int now = reverse_word ? mar_link_fault::reverse_uncorrectable[link] : mar_link_fault::forward_uncorrectable[link];
      if (now != counts_before[index] + 1 || mar_link_fault::last_uncorrectable[link] !=
          mar_link_fault::last_uncorrectable[links[0] < 0 ? -1 - links[0] : links[0]])
        mar_log::error($sformatf("%s: %s %s word not corrupted once in the cycle of the others, so the case was not reached",
                                 what, mar_link_fault::describe(link), reverse_word ? "reverse" : "forward"));
    end

    // Compare the captured entry, and check that no other node logged anything
    expected_status = {16'(count), 9'b0, 1'b0, kind, 3'b000, 1'b1};
    expected_info = 32'(direction) << 16;
    read_checked(centre, `MAR_REG_ERR_STATUS, data);
    read_checked(centre, `MAR_REG_ERR_INFO, info);
    env.progress($sformatf("%s: ERR_STATUS 0x%08h ERR_INFO 0x%08h", what, data, info));
    if (data != expected_status || info != expected_info)
      mar_log::error($sformatf("%s: ERR_STATUS 0x%08h ERR_INFO 0x%08h, expected 0x%08h and 0x%08h (TYPE %0d from the %s, COUNT %0d)",
                               what, data, info, expected_status, expected_info, kind, direction_names[direction],
                               count));
    for (int tile = 0; tile < nodes; tile++) begin
      if (tile == centre) continue;
      read_checked(tile, `MAR_REG_ERR_STATUS, data);
      if (data != 0) mar_log::error($sformatf("%s: tile %0d ERR_STATUS 0x%08h, expected an empty log", what, tile, data));
    end
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
  endtask

  // Meet the empty log of the centre with several link errors in one cycle
  task capture_order();
    int x = env.mesh_x / 2;
    int y = env.mesh_y / 2;
    capture_case(x, y, "uncorrectable forward words on all four inputs", 4'b1111, 4'b0000, `MAR_ERR_TYPE_FWD_WORD,
                 `MAR_DIR_NORTH, 3);
    capture_case(x, y, "uncorrectable forward words on the east and south inputs", 4'b0110, 4'b0000,
                 `MAR_ERR_TYPE_FWD_WORD, `MAR_DIR_EAST, 1);
    capture_case(x, y, "an uncorrectable forward word on the west input and reverse word on the north output", 4'b1000,
                 4'b0001, `MAR_ERR_TYPE_FWD_WORD, `MAR_DIR_WEST, 1);
    capture_case(x, y, "uncorrectable reverse words on the south and west outputs", 4'b0000, 4'b1100,
                 `MAR_ERR_TYPE_REV_WORD, `MAR_DIR_SOUTH, 1);
    capture_case(x, y, "uncorrectable reverse words on all four outputs", 4'b0000, 4'b1111, `MAR_ERR_TYPE_REV_WORD,
                 `MAR_DIR_NORTH, 3);
    capture_case(x, y, "uncorrectable words on every input and output", 4'b1111, 4'b1111, `MAR_ERR_TYPE_FWD_WORD,
                 `MAR_DIR_NORTH, 7);
  endtask
endclass

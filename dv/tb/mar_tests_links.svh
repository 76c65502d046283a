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

  // Flip two data bits of a forward word, or two bits of a reverse word, which no code corrects
  function logic [`MAR_FWD_W-1:0] bad_forward();
    logic [`MAR_FWD_W-1:0] flips = '0;
    flips[3] = 1'b1;
    flips[5] = 1'b1;
    return flips;
  endfunction

  function logic [`MAR_REV_W-1:0] bad_reverse();
    logic [`MAR_REV_W-1:0] flips = '0;
    flips[0] = 1'b1;
    flips[1] = 1'b1;
    return flips;
  endfunction

  // Name the link whose reverse word a node takes at one of its mesh outputs
  function int output_link(int x, int y, int direction);
    int next_x;
    int next_y;
    void'(neighbour(x, y, direction, next_x, next_y));
    return mar_link_fault::index(next_x, next_y, opposite(direction));
  endfunction

  // Read the log of a node and compare it with one entry, and check every other log empty
  task expect_log(int tile, bit [31:0] status, bit [31:0] info, string what);
    bit [31:0] data;
    read_checked(tile, `MAR_REG_ERR_STATUS, data);
    env.progress($sformatf("%s: tile %0d ERR_STATUS 0x%08h", what, tile, data));
    if (data != status)
      mar_log::error($sformatf("%s: tile %0d ERR_STATUS 0x%08h, expected 0x%08h", what, tile, data, status));
    read_checked(tile, `MAR_REG_ERR_INFO, data);
    if (data != info)
      mar_log::error($sformatf("%s: tile %0d ERR_INFO 0x%08h, expected 0x%08h", what, tile, data, info));
    for (bit [11:0] offset = `MAR_REG_ERR_ADDR_LO; offset <= `MAR_REG_ERR_ADDR_HI; offset += 4) begin
      read_checked(tile, offset, data);
      if (data != 0)
        mar_log::error($sformatf("%s: tile %0d register 0x%03h reads 0x%08h for a link entry, expected 0", what, tile,
                                 offset, data));
    end
    for (int other = 0; other < nodes; other++) begin
      if (other == tile) continue;
      read_checked(other, `MAR_REG_ERR_STATUS, data);
      if (data != 0)
        mar_log::error($sformatf("%s: tile %0d ERR_STATUS 0x%08h, expected an empty log", what, other, data));
    end
  endtask

  // Compare the replay requests each input of a node raised since a snapshot of its counts
  task expect_requests(int tile, bit [31:0] counted_before[4], int expected[4], string what);
    bit [31:0] data;
    for (int direction = 0; direction < `MAR_DIRS; direction++) begin
      read_checked(tile, count_offset(direction), data);
      if (int'(data[31:16]) - int'(counted_before[direction][31:16]) != expected[direction] ||
          data[15:0] != counted_before[direction][15:0])
        mar_log::error($sformatf("%s: tile %0d %s input counted %0d requests and %0d corrected words, expected %0d and 0, so the case was not reached as stated",
                                 what, tile, direction_names[direction], data[31:16] - counted_before[direction][31:16],
                                 data[15:0] - counted_before[direction][15:0], expected[direction]));
    end
  endtask

  task snapshot_counts(int tile, output bit [31:0] counts[4]);
    for (int direction = 0; direction < `MAR_DIRS; direction++)
      read_checked(tile, count_offset(direction), counts[direction]);
  endtask

  // Corrupt words at the inputs and outputs of the centre node in one link cycle, on an idle
  // mesh and with an empty log, and compare the captured entry and COUNT with the capture order
  task log_order_case(string what, int threshold, bit [3:0] forward_inputs, bit [3:0] reverse_outputs,
                      bit [31:0] status, bit [31:0] info);
    int x = env.mesh_x / 2;
    int y = env.mesh_y / 2;
    int centre = env.node(x, y);
    bit [31:0] counted_before[4];
    int expected[4];
    bit [31:0] data;

    env.progress($sformatf("%s, FAIL_THRESH %0d", what, threshold));
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'(threshold), 0, "FAIL_THRESH");
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    snapshot_counts(centre, counted_before);

    // Script every word for the same link cycle
    @(negedge env.resets.mesh_clk);
    for (int direction = 0; direction < `MAR_DIRS; direction++) begin
      expected[direction] = forward_inputs[direction];
      if (forward_inputs[direction])
        mar_link_fault::script_forward(mar_link_fault::index(x, y, direction), 0, bad_forward());
      if (reverse_outputs[direction]) mar_link_fault::script_reverse(output_link(x, y, direction), 0, bad_reverse());
    end
    env.mesh_cycles(30);
    if (!mar_link_fault::scripts_done()) mar_log::error($sformatf("%s: the scripted words were not all sent", what));

    expect_log(centre, status, info, what);
    expect_requests(centre, counted_before, expected, what);
    read_checked(centre, `MAR_REG_LINK_STATUS, data);
    if (data != 0)
      mar_log::error($sformatf("%s: tile %0d LINK_STATUS 0x%08h 30 cycles after one bad word per link, expected 0", what,
                               centre, data));
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'(`MAR_LINK_FAIL_RESET), 0, "FAIL_THRESH");
  endtask

  // Errors of several links that meet an empty log in one cycle
  task log_order_same_cycle();
    bit [3:0] north = 4'b0001 << `MAR_DIR_NORTH;
    bit [3:0] east = 4'b0001 << `MAR_DIR_EAST;
    bit [3:0] south = 4'b0001 << `MAR_DIR_SOUTH;
    bit [3:0] west = 4'b0001 << `MAR_DIR_WEST;

    // Three failures, each with its word, give the east failure and five others
    log_order_case("bad forward words at the east, south and west inputs", 1, east | south | west, 0,
                   32'h0005_0061, 32'(`MAR_DIR_EAST) << 16);

    // A forward word comes before reverse words, even of a lower direction
    log_order_case("a bad forward word at the south input, bad reverse words at the north and east outputs", 8, south,
                   north | east, 32'h0002_0011, 32'(`MAR_DIR_SOUTH) << 16);

    // Two reverse words give the lower direction
    log_order_case("bad reverse words at the east and west outputs", 8, 0, east | west, 32'h0001_0031,
                   32'(`MAR_DIR_EAST) << 16);

    // A failure comes before a reverse word of a lower direction
    log_order_case("a failure at the west input, a bad reverse word at the north output", 1, west, north,
                   32'h0002_0061, 32'(`MAR_DIR_WEST) << 16);
  endtask

  // Hold the east input of the centre node bad for a run of words. Requests come at the first bad
  // word and every 16 cycles while the wait lasts, and a run that ends before a timeout is ended
  // by the next good idle word. A failure raised by a timeout arrives with the bad word of that
  // cycle, so with the log already holding the first word, COUNT is the number of words, less
  // one, plus one for the failure.
  task failure_count_case(int threshold, int words);
    int x = env.mesh_x / 2;
    int y = env.mesh_y / 2;
    int centre = env.node(x, y);
    int link = mar_link_fault::index(x, y, `MAR_DIR_EAST);
    int requests = 1 + (words - 1) / 16;
    bit failure = requests >= threshold;
    bit [31:0] status = {16'(failure ? words : words - 1), 9'd0, failure, `MAR_ERR_TYPE_FWD_WORD, 4'h1};
    string what = $sformatf("FAIL_THRESH %0d, %0d bad words at the east input", threshold, words);
    bit [31:0] counted_before[4];
    int expected[4] = '{0, 0, 0, 0};
    bit [31:0] data;
    string outcome = "no failure";
    expected[`MAR_DIR_EAST] = requests;
    if (failure) outcome = "a failure";
    env.progress($sformatf("%s: %0d requests and %s expected", what, requests, outcome));
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'(threshold), 0, "FAIL_THRESH");
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    snapshot_counts(centre, counted_before);
    @(negedge env.resets.mesh_clk);
    for (int cycle = 0; cycle < words; cycle++) mar_link_fault::script_forward(link, cycle, bad_forward());
    env.mesh_cycles(words + 30);
    if (!mar_link_fault::scripts_done()) mar_log::error($sformatf("%s: the scripted words were not all sent", what));

    expect_log(centre, status, 32'(`MAR_DIR_EAST) << 16, what);
    expect_requests(centre, counted_before, expected, what);
    read_checked(centre, `MAR_REG_LINK_STATUS, data);
    if (data != 0) mar_log::error($sformatf("%s: LINK_STATUS 0x%08h after the run, expected 0", what, data));
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'(`MAR_LINK_FAIL_RESET), 0, "FAIL_THRESH");
  endtask

  task failure_from_later_word();
    failure_count_case(2, 16);
    failure_count_case(2, 17);
    failure_count_case(3, 32);
    failure_count_case(3, 33);
  endtask
  // An AXI error and a link failure that meet the empty log of the centre node. The decode
  // error of a read from the centre's own tile lands at the centre, and a bad forward word at its
  // east input raises a failure at FAIL_THRESH 1. Two errors arrive in one cycle when each alone
  // would first read back in the same cycle, so the test first finds that cycle for each alone.
  localparam bit [39:0] UNMAPPED_ADDRESS = 40'h30_0000_1230;
  localparam bit [7:0] COLLISION_ID = 8'h2C;

  // Read ERR_STATUS back to back with access phases in cycles first, first + 2 and so on, counted
  // from the cycle in which the caller stands, and give the first cycle that reads VALID
  task poll_valid(int tile, int first, int last, output int seen);
    virtual mar_apb_if port = env.apbs[tile].vif;
    bit [31:0] data;
    bit error;
    seen = -1;
    env.apbs[tile].busy.get();
    env.mesh_cycles(first - 2);
    for (int cycle = first; cycle <= last && seen < 0; cycle += 2) begin
      tests.raw_setup(port, 0, `MAR_REG_ERR_STATUS, 0);
      tests.raw_access(port, data, error);
      if (data[0] === 1'b1) seen = cycle;
    end
    tests.raw_idle(port);
    env.apbs[tile].busy.put();
  endtask

  // Give the cycle in which the response flit of the decode error leaves the centre router on
  // its ejection link, counted like the polls
  task watch_landing(int tile, output int landed);
    longint start = mar_probe::out_flits[tile][0][1];
    landed = -1;
    for (int cycle = 1; cycle <= 300 && landed < 0; cycle++) begin
      @(negedge env.resets.mesh_clk);
      if (mar_probe::out_flits[tile][0][1] > start) landed = cycle;
    end
  endtask

  // Offer the decode error, the bad word in a given cycle, or both, from an empty log. Cycles
  // are counted from the falling edge on which the stimulus is set.
  task collision_run(bit with_axi, int link_cycle, int poll_first, int poll_last, output int landed,
                     output int seen);
    int centre = env.node(env.mesh_x / 2, env.mesh_y / 2);
    int link = mar_link_fault::index(env.mesh_x / 2, env.mesh_y / 2, `MAR_DIR_EAST);
    mar_axi_txn txn;
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    env.mesh_cycles(4);
    @(negedge env.resets.mesh_clk);
    if (link_cycle > 0) mar_link_fault::script_forward(link, link_cycle - 1, bad_forward());
    if (with_axi) begin
      txn = tests.make(0, COLLISION_ID, UNMAPPED_ADDRESS, 0, 4);
      env.managers[centre].submit(txn);
    end
    landed = -1;
    fork
      if (with_axi) watch_landing(centre, landed);
      poll_valid(centre, poll_first, poll_last, seen);
    join
    if (with_axi) tests.wait_done(txn);
    env.mesh_cycles(20);
  endtask

  // Find the first cycle in which a lone error reads back, from two runs whose polls are a cycle apart
  task first_visible(bit with_axi, int link_cycle, string what, output int visible, output int landed);
    int seen[2];
    int landings[2];
    string stimulus;
    for (int phase = 0; phase < 2; phase++)
      collision_run(with_axi, link_cycle, 2 + phase, 200, landings[phase], seen[phase]);
    stimulus = $sformatf("bad word in cycle %0d", link_cycle);
    visible = seen[0] < seen[1] ? seen[0] : seen[1];
    landed = landings[0];
    if (with_axi) stimulus = $sformatf("landed in cycle %0d", landed);
    env.progress($sformatf("%s alone: %s, first read back in cycle %0d (polls saw cycles %0d and %0d)", what, stimulus,
                           visible, seen[0], seen[1]));
    if (seen[0] < 0 || seen[1] < 0 || (seen[0] - seen[1] != 1 && seen[1] - seen[0] != 1))
      mar_log::error($sformatf("%s alone: polls saw VALID first in cycles %0d and %0d, expected two cycles one apart",
                               what, seen[0], seen[1]));
    if (with_axi && landings[0] != landings[1])
      mar_log::error($sformatf("%s alone: the response landed in cycles %0d and %0d of two equal runs", what,
                               landings[0], landings[1]));
  endtask

  // Compare the whole log with the entry the capture order gives
  task expect_collision_log(bit axi_first, string what);
    int centre = env.node(env.mesh_x / 2, env.mesh_y / 2);
    bit [31:0] expected[4];
    bit [11:0] offsets[4] = '{`MAR_REG_ERR_STATUS, `MAR_REG_ERR_ADDR_LO, `MAR_REG_ERR_ADDR_HI, `MAR_REG_ERR_INFO};
    bit [31:0] data;
    if (axi_first) expected = '{32'h0002_0047, UNMAPPED_ADDRESS[31:0], 32'(UNMAPPED_ADDRESS[39:32]),
                                (32'(centre) << 8) | 32'(COLLISION_ID)};
    else expected = '{32'h0002_0061, 0, 0, 32'(`MAR_DIR_EAST) << 16};
    foreach (offsets[index]) begin
      read_checked(centre, offsets[index], data);
      if (index == 0) env.progress($sformatf("%s: ERR_STATUS 0x%08h", what, data));
      if (data != expected[index])
        mar_log::error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h for the %s entry", what,
                                 offsets[index], data, expected[index], axi_first ? "AXI" : "link failure"));
    end
  endtask

  task log_order_axi_and_link();
    int centre = env.node(env.mesh_x / 2, env.mesh_y / 2);
    int axi_visible;
    int axi_landed;
    int link_visible;
    int unused;
    int axi_delay;
    int link_delay;
    int meet;
    int landed;
    int seen;
    int link_cycle = 12;

    write_expect(centre, `MAR_REG_LINK_CTRL, 32'h1, 0, "FAIL_THRESH 1");

    // Time each error alone
    first_visible(1, 0, "decode error", axi_visible, axi_landed);
    first_visible(0, link_cycle, "link failure", link_visible, unused);
    axi_delay = axi_visible - axi_landed;
    link_delay = link_visible - link_cycle;
    meet = axi_landed + axi_delay - link_delay;
    env.progress($sformatf("a decode error reads back %0d cycles after it lands and a failure %0d cycles after its word, so they meet with the word in cycle %0d",
                           axi_delay, link_delay, meet));
    if (meet - 3 < 1) begin
      mar_log::error($sformatf("the meeting cycle %0d leaves no room for the sweep", meet));
      return;
    end

    // Sweep the bad word around the meeting cycle. The AXI response wins the meeting and
    // everything after it, and each event counts once.
    for (int offset = -3; offset <= 3; offset++) begin
      string what = $sformatf("bad word %0d cycles from the meeting", offset);
      collision_run(1, meet + offset, axi_visible + 30, axi_visible + 30, landed, seen);
      if (landed != axi_landed)
        mar_log::error($sformatf("%s: the response landed in cycle %0d, not %0d, so the case was not reached", what,
                                 landed, axi_landed));
      expect_collision_log(offset >= 0, what);
    end
    write_expect(centre, `MAR_REG_ERR_STATUS, 32'h1, 0, "log clear");
    write_expect(centre, `MAR_REG_LINK_CTRL, 32'(`MAR_LINK_FAIL_RESET), 0, "FAIL_THRESH");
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
        mar_link_fault::script_forward(link, 0, two_bits);
        links.push_back(link);
        counts_before.push_back(mar_link_fault::forward_uncorrectable[link]);
      end
      if (reverse[direction_index]) begin
        link = mar_link_fault::index(next_x, next_y, opposite(direction_index));
        mar_link_fault::script_reverse(link, 0, `MAR_REV_W'(two_bits));
        links.push_back(-1 - link);
        counts_before.push_back(mar_link_fault::reverse_uncorrectable[link]);
      end
    end
    @(negedge env.resets.mesh_clk);
    if (!mar_link_fault::scripts_done())
      mar_log::error($sformatf("%s: the flips were not all taken in the next cycle", what));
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

// Register block tests

  // Watch PREADY and the access phases of every APB port
  bit watching_apb = 0;
  longint apb_wait_cycles = 0;
  longint apb_access_cycles = 0;

  task watch_apb(int tile);
    virtual mar_apb_if port = env.apbs[tile].vif;
    while (watching_apb) begin
      @(posedge port.clk);
      if (port.pready !== 1'b1) apb_wait_cycles++;
      if (port.psel === 1'b1 && port.penable === 1'b1) apb_access_cycles++;
    end
  endtask

  // Access a register at a byte address, checked against the model at the word that holds it
  task byte_write(int tile, bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit error;
    bit expected = env.model.register_write(tile, {address[11:2], 2'b00}, data, strobe);
    env.apbs[tile].write(address, data, error, strobe);
    if (error != expected)
      mar_log::error($sformatf("tile %0d APB write at byte 0x%03h = 0x%08h: PSLVERR %0d, expected %0d", tile, address,
                               data, error, expected));
  endtask

  task byte_read(int tile, bit [11:0] address);
    bit [31:0] data;
    bit [31:0] expected;
    bit error;
    bit expect_error;
    env.apbs[tile].read(address, data, error);
    if (!env.model.register_expected(tile, {address[11:2], 2'b00}, expected, expect_error)) return;
    if (data != expected || error != expect_error)
      mar_log::error($sformatf("tile %0d APB read at byte 0x%03h: 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d", tile,
                               address, data, error, expected, expect_error));
  endtask

  // Read STATUS and compare the fields named in the mask
  task check_status(int tile, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] status;
    bit error;
    env.apbs[tile].read(`MAR_REG_STATUS, status, error);
    if ((status & mask) != (expected & mask) || error)
      mar_log::error($sformatf("tile %0d %s: STATUS 0x%08h PSLVERR %0d, expected 0x%08h under mask 0x%08h", tile, what,
                               status, error, expected, mask));
  endtask

  // Present a setup phase on a port, from the next rising edge
  task raw_setup(virtual mar_apb_if port, bit write, bit [11:0] address, bit [31:0] data);
    @(posedge port.clk);
    port.psel <= 1'b1;
    port.penable <= 1'b0;
    port.pwrite <= write;
    port.paddr <= address;
    port.pwdata <= data;
    port.pstrb <= write ? 4'hF : 4'h0;
  endtask

  // Present the access phase and sample the response in the middle of the cycle
  task raw_access(virtual mar_apb_if port, output bit [31:0] rdata, output bit error);
    @(posedge port.clk);
    port.penable <= 1'b1;
    @(negedge port.clk);
    rdata = port.prdata;
    error = port.pslverr;
  endtask

  task raw_idle(virtual mar_apb_if port);
    @(posedge port.clk);
    port.psel <= 1'b0;
    port.penable <= 1'b0;
  endtask

  // Compare one raw access with the model, given its distance in cycles from the arming access
  task check_raw(int tile, bit write, bit [31:0] data, int cycles_after, bit [31:0] rdata, bit error, string what);
    bit [31:0] expected;
    bit expect_error;
    bit arm_reads_one = mar_ref_model::inject_arm_reads(cycles_after);
    if (write) begin
      expect_error = env.model.register_write(tile, `MAR_REG_LINK_INJECT, data, 4'hF, arm_reads_one);
      if (error != expect_error)
        mar_log::error($sformatf("tile %0d %s: write of 0x%08h at t + %0d, PSLVERR %0d, expected %0d", tile, what, data,
                                 cycles_after, error, expect_error));
    end else begin
      void'(env.model.register_expected(tile, `MAR_REG_LINK_INJECT, expected, expect_error));
      expected[0] = arm_reads_one;
      if (rdata != expected || error != expect_error)
        mar_log::error($sformatf("tile %0d %s: LINK_INJECT at t + %0d reads 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d",
                                 tile, what, cycles_after, rdata, error, expected, expect_error));
    end
  endtask

  // Arm LINK_INJECT at access cycle t, then read or write it at t + 2, and at t + 3 after an idle cycle.
  // No flip is enabled, so that no neighbor sees an error.
  task arm_timing(int tile);
    virtual mar_apb_if port = env.apbs[tile].vif;
    bit [31:0] arm = 32'h0000_5011;
    bit [31:0] other = 32'h0000_7020;
    bit [31:0] rdata;
    bit error;

    env.progress($sformatf("tile %0d: LINK_INJECT accessed 2 and 3 cycles after ARM", tile));
    env.apbs[tile].busy.get();

    // Read back to back at t + 2, then at t + 4
    raw_setup(port, 1, `MAR_REG_LINK_INJECT, arm);
    raw_access(port, rdata, error);
    check_raw(tile, 1, arm, 0, rdata, error, "arming write");
    raw_setup(port, 0, `MAR_REG_LINK_INJECT, 0);
    raw_access(port, rdata, error);
    check_raw(tile, 0, 0, 2, rdata, error, "read back to back");
    raw_setup(port, 0, `MAR_REG_LINK_INJECT, 0);
    raw_access(port, rdata, error);
    check_raw(tile, 0, 0, 4, rdata, error, "second read back to back");

    // Write back to back at t + 2, which is refused, then read at t + 4
    raw_setup(port, 1, `MAR_REG_LINK_INJECT, arm);
    raw_access(port, rdata, error);
    check_raw(tile, 1, arm, 0, rdata, error, "arming write");
    raw_setup(port, 1, `MAR_REG_LINK_INJECT, other);
    raw_access(port, rdata, error);
    check_raw(tile, 1, other, 2, rdata, error, "write back to back");
    raw_setup(port, 0, `MAR_REG_LINK_INJECT, 0);
    raw_access(port, rdata, error);
    check_raw(tile, 0, 0, 4, rdata, error, "read after the refused write");

    // Read at t + 3 after one idle cycle
    raw_setup(port, 1, `MAR_REG_LINK_INJECT, arm);
    raw_access(port, rdata, error);
    check_raw(tile, 1, arm, 0, rdata, error, "arming write");
    raw_idle(port);
    raw_setup(port, 0, `MAR_REG_LINK_INJECT, 0);
    raw_access(port, rdata, error);
    check_raw(tile, 0, 0, 3, rdata, error, "read after an idle cycle");

    // Write at t + 3 after one idle cycle, set up while ARM still reads 1, which is taken
    raw_setup(port, 1, `MAR_REG_LINK_INJECT, arm);
    raw_access(port, rdata, error);
    check_raw(tile, 1, arm, 0, rdata, error, "arming write");
    raw_idle(port);
    raw_setup(port, 1, `MAR_REG_LINK_INJECT, other);
    raw_access(port, rdata, error);
    check_raw(tile, 1, other, 3, rdata, error, "write after an idle cycle");
    raw_idle(port);
    env.apbs[tile].busy.put();

    env.read_register(tile, `MAR_REG_LINK_INJECT, rdata);
    env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0);
  endtask

  // Check byte addresses, PPROT, PREADY, refused shifts and writes to a pending change
  task apb_write_rules();
    int far = nodes - 1;
    bit [11:0] refused_shifts[$] = '{`MAR_REG_TILE_SHIFT, `MAR_REG_ILV_SHIFT};
    int refused_values[2][4] = '{'{0, 11, 34, 63}, '{0, 13, 40, 63}};
    mar_axi_txn old_reads[$];
    mar_axi_txn new_txns[$];
    mar_axi_txn txn;
    bit [31:0] status;
    bit error;
    int bursts_before;
    int waited = 0;
    int heads_new = 0;

    watching_apb = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_apb(index);
      join_none
    end

    // Access registers with address bits 1:0 set
    for (int tile = 0; tile < nodes; tile += 4) begin
      env.progress($sformatf("tile %0d: accesses with address bits 1:0 set", tile));
      for (int low = 1; low < 4; low++) begin
        byte_write(tile, `MAR_REG_THRESH | 12'(low), 32'(4 + low));
        byte_read(tile, `MAR_REG_THRESH | 12'(3 - low));
        byte_read(tile, `MAR_REG_NODE | 12'(low));
        byte_write(tile, `MAR_REG_ID | 12'(low), 32'h0);
        byte_read(tile, `MAR_REG_ID | 12'(low));
        byte_read(tile, 12'h014 | 12'(low));
        byte_write(tile, 12'h0BC | 12'(low), 32'hFFFF_FFFF);
        byte_write(tile, `MAR_REG_LINK_CTRL | 12'(low), 32'(low));
        byte_read(tile, `MAR_REG_LINK_CTRL | 12'(3 - low));
        byte_write(tile, `MAR_REG_QOS_CTRL | 12'(low), 32'h0000_0C00 | 32'(low), 4'b0010);
        byte_read(tile, `MAR_REG_QOS_CTRL | 12'(low));
        byte_read(tile, `MAR_REG_CNT_CTRL | 12'(low));
      end
      byte_write(tile, `MAR_REG_THRESH, 32'(`MAR_THRESH_RESET));
      byte_write(tile, `MAR_REG_LINK_CTRL, 32'(`MAR_LINK_FAIL_RESET));

      // Refuse every shift outside its range, with and without PPROT
      env.progress($sformatf("tile %0d: shifts out of range, PPROT set", tile));
      foreach (refused_shifts[which]) begin
        foreach (refused_values[which][index]) begin
          env.apbs[tile].vif.pprot = 3'(index * 3 + 1);
          env.write_register(tile, refused_shifts[which], 32'(refused_values[which][index]));
          env.read_register(tile, refused_shifts[which], status);
        end
      end
      env.apbs[tile].vif.pprot = 3'b111;
      env.write_register(tile, `MAR_REG_ILV_SHIFT, 32'h0000_0128, 4'b0001);
      env.write_register(tile, `MAR_REG_THRESH, 32'd7);
      env.read_register(tile, `MAR_REG_THRESH, status);
      env.write_register(tile, `MAR_REG_THRESH, 32'(`MAR_THRESH_RESET));
      env.apbs[tile].vif.pprot = 3'b000;
    end

    // Access LINK_INJECT back to back while ARM is set
    for (int tile = 0; tile < nodes; tile += 4) arm_timing(tile);

    // Hold two reads of tile 0 at a slow memory, so that tile 0 stays busy while its change is written
    env.progress($sformatf("tile 0 reads a slow tile %0d, then writes a map and mode change twice", far));
    env.memories[far].latency = 1500;
    bursts_before = env.memories[far].read_bursts;
    for (int index = 0; index < 2; index++) begin
      txn = make(0, 8'h40 + 8'(index), mar_ref_model::tile_address(far, 40'h3_0000 + 40'(index) * 40'h100), 15, 4);
      env.managers[0].submit(txn);
      old_reads.push_back(txn);
    end
    while (env.memories[far].read_bursts - bursts_before < 2 && waited < 2000) begin
      env.mesh_cycles(10);
      waited += 10;
    end
    mar_probe::clear_head_log();
    mar_probe::head_log_on = 1;

    // Write the map and mode twice while pending, the second value replacing the first, and refuse one
    env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h04);
    env.write_register(0, `MAR_REG_CTRL, 32'h21);
    check_status(0, 32'h1, 32'h3, "after the first map write with reads outstanding");
    env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h08);
    env.write_register(0, `MAR_REG_CTRL, 32'h31);
    env.write_register(0, `MAR_REG_TILE_SHIFT, 32'd11);
    env.write_register(0, `MAR_REG_CTRL, 32'h33);
    env.read_register(0, `MAR_REG_TILE_BASE_HI, status);
    env.read_register(0, `MAR_REG_TILE_SHIFT, status);
    env.read_register(0, `MAR_REG_CTRL, status);
    env.apbs[0].read(`MAR_REG_STATUS, status, error);
    if (!status[0] || status[1] || old_reads[1].done)
      mar_log::error($sformatf("STATUS 0x%08h after the second writes, with %0d of 2 reads answered: the change was not pending, so the case was not reached",
                               status, int'(old_reads[0].done) + int'(old_reads[1].done)));

    // Offer requests under the new map, which the model decodes from now on
    env.model.apply_pending(0);
    new_txns.push_back(make(0, 8'h48, 40'h08_0000_0000 | mar_ref_model::tile_address(2, 40'h3_1000), 3, 4));
    new_txns.push_back(make(1, 8'h49, 40'h08_0000_0000 | mar_ref_model::tile_address(1, 40'h3_2000), 3, 4));
    new_txns.push_back(make(0, 8'h4A, 40'h04_0000_0000 | mar_ref_model::tile_address(2, 40'h3_1000), 3, 4));
    new_txns.push_back(make(0, 8'h4B, mar_ref_model::tile_address(2, 40'h3_1000), 3, 4));
    foreach (new_txns[index]) env.managers[0].submit(new_txns[index]);
    env.wait_change_applied(0);
    foreach (new_txns[index]) wait_done(new_txns[index]);
    foreach (old_reads[index]) wait_done(old_reads[index]);
    env.mesh_cycles(20);
    check_status(0, 32'h2, 32'h7, "with the change applied and nothing outstanding");
    mar_probe::head_log_on = 0;

    // Expect the second values in force, and the new mode in every head offered while pending
    foreach (new_txns[index]) begin
      bit [1:0] expected = index < 2 ? `MAR_RESP_OKAY : `MAR_RESP_DECERR;
      bit [1:0] seen = new_txns[index].write ? new_txns[index].bresp :
          (new_txns[index].rresp.size() > 0 ? new_txns[index].rresp[0] : 2'bxx);
      if (!new_txns[index].done || seen !== expected)
        mar_log::error($sformatf("%s offered while the change was pending: response %0d, expected %0d under the second values",
                                 new_txns[index].describe(), seen, expected));
    end
    foreach (mar_probe::injected_heads[0][index]) begin
      mar_packet_t head = mar_probe::injected_heads[0][index];
      if (head.kind != `MAR_PKT_RD_REQ && head.kind != `MAR_PKT_WR_REQ) continue;
      if (head.axi_id >= 'h48 && head.axi_id <= 'h4B) begin
        heads_new++;
        if (head.mode != `MAR_MODE_OE || head.path != 0)
          mar_log::error($sformatf("request head of ID 0x%02h offered while pending: MODE %0d PATH %0d, expected the new odd-even mode",
                                   head.axi_id, head.mode, head.path));
      end
    end
    if (heads_new == 0) mar_log::error("no request head of the requests offered while pending was logged");
    env.progress($sformatf("%0d request heads offered while pending left in odd-even mode", heads_new));

    // Restore the reset map and mode
    env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h0);
    env.write_register(0, `MAR_REG_CTRL, 32'h32);
    env.wait_change_applied(0);
    env.memories[far].latency = 40;

    watching_apb = 0;
    env.mesh_cycles(2);
    env.progress($sformatf("%0d APB access phases seen, %0d port cycles with PREADY low", apb_access_cycles,
                           apb_wait_cycles));
    if (apb_wait_cycles != 0) mar_log::error($sformatf("PREADY low in %0d port cycles", apb_wait_cycles));
    if (apb_access_cycles < 100) mar_log::error("fewer than 100 APB access phases seen, so PREADY was hardly checked");
  endtask

  // Check that irq follows VALID and IRQ_ENABLE.ERR of one tile over a number of cycles
  task check_irq_level(int tile, bit expected, int cycles, string what);
    int wrong = 0;
    env.mesh_cycles(2);
    repeat (cycles) begin
      if (env.resets.irq[tile] !== expected) wrong++;
      for (int other = 0; other < nodes; other++)
        if (other != tile && env.resets.irq[other] !== 1'b0) wrong++;
      env.mesh_cycles(1);
    end
    if (wrong != 0)
      mar_log::error($sformatf("%s: irq of tile %0d not held at %0d, or another tile's irq high, in %0d of %0d cycles", what,
                               tile, expected, wrong, cycles));
  endtask

  // Check writes to ERR_STATUS that must not clear the log, and irq against IRQ_ENABLE
  task error_log_clear_irq();
    bit [39:0] first_addr = 40'h30_0000_1230;
    bit [39:0] second_addr = 40'h31_0000_4560;
    bit [31:0] status;
    bit error;

    env.progress("decode error on tile 0 with IRQ_ENABLE clear");
    transfer(0, make(1, 8'h3A, first_addr, 0, 4));
    check_error_log("first error", `MAR_RESP_DECERR, 1, first_addr, 8'h3A, 0, 0);
    check_irq_level(0, 0, 40, "error captured, IRQ_ENABLE 0");

    env.progress("irq follows IRQ_ENABLE while the log holds an error");
    env.write_register(0, `MAR_REG_IRQ_ENABLE, 32'h1);
    check_irq_level(0, 1, 40, "IRQ_ENABLE set after the error");
    env.write_register(0, `MAR_REG_IRQ_ENABLE, 32'h0);
    check_irq_level(0, 0, 20, "IRQ_ENABLE cleared with the error kept");
    env.write_register(0, `MAR_REG_IRQ_ENABLE, 32'h1);
    check_irq_level(0, 1, 20, "IRQ_ENABLE set again");

    env.progress("writes that leave VALID clear or miss its byte lane");
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h0);
    check_error_log("after a write of 0", `MAR_RESP_DECERR, 1, first_addr, 8'h3A, 0, 0);
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h0000_0001, 4'b1110);
    check_error_log("after a write of 1 without byte lane 0", `MAR_RESP_DECERR, 1, first_addr, 8'h3A, 0, 0);
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h0000_0100, 4'b0010);
    check_error_log("after a write of 1 to bit 8", `MAR_RESP_DECERR, 1, first_addr, 8'h3A, 0, 0);
    check_irq_level(0, 1, 20, "log kept through the writes");

    env.progress("second error, then a clear through byte lane 0 alone");
    transfer(0, make(0, 8'h3B, second_addr, 1, 4));
    check_error_log("second error", `MAR_RESP_DECERR, 1, first_addr, 8'h3A, 0, 1);
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h0000_0001, 4'b0001);
    env.apbs[0].read(`MAR_REG_ERR_STATUS, status, error);
    if (status != 0) mar_log::error($sformatf("ERR_STATUS 0x%08h after a clear through byte lane 0", status));
    check_irq_level(0, 0, 20, "log cleared with IRQ_ENABLE set");

    env.progress("a new error after the clear is captured as the first");
    transfer(0, make(0, 8'h3C, second_addr, 1, 4));
    check_error_log("error after the clear", `MAR_RESP_DECERR, 0, second_addr, 8'h3C, 0, 0);
    check_irq_level(0, 1, 20, "new error with IRQ_ENABLE set");
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h1);
    env.write_register(0, `MAR_REG_IRQ_ENABLE, 32'h0);
    check_irq_level(0, 0, 10, "log cleared at the end");
  endtask

  // Name the offsets of the eight counters
  bit [11:0] counter_offsets[8] = '{`MAR_REG_INJ_FLITS_REQ, `MAR_REG_INJ_FLITS_RSP, `MAR_REG_EJ_FLITS_REQ,
                                    `MAR_REG_EJ_FLITS_RSP, `MAR_REG_INJ_PKTS_REQ, `MAR_REG_INJ_PKTS_RSP,
                                    `MAR_REG_EJ_PKTS_REQ, `MAR_REG_EJ_PKTS_RSP};

  // Give the link probe's count behind one counter
  function longint probe_count(int tile, int index);
    case (index)
      0: return mar_probe::in_flits[tile][0][0];
      1: return mar_probe::in_flits[tile][0][1];
      2: return mar_probe::out_flits[tile][0][0];
      3: return mar_probe::out_flits[tile][0][1];
      4: return mar_probe::in_heads[tile][0][0];
      5: return mar_probe::in_heads[tile][0][1];
      6: return mar_probe::out_heads[tile][0][0];
      default: return mar_probe::out_heads[tile][0][1];
    endcase
  endfunction

  // Read the eight counters of a tile against the probe counts less a base, and count the nonzero ones
  task check_counters(int tile, longint base[8], string what, output int nonzero);
    bit [31:0] data;
    bit error;
    nonzero = 0;
    foreach (counter_offsets[index]) begin
      env.apbs[tile].read(counter_offsets[index], data, error);
      if (data != 32'(probe_count(tile, index) - base[index]) || error)
        mar_log::error($sformatf("tile %0d %s: counter 0x%03h reads %0d PSLVERR %0d, expected %0d", tile, what,
                                 counter_offsets[index], data, error, probe_count(tile, index) - base[index]));
      if (data != 0) nonzero++;
    end
  endtask

  // Read and write the neighbor from every tile, then drain
  task neighbor_traffic(bit [39:0] offset);
    bit idle;
    for (int tile = 0; tile < nodes; tile++) begin
      int dest = (tile + 1) % nodes;
      env.managers[tile].submit(make(1, 8'h60, mar_ref_model::tile_address(dest, offset + 40'(tile) * 40'h400), 31, 4));
      env.managers[tile].submit(make(0, 8'h61, mar_ref_model::tile_address(dest, offset + 40'(tile) * 40'h400), 31, 4));
      env.managers[tile].submit(make(0, 8'h62, mar_ref_model::tile_address(dest, offset + 40'(tile) * 40'h400), 0, 4));
    end
    env.wait_idle(idle_limit, idle);
    env.mesh_cycles(50);
  endtask

  // Check CNT_CTRL writes that must not clear, a clear per tile, and a mesh reset of the live registers
  task counter_clear();
    int kept = nodes / 2;
    longint zero[8] = '{default: 0};
    longint base[64][8];
    int nonzero;
    int all_nonzero = 0;
    bit [31:0] data;
    bit error;

    env.progress("every tile reads and writes its neighbor");
    neighbor_traffic(40'h4_0000);
    for (int tile = 0; tile < nodes; tile++) begin
      check_counters(tile, zero, "after the first traffic", nonzero);
      if (nonzero == 8) all_nonzero++;
    end
    if (all_nonzero != nodes)
      mar_log::error($sformatf("only %0d tiles have all eight counters above 0, so a clear would not be seen", all_nonzero));

    env.progress("CNT_CTRL writes without CLEAR, or without its byte lane");
    for (int tile = 0; tile < nodes; tile++) begin
      env.write_register(tile, `MAR_REG_CNT_CTRL, 32'h0);
      env.write_register(tile, `MAR_REG_CNT_CTRL, 32'hFFFF_FFFE);
      env.write_register(tile, `MAR_REG_CNT_CTRL, 32'h1, 4'b1110);
    end
    env.mesh_cycles(4);
    for (int tile = 0; tile < nodes; tile++) check_counters(tile, zero, "after writes without CLEAR", nonzero);

    env.progress($sformatf("CLEAR on every tile but tile %0d", kept));
    for (int tile = 0; tile < nodes; tile++) begin
      if (tile != kept) env.write_register(tile, `MAR_REG_CNT_CTRL, 32'h1, 4'b0001);
      foreach (counter_offsets[index]) base[tile][index] = tile == kept ? 0 : probe_count(tile, index);
    end
    env.mesh_cycles(4);
    for (int tile = 0; tile < nodes; tile++) check_counters(tile, base[tile], "after the clear", nonzero);

    env.progress("the counters count on from the clear");
    neighbor_traffic(40'h5_0000);
    for (int tile = 0; tile < nodes; tile++) check_counters(tile, base[tile], "after the second traffic", nonzero);

    // Log an error, so that the mesh reset has an error log to clear
    transfer(0, make(1, 8'h63, 40'h30_0000_2340, 0, 4));
    check_error_log("before the mesh reset", `MAR_RESP_DECERR, 1, 40'h30_0000_2340, 8'h63, 0, 0);

    env.progress("mesh reset alone with the mesh idle");
    env.reset_mesh(40);
    env.mesh_cycles(20);
    for (int tile = 0; tile < nodes; tile++) begin
      foreach (counter_offsets[index]) begin
        env.apbs[tile].read(counter_offsets[index], data, error);
        if (data != 0) mar_log::error($sformatf("tile %0d counter 0x%03h reads %0d after a mesh reset", tile,
                                                counter_offsets[index], data));
      end
      for (int offset = `MAR_REG_ERR_STATUS; offset <= `MAR_REG_ERR_INFO; offset += 4) begin
        env.apbs[tile].read(12'(offset), data, error);
        if (data != 0) mar_log::error($sformatf("tile %0d register 0x%03h reads 0x%08h after a mesh reset", tile, offset, data));
      end
      check_status(tile, 32'h2, 32'h7, "after a mesh reset alone");
    end
  endtask

  // Count the data flits that tile 0 has issued in one direction, a read counted by its response
  function longint issued_flits(bit write);
    if (write) return mar_probe::in_flits[0][0][0] - mar_probe::in_heads[0][0][0];
    return 8 * mar_probe::in_heads[0][0][0];
  endfunction

  // Offer eight 256-byte bursts and count the data flits issued over a window
  task regulated_phase(bit write, int dest, bit [39:0] base, int window, output longint flits);
    longint start = issued_flits(write);
    for (int block = 0; block < 8; block++)
      env.managers[0].submit(make(write, 8'h70 + 8'(block % 4), mar_ref_model::tile_address(dest, base + 40'(block) * 256), 15, 4));
    env.mesh_cycles(window);
    flits = issued_flits(write) - start;
  endtask

  // Let the rest of a phase through with the regulator disabled
  task release_regulator(bit [11:0] offset, int depth, int rate);
    bit idle;
    env.write_register(0, offset, {4'd0, 12'(depth), 8'(rate), 7'd0, 1'b0});
    env.wait_idle(idle_limit, idle);
    env.mesh_cycles(50);
  endtask

  // Compare the flits of one phase with a full bucket of DEPTH and the token bound
  function void check_bucket(string what, longint flits, int depth, int window);
    real allowed = depth + 8 + real'(window) / 256.0;
    env.progress($sformatf("%s: %0d data flits in %0d cycles, from %0d to %0.1f allowed", what, flits, window, depth,
                           allowed));
    if (flits < depth)
      mar_log::error($sformatf("%s: %0d data flits in %0d cycles, a full bucket of DEPTH %0d lets at least %0d through",
                               what, flits, window, depth, depth));
    if (flits > allowed)
      mar_log::error($sformatf("%s: %0d data flits in %0d cycles, at most %0.1f allowed", what, flits, window, allowed));
  endfunction

  // Check the refill on EN rising, and the bucket held at DEPTH while idle, at RATE 1 in both directions
  task regulator_refill();
    int far = nodes - 1;
    int window = 1200;
    longint flits;
    bit [11:0] offsets[2] = '{`MAR_REG_RD_REGULATOR, `MAR_REG_WR_REGULATOR};
    string names[2] = '{"RD_REGULATOR", "WR_REGULATOR"};

    for (int write = 1; write >= 0; write--) begin
      bit [11:0] offset = offsets[write];

      // Raise EN from its reset value, so the bucket starts full
      env.progress($sformatf("%s: EN 1, RATE 1, DEPTH 32", names[write]));
      env.write_register(0, offset, {4'd0, 12'd32, 8'd1, 7'd0, 1'b1});
      regulated_phase(write, far, 40'h6_0000, window, flits);
      check_bucket($sformatf("%s first enable", names[write]), flits, 32, window);
      release_regulator(offset, 32, 1);

      // Raise EN again after the bucket was spent
      env.progress($sformatf("%s: EN 0, then 1 again", names[write]));
      env.write_register(0, offset, {4'd0, 12'd32, 8'd1, 7'd0, 1'b1});
      regulated_phase(write, far, 40'h6_1000, window, flits);
      check_bucket($sformatf("%s second enable", names[write]), flits, 32, window);
      release_regulator(offset, 32, 1);
    end

    // Fill at RATE 0xFF for 1,500 idle cycles, then drop RATE to 1 with EN held at 1
    env.progress("WR_REGULATOR: DEPTH 16 at RATE 0xFF for 1500 idle cycles, then RATE 1");
    env.write_register(0, `MAR_REG_WR_REGULATOR, {4'd0, 12'd16, 8'hFF, 7'd0, 1'b1});
    env.mesh_cycles(1500);
    env.write_register(0, `MAR_REG_WR_REGULATOR, {4'd0, 12'd16, 8'd1, 7'd0, 1'b1});
    regulated_phase(1, far, 40'h6_2000, window, flits);
    check_bucket("WR_REGULATOR after idle at RATE 0xFF", flits, 16, window);
    release_regulator(`MAR_REG_WR_REGULATOR, 64, 'h40);
    env.write_register(0, `MAR_REG_RD_REGULATOR, 32'h0040_4000);
  endtask

  // Count the read bursts or AWs that the memories of every tile but tile 0 have taken
  function int bursts_at_memories(bit write);
    int count = 0;
    for (int tile = 1; tile < nodes; tile++)
      count += write ? env.memories[tile].aw_accepted : env.memories[tile].read_bursts;
    return count;
  endfunction

  // Log the cycle of every class-0 head on the injection link of tile 0
  bit logging_heads = 0;
  longint head_cycles[$];

  task log_request_heads();
    longint seen = mar_probe::in_heads[0][0][0];
    while (logging_heads) begin
      env.mesh_cycles(1);
      while (mar_probe::in_heads[0][0][0] > seen) begin
        head_cycles.push_back(mar_probe::mesh_cycle);
        seen++;
      end
    end
  endtask

  // Enable a regulator together with a larger DEPTH and offer twelve 256-byte bursts at once.
  // The bucket refills to the new DEPTH of 64 flits, which eight packets of 8 data flits
  // empty. It then gains RATE 1 unit of 1/256 flit per cycle from the first charge, so a ninth
  // packet can issue no earlier than 256 cycles after the first, and the token bound over the
  // window allows DEPTH + 8 + T * RATE / 256 flits, which is nine packets in 400 cycles.
  task regulator_new_depth_phase(bit write, bit [11:0] offset, string name, bit [39:0] base);
    int window = 400;
    int depth = 64;
    int packet_flits = 8;
    real allowed = depth + 8 + real'(window) / 256.0;
    int least = depth / packet_flits;
    int most = int'($floor(allowed)) / packet_flits;
    // Allow eight cycles for a later head to reach the link sooner after its issue than the first
    int earliest_ninth = 256 - 8;
    int count_before;
    int reached;
    bit idle;

    env.progress($sformatf("%s = 0x00080100 (EN 0, RATE 1, DEPTH 8)", name));
    env.write_register(0, offset, 32'h0008_0100);
    env.progress($sformatf("%s = 0x00400101 (EN 1, RATE 1, DEPTH 64) in one write", name));
    env.write_register(0, offset, 32'h0040_0101);

    // Present twelve bursts to the other tiles at once, and count over the window
    count_before = bursts_at_memories(write);
    head_cycles.delete();
    logging_heads = 1;
    fork
      log_request_heads();
    join_none
    for (int block = 0; block < 12; block++) begin
      int dest = 1 + block % (nodes - 1);
      env.managers[0].submit(make(write, 8'h50 + 8'(block), mar_ref_model::tile_address(dest, base + 40'(block) * 256),
                                  15, 4));
    end
    env.mesh_cycles(window);
    reached = bursts_at_memories(write) - count_before;
    logging_heads = 0;
    env.mesh_cycles(1);
    env.progress($sformatf("%s: %0d packets (%0d data flits) reached the memories and %0d left tile 0 in %0d cycles, %0d to %0d expected",
                           name, reached, reached * packet_flits, head_cycles.size(), window, least, most));
    if (head_cycles.size() > 1)
      env.progress($sformatf("%s: request heads on the injection link from cycle %0d to cycle %0d", name,
                             head_cycles[0], head_cycles[$]));

    // Compare with the refilled bucket and the token bound
    if (reached < least)
      mar_log::error($sformatf("%s: %0d packets (%0d data flits) reached the memories in %0d cycles after EN rose with DEPTH 64, expected at least %0d (%0d flits) from the bucket refilled to the new DEPTH",
                               name, reached, reached * packet_flits, window, least, least * packet_flits));
    if (reached > most || head_cycles.size() > most)
      mar_log::error($sformatf("%s: %0d packets reached the memories and %0d left tile 0 in %0d cycles, at most %0d allowed by the bound of %0.1f flits",
                               name, reached, head_cycles.size(), window, most, allowed));
    if (head_cycles.size() > least && head_cycles[least] - head_cycles[0] < earliest_ninth)
      mar_log::error($sformatf("%s: packet %0d left %0d cycles after the first, but the emptied bucket needs 256 cycles at RATE 1 to hold one flit again",
                               name, least + 1, head_cycles[least] - head_cycles[0]));

    // Let the rest through with the regulator disabled, then restore its reset value
    env.write_register(0, offset, 32'h0040_0100);
    env.wait_idle(idle_limit, idle);
    env.write_register(0, offset, 32'h0040_4000);
    env.mesh_cycles(20);
  endtask

  task regulator_new_depth();
    foreach (env.memories[tile]) env.memories[tile].latency = 10;
    regulator_new_depth_phase(0, `MAR_REG_RD_REGULATOR, "RD_REGULATOR", 40'h7_0000);
    regulator_new_depth_phase(1, `MAR_REG_WR_REGULATOR, "WR_REGULATOR", 40'h7_1000);
    foreach (env.memories[tile]) env.memories[tile].latency = 40;
  endtask

  // Drive one APB transfer from the next mesh edge through the driver and hold its access phase
  // until PREADY. A cycle is in the mesh reset when the testbench's copy of the three-stage
  // synchronizer is low in it, and a transfer must not complete in such a cycle.
  task transfer_near_reset(int tile, bit write, bit [11:0] address, bit [31:0] data, string what,
                           output bit error, output bit [31:0] rdata, output bit setup_in_reset,
                           output bit access_in_reset, output bit completed, input bit [3:0] strobe = 4'hF);
    mar_apb_reset_watch watch = new(env.resets, $sformatf("tile %0d %s", tile, what));
    env.apbs[tile].transfer(write, address, data, strobe, 200, watch, rdata, error, completed);
    setup_in_reset = watch.setup_in_reset;
    access_in_reset = watch.access_in_reset;
    if (!completed)
      mar_log::error($sformatf("tile %0d %s: PREADY low for 200 access cycles", tile, what));
  endtask

  // Write THRESH from inside a 40-cycle mesh reset and read it once the node is out of reset
  task apb_held_in_mesh_reset();
    int tile = 0;
    bit error;
    bit [31:0] rdata;
    bit setup_in_reset;
    bit access_in_reset;
    bit completed;
    bit [31:0] value;
    bit read_error;

    env.mesh_cycles(1);
    env.progress("mesh reset asserted for 40 cycles, THRESH = 5 written from cycle 8 of it");
    fork
      env.reset_mesh(40);
      begin
        env.mesh_cycles(7);
        transfer_near_reset(tile, 1, `MAR_REG_THRESH, 32'd5, "write of THRESH = 5 in the mesh reset", error, rdata,
                            setup_in_reset, access_in_reset, completed);
      end
    join
    env.progress($sformatf("write completed %0d with PSLVERR %0d", completed, error));
    if (!setup_in_reset || !access_in_reset)
      mar_log::error($sformatf("setup phase in reset %0d, first access cycle in reset %0d: the write did not start inside the reset as intended",
                               setup_in_reset, access_in_reset));

    // Expect the write performed or refused, never taken with OKAY and lost
    env.mesh_cycles(4);
    env.apbs[tile].read(`MAR_REG_THRESH, value, read_error);
    env.progress($sformatf("THRESH reads 0x%08h after the reset", value));
    if (completed && !error) begin
      if (value != 32'd5 || read_error)
        mar_log::error($sformatf("THRESH reads 0x%08h PSLVERR %0d after a write of 5 that completed with OKAY, expected 0x00000005",
                                 value, read_error));
      void'(env.model.register_write(tile, `MAR_REG_THRESH, 32'd5, 4'hF));
    end else if (value != 32'(`MAR_THRESH_RESET) || read_error) begin
      mar_log::error($sformatf("THRESH reads 0x%08h PSLVERR %0d after a refused write, expected the reset value 0x%08h",
                               value, read_error, `MAR_THRESH_RESET));
    end
    read_all_registers(tile);
  endtask

  // Name the writes of the reset-end test: five the register block must refuse, and THRESH = 5
  bit [11:0] end_offsets[6] = '{`MAR_REG_CTRL, `MAR_REG_LINK_CTRL, `MAR_REG_TILE_SHIFT, `MAR_REG_ID, 12'h3F0,
                                `MAR_REG_THRESH};
  bit [31:0] end_values[6] = '{32'h0000_0033, 32'h0, 32'd63, 32'h1234_5678, 32'hFFFF_FFFF, 32'd5};
  string end_names[6] = '{"CTRL = 0x33 (MODE 3)", "LINK_CTRL = 0 (FAIL_THRESH 0)", "TILE_SHIFT = 63",
                          "ID, read-only", "unmapped 0x3F0", "THRESH = 5"};

  // Reset the mesh for 20 cycles and write with the setup phase k cycles after the last cycle of
  // the reset. The input is released at edge 20, and the synchronizer holds the block in reset
  // through the cycle that ends at edge 23, the third after the release, so k = 0 sets up there.
  task write_at_reset_end(int tile, int index, int k, bit main_case);
    bit error;
    bit [31:0] rdata;
    bit setup_in_reset;
    bit access_in_reset;
    bit completed;
    bit [31:0] value;
    bit [31:0] expected;
    bit [31:0] status;
    bit read_error;
    bit expect_error;
    bit refused_value = index < 5;
    string stored = refused_value ? " with nothing stored" : "";
    string what = $sformatf("write of %s set up at offset %0d from the last reset cycle", end_names[index], k);

    env.mesh_cycles(1);
    fork
      env.reset_mesh(20);
      begin
        env.mesh_cycles(21 + k);
        transfer_near_reset(tile, 1, end_offsets[index], end_values[index], what, error, rdata, setup_in_reset,
                            access_in_reset, completed);
      end
    join

    // Check that the transfer fell where intended
    if (setup_in_reset != (k <= 0) || access_in_reset != (k < 0))
      mar_log::error($sformatf("tile %0d %s: setup phase in reset %0d and first access cycle in reset %0d, expected %0d and %0d, so the case was not reached",
                               tile, what, setup_in_reset, access_in_reset, k <= 0, k < 0));
    if (main_case)
      env.progress($sformatf("%s: completed %0d with PSLVERR %0d", what, completed, error));

    // Expect a refusal for an invalid value, and OKAY for THRESH once set up out of reset
    if (completed && refused_value && !error)
      mar_log::error($sformatf("tile %0d %s: PSLVERR 0, expected 1", tile, what));
    if (completed && !refused_value && k > 0 && error)
      mar_log::error($sformatf("tile %0d %s: PSLVERR 1 out of reset, expected 0", tile, what));
    if (completed && !error) void'(env.model.register_write(tile, end_offsets[index], end_values[index], 4'hF));

    // Read the register back against the model once the block is out of reset
    env.mesh_cycles(4);
    env.apbs[tile].read(end_offsets[index], value, read_error);
    void'(env.model.register_expected(tile, end_offsets[index], expected, expect_error));
    if (value != expected || read_error != expect_error)
      mar_log::error($sformatf("tile %0d %s: 0x%03h reads 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d%s", tile, what,
                               end_offsets[index], value, read_error, expected, expect_error, stored));
    env.apbs[tile].read(`MAR_REG_STATUS, status, read_error);
    if (status[0] != env.model.change_pending[tile])
      mar_log::error($sformatf("tile %0d %s: STATUS 0x%08h, expected CHANGE_PENDING %0d", tile, what, status,
                               env.model.change_pending[tile]));
  endtask

  // Write invalid values with the setup phase in the last cycle of a mesh reset, then sweep the
  // start of the transfer from three cycles before the release to three after the reset
  task apb_write_at_reset_end();
    int tile = 0;
    for (int index = 0; index < 5; index++) begin
      env.progress($sformatf("mesh reset of 20 cycles, then %s set up in its last cycle", end_names[index]));
      write_at_reset_end(tile, index, 0, 1);
    end
    for (int k = -6; k <= 3; k++) begin
      env.progress($sformatf("sweep: the six writes set up at offset %0d from the last reset cycle", k));
      for (int index = 0; index < 6; index++) write_at_reset_end(tile, index, k, 0);
    end
    read_all_registers(tile);
  endtask

  // Offer twelve 256-byte bursts from tile 0 at once and count the request heads that leave it
  // over a window
  task offer_and_count(bit write, bit [39:0] base, int window, output int heads);
    head_cycles.delete();
    logging_heads = 1;
    fork
      log_request_heads();
    join_none
    for (int block = 0; block < 12; block++) begin
      int dest = 1 + block % (nodes - 1);
      env.managers[0].submit(make(write, 8'h50 + 8'(block), mar_ref_model::tile_address(dest, base + 40'(block) * 256),
                                  15, 4));
    end
    env.mesh_cycles(window);
    logging_heads = 0;
    env.mesh_cycles(1);
    heads = head_cycles.size();
  endtask

  // Spend a bucket refilled to DEPTH 8 with one packet of 8 data flits, so that it holds
  // less than one flit for the next 200 cycles at RATE 1
  task spend_bucket(bit write, bit [11:0] offset, bit [39:0] base);
    int heads_before = mar_probe::in_heads[0][0][0];
    env.write_register(0, offset, 32'h0008_0101);
    env.managers[0].submit(make(write, 8'h5F, mar_ref_model::tile_address(1, base), 15, 4));
    env.mesh_cycles(60);
    if (mar_probe::in_heads[0][0][0] - heads_before != 1)
      mar_log::error($sformatf("%0d request heads left tile 0 to spend the bucket, expected 1",
                               mar_probe::in_heads[0][0][0] - heads_before));
  endtask

  task release_regulator_to(bit [11:0] offset, bit [31:0] value);
    bit idle;
    env.write_register(0, offset, value);
    env.wait_idle(idle_limit, idle);
    env.mesh_cycles(20);
  endtask

  // Check heads against a range, and report the case
  function void check_heads(string what, int heads, int least, int most, int window);
    env.progress($sformatf("%s: %0d request heads left tile 0 in %0d cycles, %0d to %0d expected", what, heads, window,
                           least, most));
    if (heads < least || heads > most)
      mar_log::error($sformatf("%s: %0d request heads left tile 0 in %0d cycles, expected %0d to %0d", what, heads,
                               window, least, most));
  endfunction

  // Change a regulator while it stays enabled, and disable and enable it in consecutive writes.
  // The token bound allows DEPTH + 8 + T * RATE / 256 data flits over T cycles, and each packet
  // carries 8. Only a rise of EN refills the bucket.
  task regulator_live_phase(bit write, bit [11:0] offset, string name, bit [39:0] base);
    int window = 400;
    int heads;

    // Lower DEPTH from a full bucket of 64 to 8, which allows two packets in the window
    env.progress($sformatf("%s: EN 1 with DEPTH 64, then DEPTH 8 with EN held at 1", name));
    env.write_register(0, offset, 32'h0040_0101);
    env.mesh_cycles(20);
    env.write_register(0, offset, 32'h0008_0101);
    offer_and_count(write, base, window, heads);
    check_heads($sformatf("%s DEPTH lowered to 8 while enabled", name), heads, 1, 2, window);
    release_regulator_to(offset, 32'h0008_0100);

    // Raise DEPTH with EN held at 1 after the bucket was spent. Without a refill the bucket
    // gains under 2.4 flits by the end of the window, which lets one packet through.
    env.progress($sformatf("%s: bucket spent at DEPTH 8, then DEPTH 64 with EN held at 1", name));
    spend_bucket(write, offset, base + 40'h1000);
    env.write_register(0, offset, 32'h0040_0101);
    offer_and_count(write, base + 40'h2000, window, heads);
    check_heads($sformatf("%s DEPTH raised to 64 while enabled", name), heads, 1, 1, window);
    release_regulator_to(offset, 32'h0008_0100);

    // Clear and set EN in consecutive writes, the second with DEPTH 64, after the bucket was
    // spent. The rise refills it to the new DEPTH, which eight packets empty.
    env.progress($sformatf("%s: bucket spent at DEPTH 8, then EN 0 and EN 1 with DEPTH 64 in consecutive writes", name));
    spend_bucket(write, offset, base + 40'h3000);
    env.write_register(0, offset, 32'h0008_0100);
    env.write_register(0, offset, 32'h0040_0101);
    offer_and_count(write, base + 40'h4000, window, heads);
    check_heads($sformatf("%s EN cleared and set again with DEPTH 64", name), heads, 8, 9, window);
    if (heads > 8 && head_cycles[8] - head_cycles[0] < 256 - 8)
      mar_log::error($sformatf("%s: packet 9 left %0d cycles after the first, but the emptied bucket needs 256 cycles at RATE 1 to hold one flit again",
                               name, head_cycles[8] - head_cycles[0]));
    release_regulator_to(offset, 32'h0040_4000);
  endtask

  task regulator_live_changes();
    foreach (env.memories[tile]) env.memories[tile].latency = 10;
    regulator_live_phase(0, `MAR_REG_RD_REGULATOR, "RD_REGULATOR", 40'h7_8000);
    regulator_live_phase(1, `MAR_REG_WR_REGULATOR, "WR_REGULATOR", 40'h7_C000);
    foreach (env.memories[tile]) env.memories[tile].latency = 40;
  endtask

  // Hold tile 0 in reset around a mesh reset, and write THRESH from inside both. The tile is
  // released inside the mesh reset, or after it, and a write of QOS_CTRL is then made while the
  // tile alone is in reset, which its register block must perform.
  task both_domains_case(bit tile_last);
    int tile = 0;
    int tile_release = tile_last ? 70 : 24;
    bit [31:0] value = tile_last ? 32'd7 : 32'd6;
    bit error;
    bit [31:0] rdata;
    bit setup_in_reset;
    bit access_in_reset;
    bit completed;
    bit [31:0] data;
    string what = $sformatf("write of THRESH = %0d in a reset of both domains", value);
    string release_point = "inside the mesh reset";
    if (tile_last) release_point = "30 cycles after the mesh";

    env.progress($sformatf("tile %0d reset, mesh reset 4 cycles later for 40 cycles, tile released %s", tile,
                           release_point));
    env.assert_tile_reset(tile);
    env.mesh_cycles(4);
    fork
      env.reset_mesh(40);
      begin
        env.mesh_cycles(8);
        transfer_near_reset(tile, 1, `MAR_REG_THRESH, value, what, error, rdata, setup_in_reset, access_in_reset,
                            completed);
        if (!setup_in_reset || !access_in_reset)
          mar_log::error($sformatf("%s: setup phase in reset %0d, first access cycle in reset %0d, so the case was not reached",
                                   what, setup_in_reset, access_in_reset));
        env.progress($sformatf("%s: completed %0d with PSLVERR %0d", what, completed, error));
        if (completed && error) mar_log::error($sformatf("%s: PSLVERR 1 for a valid write", what));
        if (completed && !error) void'(env.model.register_write(tile, `MAR_REG_THRESH, value, 4'hF));
      end
      begin
        env.mesh_cycles(tile_release);
        env.release_tile_reset(tile, "long");
      end
      if (tile_last) begin
        env.mesh_cycles(52);
        if (env.resets.mesh_domain_rst_n !== 1'b1 || env.resets.tile_rst_n[tile] !== 1'b0)
          mar_log::error("the QOS_CTRL write did not start with the tile alone in reset");
        transfer_near_reset(tile, 1, `MAR_REG_QOS_CTRL, 32'h3, "write of QOS_CTRL = 3 in a tile reset alone", error,
                            rdata, setup_in_reset, access_in_reset, completed);
        if (!completed || error)
          mar_log::error($sformatf("tile %0d write of QOS_CTRL in a tile reset alone: completed %0d PSLVERR %0d, expected OKAY",
                                   tile, completed, error));
        if (completed && !error) void'(env.model.register_write(tile, `MAR_REG_QOS_CTRL, 32'h3, 4'hF));
      end
    join

    // Read back against the model, then wait for the tile to leave isolation
    env.read_register(tile, `MAR_REG_THRESH, data);
    env.read_register(tile, `MAR_REG_QOS_CTRL, data);
    env.wait_isolation_end(tile);
    read_all_registers(tile);
  endtask

  task apb_in_both_resets();
    both_domains_case(0);
    both_domains_case(1);
  endtask

  // Name the accesses of the reset-end probe: reads that must be judged, writes whose invalid
  // value lies in the strobed lanes and must be refused, a write whose invalid value lies only
  // in lanes that are not strobed, and two LINK_INJECT writes
  bit edge_writes[11] = '{0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1};
  bit [11:0] edge_offsets[11] = '{12'h3F0, 12'h014, `MAR_REG_CNT_CTRL, `MAR_REG_CTRL, `MAR_REG_ILV_TILES,
                                  `MAR_REG_TILE_SHIFT, `MAR_REG_LINK_CTRL, `MAR_REG_LINK_INJECT, `MAR_REG_LINK_CTRL,
                                  `MAR_REG_LINK_INJECT, `MAR_REG_THRESH};
  bit [31:0] edge_values[11] = '{0, 0, 0, 32'h0000_0003, 32'hC000_0000, 32'h0000_0100, 32'hFFFF_FF00, 32'h0001_3A02,
                                 32'h0000_0300, 32'h0000_0011, 32'h0000_0009};
  bit [3:0] edge_strobes[11] = '{0, 0, 0, 4'b0001, 4'b1000, 4'b0010, 4'b0001, 4'b1111, 4'b0010, 4'b1111, 4'b1111};
  string edge_names[11] = '{"read of unmapped 0x3F0", "read of unmapped 0x014", "read of CNT_CTRL",
                            "write of MODE 3 in lane 0", "write of ILV_TILES.COUNT 3 in lane 3",
                            "write of TILE_SHIFT bit 8 in lane 1", "write of FAIL_THRESH 0 in lane 0",
                            "write of LINK_INJECT with BIT_A 314", "write of LINK_CTRL 0x300 in lane 1 alone",
                            "write of LINK_INJECT with ARM and no flip", "write of THRESH = 9"};

  // Make one access with the setup phase k cycles after the last cycle of a 20-cycle mesh reset,
  // as in write_at_reset_end, and judge it against the model
  task access_at_reset_end(int tile, int index, int k, bit main_case);
    bit error;
    bit [31:0] rdata;
    bit setup_in_reset;
    bit access_in_reset;
    bit completed;
    bit [31:0] value;
    bit [31:0] expected;
    bit read_error;
    bit expect_error;
    string what = $sformatf("%s set up at offset %0d from the last reset cycle", edge_names[index], k);

    env.mesh_cycles(1);
    fork
      env.reset_mesh(20);
      begin
        env.mesh_cycles(21 + k);
        transfer_near_reset(tile, edge_writes[index], edge_offsets[index], edge_values[index], what, error, rdata,
                            setup_in_reset, access_in_reset, completed, edge_strobes[index]);
      end
    join
    if (setup_in_reset != (k <= 0) || access_in_reset != (k < 0))
      mar_log::error($sformatf("tile %0d %s: setup phase in reset %0d and first access cycle in reset %0d, expected %0d and %0d, so the case was not reached",
                               tile, what, setup_in_reset, access_in_reset, k <= 0, k < 0));
    if (main_case) env.progress($sformatf("%s: completed %0d, PRDATA 0x%08h, PSLVERR %0d", what, completed, rdata, error));
    if (!completed) return;

    // Judge the response by the model, which holds the reset values from the end of the reset
    if (edge_writes[index]) begin
      expect_error = env.model.register_write(tile, edge_offsets[index], edge_values[index], edge_strobes[index]);
      if (error != expect_error)
        mar_log::error($sformatf("tile %0d %s: PSLVERR %0d, expected %0d", tile, what, error, expect_error));
      env.mesh_cycles(4);
      env.apbs[tile].read(edge_offsets[index], value, read_error);
      void'(env.model.register_expected(tile, edge_offsets[index], expected, expect_error));
      if (value != expected || read_error != expect_error)
        mar_log::error($sformatf("tile %0d %s: 0x%03h reads 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d", tile, what,
                                 edge_offsets[index], value, read_error, expected, expect_error));
    end else begin
      void'(env.model.register_expected(tile, edge_offsets[index], expected, expect_error));
      if (rdata != expected || error != expect_error)
        mar_log::error($sformatf("tile %0d %s: PRDATA 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d", tile, what, rdata,
                                 error, expected, expect_error));
    end
  endtask

  // Make each access in the last cycle of a mesh reset, then sweep its start from two cycles
  // before that cycle to two after it
  task apb_access_at_reset_end();
    int tile = 0;
    foreach (edge_names[index]) begin
      env.progress($sformatf("mesh reset of 20 cycles, then a %s set up in its last cycle", edge_names[index]));
      access_at_reset_end(tile, index, 0, 1);
    end
    for (int k = -2; k <= 2; k++) begin
      if (k == 0) continue;
      env.progress($sformatf("sweep: every access set up at offset %0d from the last reset cycle", k));
      foreach (edge_names[index]) access_at_reset_end(tile, index, k, 0);
    end
    read_all_registers(tile);
  endtask

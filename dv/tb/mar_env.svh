// Testbench environment

class mar_env;
  int mesh_x;
  int mesh_y;
  int nodes;
  virtual mar_reset_if resets;
  mar_ref_model model;
  mar_axi_manager managers[];
  mar_axi_memory memories[];
  mar_apb_driver apbs[];
  string test_name;

  function new(int mesh_x, int mesh_y, virtual mar_reset_if resets);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    nodes = mesh_x * mesh_y;
    this.resets = resets;
    model = new(mesh_x, mesh_y);
    managers = new[nodes];
    memories = new[nodes];
    apbs = new[nodes];
  endfunction

  function int node(int x, int y);
    return y * mesh_x + x;
  endfunction

  function void progress(string message);
    $display("[%0t] %s: %s", $time, test_name, message);
  endfunction

  task start();
    foreach (managers[tile]) managers[tile].run();
    foreach (memories[tile]) memories[tile].run();
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        port_monitor(index);
      join_none
    end
  endtask

  // Check that s_axi stays closed while either domain is in reset
  task port_monitor(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = managers[tile].vif;
    int tile_reset_cycles = 0;
    int mesh_reset_cycles = 0;
    bit r_held = 0;
    bit b_held = 0;
    bit r_new;
    bit b_new;
    forever begin
      @(posedge port.clk);
      tile_reset_cycles = resets.tile_rst_n[tile] ? 0 : tile_reset_cycles + 1;
      mesh_reset_cycles = resets.mesh_rst_n ? 0 : mesh_reset_cycles + 1;

      // An R or B presented before a mesh reset stays presented until READY
      r_new = port.rvalid && !(r_held && mesh_reset_cycles > 0 && tile_reset_cycles == 0);
      b_new = port.bvalid && !(b_held && mesh_reset_cycles > 0 && tile_reset_cycles == 0);

      // Allow a few cycles for the reset to pass its synchronizers
      if ((tile_reset_cycles > 6 || mesh_reset_cycles > 12) && (port.awready || port.arready || r_new || b_new))
        mar_log::error($sformatf("tile %0d s_axi open in reset: AWREADY %0d ARREADY %0d RVALID %0d BVALID %0d",
                                 tile, port.awready, port.arready, port.rvalid, port.bvalid));
      r_held = port.rvalid === 1'b1 && port.rready !== 1'b1;
      b_held = port.bvalid === 1'b1 && port.bready !== 1'b1;
    end
  endtask

  task mesh_cycles(int count);
    repeat (count) @(posedge resets.mesh_clk);
  endtask

  // Release every reset after a few cycles of each clock
  task power_on();
    resets.mesh_rst_n <= 1'b0;
    resets.tile_rst_n <= '0;
    foreach (managers[tile]) managers[tile].in_reset = 1;
    mesh_cycles(40);
    resets.mesh_rst_n <= 1'b1;
    resets.tile_rst_n <= '1;
    foreach (managers[tile]) managers[tile].in_reset = 0;
    mesh_cycles(20);
  endtask

  // Access registers, checked against the model
  task write_register(int tile, bit [11:0] offset, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit error;
    bit expected;
    expected = model.register_write(tile, offset, data, strobe);
    apbs[tile].write(offset, data, error, strobe);
    if (error != expected)
      mar_log::error($sformatf("tile %0d APB write 0x%03h = 0x%08h strobe %b: PSLVERR %0d, expected %0d",
                               tile, offset, data, strobe, error, expected));
  endtask

  task read_register(int tile, bit [11:0] offset, output bit [31:0] data);
    bit error;
    bit [31:0] expected;
    bit expect_error;
    apbs[tile].read(offset, data, error);
    if (model.register_expected(tile, offset, expected, expect_error)) begin
      if (error != expect_error || data != expected)
        mar_log::error($sformatf("tile %0d APB read 0x%03h: 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d",
                                 tile, offset, data, error, expected, expect_error));
    end else if (error) begin
      mar_log::error($sformatf("tile %0d APB read 0x%03h: PSLVERR on a mapped register", tile, offset));
    end
  endtask

  // Wait for a held change to apply, then let the model take it
  task wait_change_applied(int tile, int limit = 20000);
    bit [31:0] status;
    bit error;
    int polls = 0;
    do begin
      apbs[tile].read(`MAR_REG_STATUS, status, error);
      polls++;
      if (status[0]) mesh_cycles(10);
    end while (status[0] && polls < limit / 10);
    if (status[0]) mar_log::error($sformatf("tile %0d: register change still pending", tile));
    model.apply_pending(tile);
  endtask

  task set_mode(int tile, int mode);
    bit [31:0] control = model.pending[tile][`MAR_REG_CTRL];
    control[1:0] = mode[1:0];
    write_register(tile, `MAR_REG_CTRL, control);
    wait_change_applied(tile);
  endtask

  // Wait only for the writes started here, not for the port loops
  task set_mode_all(int mode);
    fork
      begin
        for (int tile = 0; tile < nodes; tile++) begin
          automatic int index = tile;
          fork
            set_mode(index, mode);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Wait until no transaction is queued or outstanding
  task wait_idle(int limit, output bit idle);
    int cycles = 0;
    idle = 0;
    while (cycles < limit) begin
      idle = 1;
      foreach (managers[tile]) if (!managers[tile].idle()) idle = 0;
      if (idle) break;
      mesh_cycles(16);
      cycles += 16;
    end
    if (!idle) begin
      foreach (managers[tile])
        if (!managers[tile].idle())
          mar_log::error($sformatf("tile %0d: %0d reads and %0d writes outstanding, %0d AW and %0d AR queued after %0d cycles",
                                   tile, managers[tile].reads_out, managers[tile].writes_out,
                                   managers[tile].aw_queue.size(), managers[tile].ar_queue.size(), limit));
    end
  endtask

  // Count reads that other tiles have outstanding to a tile
  function int reads_toward(int tile);
    int count = 0;
    foreach (managers[other])
      if (other != tile)
        foreach (managers[other].reads_by_id[id])
          foreach (managers[other].reads_by_id[id][index])
            if (managers[other].reads_by_id[id][index].dest == tile) count++;
    return count;
  endfunction

  // Reset one tile domain
  task reset_tile(int tile, int hold_cycles);
    assert_tile_reset(tile);
    mesh_cycles(hold_cycles);
    release_tile_reset(tile, $sformatf("%0d-cycle", hold_cycles));
  endtask

  // Reset one tile domain for a time that need not be whole mesh cycles
  task reset_tile_for(int tile, time length);
    assert_tile_reset(tile);
    #(length);
    release_tile_reset(tile, $sformatf("%0d ps", length));
  endtask

  // Open an isolation window and drop the master's work with the input
  task assert_tile_reset(int tile);
    mar_window_t window;
    window.start = $time;
    window.finish = 0;
    model.isolation[tile].push_back(window);
    if (reads_toward(tile) > 0) mar_cover::hit("cc_tile_reset_reads");
    managers[tile].in_reset = 1;
    managers[tile].drop_all();
    mar_probe::forget_tile(tile);
    resets.tile_rst_n[tile] <= 1'b0;
  endtask

  task release_tile_reset(int tile, string pulse);
    int edges;
    resets.tile_rst_n[tile] <= 1'b1;

    // Hand the master over to its synchronized reset, which keeps it idle until the tile is out
    edges = 0;
    while (managers[tile].vif.domain_rst_n !== 1'b0 && edges < 16) begin
      @(posedge managers[tile].vif.clk);
      edges++;
    end
    if (managers[tile].vif.domain_rst_n !== 1'b0)
      mar_log::error($sformatf("tile %0d: the %s reset pulse never reached the master's synchronizer", tile, pulse));
    managers[tile].in_reset = 0;
  endtask

  // Close the isolation window once STATUS.ISOLATED clears
  task wait_isolation_end(int tile, int limit = 20000);
    bit [31:0] status;
    bit error;
    int polls = 0;
    do begin
      apbs[tile].read(`MAR_REG_STATUS, status, error);
      polls++;
      if (status[2]) mesh_cycles(4);
    end while (status[2] && polls < limit / 4);
    if (status[2]) mar_log::error($sformatf("tile %0d: still isolated", tile));
    model.isolation[tile][$].finish = $time;
  endtask

  // Responses already in the tile half may still leave while the reset passes the synchronizers
  task reset_mesh(int hold_cycles);
    resets.mesh_rst_n <= 1'b0;
    mar_probe::forget_all();
    model.mesh_reset_cutoff = 64'h7FFF_FFFF_FFFF_FFFF;
    if (hold_cycles >= 12) begin
      mesh_cycles(12);
      foreach (managers[tile]) managers[tile].abandon_issued();
      mesh_cycles(hold_cycles - 12);
      for (int tile = 0; tile < nodes; tile++) model.reset_registers(tile);
      resets.mesh_rst_n <= 1'b1;
      model.mesh_reset_cutoff = $time;
    end else begin
      time asserted = $time;
      time released;
      time window_end;
      real ratio;
      mesh_cycles(hold_cycles);
      for (int tile = 0; tile < nodes; tile++) model.reset_registers(tile);
      resets.mesh_rst_n <= 1'b1;
      released = $time;

      // A short reset ends inside the reset window of four mesh and four tile cycles, and a
      // transaction taken by s_axi before the window closes may go unanswered
      if (!$value$plusargs("TILE_RATIO=%f", ratio)) ratio = 1.0;
      window_end = asserted + 4 * (released - asserted) / hold_cycles +
          time'(4.0 * ratio * real'(released - asserted) / hold_cycles);

      // Give responses already in the tile halves the same window as a long reset
      fork
        begin
          mesh_cycles(12 - hold_cycles);
          while ($time <= window_end) mesh_cycles(1);
          foreach (managers[tile]) managers[tile].abandon_issued(window_end);
          model.mesh_reset_cutoff = window_end;
        end
      join_none
    end
  endtask

  // Compare memory images with the model
  task check_memories();
    bit [7:0] values[$];
    bit [7:0] seen;
    bit found;
    int tile;
    bit [39:0] address;
    int checked = 0;
    int reported = 0;
    foreach (model.history[key]) begin
      tile = int'(key[47:40]);
      address = key[39:0];
      seen = memories[tile].read_byte(address);
      model.possible_values(tile, address, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, values);
      found = 0;
      foreach (values[index]) if (values[index] == seen) found = 1;
      checked++;
      if (!found && reported++ < 8)
        mar_log::error($sformatf("tile %0d memory byte 0x%010h holds 0x%02h, allowed %p", tile,
                                 address, seen, values));
    end
    foreach (memories[index])
      foreach (memories[index].mem[written])
        if (!model.history.exists({8'(index), written}) && reported++ < 8)
          mar_log::error($sformatf("tile %0d memory byte 0x%010h written with no write to it", index,
                                   written));
    progress($sformatf("%0d bytes of memory image compared with the model", checked));
  endtask
endclass

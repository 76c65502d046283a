// Directed and random tests

typedef class mar_axi_rule_tests;
typedef class mar_link_tests;

class mar_tests;
  mar_env env;
  mar_axi_rule_tests axi_rules;
  mar_link_tests link_tests;
  int nodes;
  int idle_limit = 200000;
  string label = "";

  // Keep the transactions of random traffic for the counter prediction
  mar_axi_txn submitted[$];

  function new(mar_env env);
    this.env = env;
    nodes = env.nodes;
    axi_rules = new(this);
    link_tests = new(this);
  endfunction

  // Build transactions
  function mar_axi_txn make(bit write, bit [7:0] id, bit [39:0] addr, int len, int size,
                            bit [1:0] burst = `MAR_BURST_INCR, int density = 100);
    mar_axi_txn txn = new();
    txn.write = write;
    txn.id = id;
    txn.addr = addr;
    txn.len = 8'(len);
    txn.size = 3'(size);
    txn.burst = burst;
    if (write) txn.fill_write(txn.serial, density);
    return txn;
  endfunction

  // Build a legal random burst in the requester's region or a shared one
  function mar_axi_txn random_txn(int tile, int dest, bit write, int id_count, bit shared = 0);
    int kind = $urandom_range(9);
    int size = $urandom_range(4);
    int bytes = 1 << size;
    int len;
    int densities[3] = '{100, 60, 20};
    bit [39:0] offset;
    bit [39:0] aligned;
    int room;
    if (shared) offset = 40'h10_0000 + 40'($urandom_range(16'h3FF));
    else offset = 40'(tile) * 40'h4000 + 40'($urandom_range(16'h3FFF));
    if (kind < 6) begin
      case ($urandom_range(9))
        0, 1, 2, 3, 4, 5, 6: len = $urandom_range(15);
        7, 8: len = $urandom_range(63);
        default: len = $urandom_range(255);
      endcase
      aligned = offset & ~40'(bytes - 1);
      room = (4096 - int'(aligned % 4096)) / bytes;
      if (len > room - 1) len = room - 1;
      return make(write, 8'($urandom_range(id_count - 1)), mar_ref_model::tile_address(dest, offset),
                  len, size, `MAR_BURST_INCR, densities[$urandom_range(2)]);
    end
    if (kind < 8) begin
      len = (2 << $urandom_range(3)) - 1;
      offset = offset & ~40'(bytes - 1);
      return make(write, 8'($urandom_range(id_count - 1)), mar_ref_model::tile_address(dest, offset),
                  len, size, `MAR_BURST_WRAP, densities[$urandom_range(2)]);
    end
    return make(write, 8'($urandom_range(id_count - 1)), mar_ref_model::tile_address(dest, offset),
                $urandom_range(15), size, `MAR_BURST_FIXED, densities[$urandom_range(2)]);
  endfunction

  task wait_done(mar_axi_txn txn, int limit = 50000);
    int cycles = 0;
    while (!txn.done && !txn.abandoned && cycles < limit) begin
      env.mesh_cycles(4);
      cycles += 4;
    end
    if (!txn.done && !txn.abandoned) mar_log::error($sformatf("%s: no response in %0d cycles", txn.describe(), limit));
  endtask

  task transfer(int tile, mar_axi_txn txn);
    env.managers[tile].submit(txn);
    wait_done(txn);
  endtask

  // Add backpressure on every port
  function void add_backpressure(int percent);
    void'($value$plusargs("BACKPRESSURE=%d", percent));
    foreach (env.managers[tile]) begin
      env.managers[tile].rready_percent = 100 - percent;
      env.managers[tile].bready_percent = 100 - percent;
      env.managers[tile].valid_gap_percent = percent / 3;
    end
    foreach (env.memories[tile]) begin
      env.memories[tile].awready_percent = 100 - percent;
      env.memories[tile].wready_percent = 100 - percent;
      env.memories[tile].arready_percent = 100 - percent;
      env.memories[tile].rvalid_percent = 100 - percent / 2;
      env.memories[tile].bvalid_percent = 100 - percent / 2;
    end
  endfunction

  // Drain, check links and memory images, and give the verdict
  task finish(string name);
    bit idle;
    env.progress("waiting for the fabric to drain");
    env.wait_idle(idle_limit, idle);
    env.mesh_cycles(300);
    for (int tile = 0; tile < nodes; tile++) begin
      if (mar_probe::router_flits[tile] != 0 || mar_probe::router_heads[tile] != 0)
        mar_log::error($sformatf("router %0d still holds %0d flits and %0d heads at the end", tile,
                                 mar_probe::router_flits[tile], mar_probe::router_heads[tile]));
      if (mar_probe::router_credits[tile] != 0)
        mar_log::error($sformatf("router %0d: %0d credits not returned at the end", tile,
                                 mar_probe::router_credits[tile]));
    end
    foreach (mar_probe::network_entries[identity])
      if (mar_probe::network_entries[identity].size() != 0)
        mar_log::error($sformatf("%0d packets with head 0x%0h injected and never ejected",
                                 mar_probe::network_entries[identity].size(), identity));
    if (mode_under_test >= 0) check_head_modes(mode_under_test);
    env.check_memories();
    env.model.check_pieces_done();
    env.progress($sformatf("%0d m_axi requests matched with their s_axi bursts", env.model.pieces_checked));
    env.progress($sformatf("%0d heads checked by the route checkers", mar_probe::heads_checked));
    env.progress($sformatf("%0d packets timed from injection to ejection, the longest %0d cycles in the network, limit %0d",
                           mar_probe::packets_timed, mar_probe::network_time_most, MAR_NETWORK_TIME_LIMIT));
    env.progress($sformatf("%0d AXI handshakes checked by the protocol checkers", mar_probe::axi_handshakes));
    mar_cover::report();
    env.progress($sformatf("%0d target flits sent while both response lanes could send", mar_probe::lane_turns));
    if (mar_log::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors, first: %s", name, mar_log::errors, mar_log::first_error);
  endtask

  task run(string name);
    if (label == "") label = name;
    env.test_name = label;
    env.start();
    env.progress("power-on reset");
    env.power_on();
    case (name)
      "smoke_rw": smoke_rw();
      "registers": registers();
      "apb_write_rules": apb_write_rules();
      "error_log_clear_irq": error_log_clear_irq();
      "counter_clear": counter_clear();
      "regulator_refill": regulator_refill();
      "regulator_new_depth": regulator_new_depth();
      "apb_held_in_mesh_reset": apb_held_in_mesh_reset();
      "apb_write_at_reset_end": apb_write_at_reset_end();
      "regulator_live_changes": regulator_live_changes();
      "apb_in_both_resets": apb_in_both_resets();
      "apb_access_at_reset_end": apb_access_at_reset_end();
      "burst_kinds": burst_kinds();
      "narrow_sparse": narrow_sparse();
      "random_dp": random_traffic(`MAR_MODE_DP, 40, 30);
      "random_oe": random_traffic(`MAR_MODE_OE, 40, 30);
      "random_xy": random_traffic(`MAR_MODE_XY, 40, 30);
      "random_ratio": random_traffic(`MAR_MODE_DP, 30, 20);
      "random_full": random_traffic(`MAR_MODE_DP, 12, 20);
      "random_local": random_local();
      "same_column": same_column();
      "split_last_first": split_last_first();
      "group_flip": group_flip();
      "group_flip_landing": group_flip_landing();
      "fallback_hotspot": fallback_hotspot();
      "tile_reset_reads": tile_reset_reads();
      "exclusive_pairs": exclusive_pairs();
      "stalled_write_responses": stalled_write_responses();
      "mode_change_mid_burst": mode_change_mid_burst();
      "tile_reset_mid_write": tile_reset_mid_write();
      "mesh_reset_mid_burst": mesh_reset_mid_burst();
      "own_write_then_decerr": own_write_then_decerr();
      "target_mode_change": target_mode_change();
      "mesh_reset_alone": mesh_reset_alone();
      "tile_reset_alone": tile_reset_alone();
      "mesh_reset_hold": mesh_reset_hold();
      "mesh_reset_aw_held": mesh_reset_aw_held();
      "mesh_reset_rvalid_held": mesh_reset_rvalid_held();
      "reset_short_pulses": reset_short_pulses();
      "mesh_reset_early_w": mesh_reset_early_w();
      "response_lane_stall": response_lane_stall();
      "slow_target_writes": slow_target_writes();
      "single_beat_rate": single_beat_rate();
      "rob_fast_group": rob_fast_group();
      "decerr_read_in_group": decerr_read_in_group();
      "error_log_severity": error_log_severity();
      "same_id_b_order": same_id_b_order();
      "same_id_read_at_rlast": same_id_read_at_rlast();
      "split_read_rready_low": split_read_rready_low();
      "same_id_same_address": same_id_same_address();
      "decerr_then_own_write": decerr_then_own_write();
      "two_id_same_address": two_id_same_address();
      "interleave": interleave();
      "error_log": error_log();
      "counters": counters();
      "regulator": regulator();
      "target_lane_turns": target_lane_turns();
      "split_write_b_back_to_back": split_write_b_back_to_back();
      "split_read_r_back_to_back": split_read_r_back_to_back();
      "target_r_and_b_same_edge": target_r_and_b_same_edge();
      "group_reopen_other_lane": group_reopen_other_lane();
      "thresh_zero_no_fallback": thresh_zero_no_fallback();
      "target_limits_under_load": target_limits_under_load();
      "group_lane_reopen": group_lane_reopen();
      "qos_sideband": qos_sideband();
      "requester_limits": requester_limits();
      "isolated_tile_slverr": isolated_tile_slverr();
      "both_resets_mid_traffic": both_resets_mid_traffic();
      "address_map_windows": address_map_windows();
      "error_beat_in_packet": error_beat_in_packet();
      "exclusive_lost": exclusive_lost();
      "read_interleave_boundaries": read_interleave_boundaries();
      "mixed_read_sizes": mixed_read_sizes();
      "headless_route_every_hop": headless_route_every_hop();
      "reset_headless_half_ejected": reset_headless_half_ejected();
      "target_store_full_ejection": target_store_full_ejection();
      "remap_full_table": remap_full_table();
      "path_split": path_split();
      "same_id_two_targets": axi_rules.same_id_two_targets();
      "exclusive_shapes": axi_rules.exclusive_shapes();
      "split_boundary_sweep": axi_rules.split_boundary_sweep();
      "crossing_read_bursts": axi_rules.crossing_read_bursts();
      "mesh_reset_window_ports": axi_rules.mesh_reset_window_ports();
      "tile_reset_ports": axi_rules.tile_reset_ports();
      "link_errors_random": link_tests.random_errors(120, 30);
      "link_errors_random_full": link_tests.random_errors(40, 20);
      "link_inject_apb": link_tests.inject_apb();
      "link_failure_irq": link_tests.failure_irq();
      "link_failure_thresh_one": link_tests.failure_threshold_one();
      "link_log_order_same_cycle": link_tests.log_order_same_cycle();
      "link_failure_later_word": link_tests.failure_from_later_word();
      "link_log_order_axi_and_link": link_tests.log_order_axi_and_link();
      "link_errors_mesh_reset": link_tests.errors_mesh_reset();
      "link_capture_order": link_tests.capture_order();
      "perf_latency": perf_latency();
      "perf_transpose": perf_transpose(`MAR_MODE_DP);
      "perf_transpose_oe": perf_transpose(`MAR_MODE_OE);
      "perf_transpose_xy": perf_transpose(`MAR_MODE_XY);
      "perf_uniform": perf_uniform(`MAR_MODE_DP);
      "perf_uniform_oe": perf_uniform(`MAR_MODE_OE);
      "perf_uniform_xy": perf_uniform(`MAR_MODE_XY);
      "isolation_edge": isolation_edge();
      "tile_reset_lengths": tile_reset_lengths();
      "lane_order_decerr_and_memory_b": lane_order_decerr_and_memory_b();
      "slow_memory_read_stamp": slow_memory_read_stamp();
      default: begin
        $display("FAIL %s: no such test", label);
        return;
      end
    endcase
    finish(label);
  endtask

  // Write and read between two tiles, both ways
  task smoke_rw();
    int far = nodes - 1;
    mar_axi_txn txn;
    env.progress("tile 0 writes 64 bytes to the last tile");
    txn = make(1, 8'h1, mar_ref_model::tile_address(far, 40'h100), 3, 4);
    transfer(0, txn);
    env.progress("tile 0 reads them back");
    transfer(0, make(0, 8'h1, mar_ref_model::tile_address(far, 40'h100), 3, 4));
    env.progress("the last tile writes and reads tile 0");
    transfer(far, make(1, 8'h2, mar_ref_model::tile_address(0, 40'h200), 0, 4));
    transfer(far, make(0, 8'h2, mar_ref_model::tile_address(0, 40'h200), 0, 4));
  endtask

  // Check reset values, access rules and held changes
  task registers();
    bit [31:0] data;
    bit [11:0] unmapped[$] = '{12'h014, 12'h018, 12'h02C, 12'h04C, 12'h064, 12'h078, 12'h0BC, 12'h0C0, 12'hFFC};
    for (int tile = 0; tile < nodes; tile += (nodes > 4 ? nodes / 3 : 1)) begin
      env.progress($sformatf("tile %0d: reset values", tile));
      for (int offset = 0; offset <= `MAR_REG_LINK_INJECT; offset += 4) env.read_register(tile, 12'(offset), data);

      env.progress($sformatf("tile %0d: unmapped offsets and read-only registers", tile));
      foreach (unmapped[index]) begin
        env.read_register(tile, unmapped[index], data);
        env.write_register(tile, unmapped[index], 32'hFFFF_FFFF);
      end
      env.write_register(tile, `MAR_REG_ID, 32'h0);
      env.write_register(tile, `MAR_REG_NODE, 32'h0);
      env.write_register(tile, `MAR_REG_STATUS, 32'h7);
      env.write_register(tile, `MAR_REG_ERR_INFO, 32'hFF);
      env.write_register(tile, `MAR_REG_INJ_FLITS_REQ, 32'h1);
      env.write_register(tile, `MAR_REG_LINK_CNT_NORTH, 32'h1);
      env.write_register(tile, `MAR_REG_LINK_CNT_WEST, 32'hFFFF_FFFF);
      env.write_register(tile, `MAR_REG_LINK_STATUS, 32'hF);
      env.read_register(tile, `MAR_REG_ID, data);
      env.read_register(tile, `MAR_REG_LINK_STATUS, data);

      env.progress($sformatf("tile %0d: writable fields, strobes and clamps", tile));
      env.write_register(tile, `MAR_REG_THRESH, 32'h1F);
      env.read_register(tile, `MAR_REG_THRESH, data);
      env.write_register(tile, `MAR_REG_THRESH, 32'(`MAR_THRESH_MAX) + 32'h1);
      env.read_register(tile, `MAR_REG_THRESH, data);
      env.write_register(tile, `MAR_REG_THRESH, 32'hF);
      env.read_register(tile, `MAR_REG_THRESH, data);
      env.write_register(tile, `MAR_REG_THRESH, 32'h3);
      env.read_register(tile, `MAR_REG_THRESH, data);
      env.write_register(tile, `MAR_REG_QOS_CTRL, 32'hFFFF_FFF5);
      env.read_register(tile, `MAR_REG_QOS_CTRL, data);
      env.write_register(tile, `MAR_REG_RD_REGULATOR, 32'hFFFF_FFFF);
      env.read_register(tile, `MAR_REG_RD_REGULATOR, data);
      env.write_register(tile, `MAR_REG_RD_REGULATOR, 32'h1234_5600, 4'b0110);
      env.read_register(tile, `MAR_REG_RD_REGULATOR, data);
      env.write_register(tile, `MAR_REG_RD_REGULATOR, 32'h0040_4000);
      env.write_register(tile, `MAR_REG_WR_REGULATOR, 32'h0ABC_DE01, 4'b1010);
      env.read_register(tile, `MAR_REG_WR_REGULATOR, data);
      env.write_register(tile, `MAR_REG_WR_REGULATOR, 32'h0040_4000);
      env.write_register(tile, `MAR_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      env.read_register(tile, `MAR_REG_IRQ_ENABLE, data);
      env.write_register(tile, `MAR_REG_IRQ_ENABLE, 32'h0);
      env.write_register(tile, `MAR_REG_LINK_CTRL, 32'hFFFF_FFF3);
      env.read_register(tile, `MAR_REG_LINK_CTRL, data);
      env.write_register(tile, `MAR_REG_LINK_CTRL, 32'h0000_0F00, 4'b0010);
      env.read_register(tile, `MAR_REG_LINK_CTRL, data);
      env.write_register(tile, `MAR_REG_LINK_CTRL, 32'h1);
      env.read_register(tile, `MAR_REG_LINK_CTRL, data);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h1391_3936);
      env.read_register(tile, `MAR_REG_LINK_INJECT, data);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0000_3A00, 4'b0010);
      env.read_register(tile, `MAR_REG_LINK_INJECT, data);

      // Arm without an effective flip, so that no neighbor sees an error
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0500_5037);
      env.read_register(tile, `MAR_REG_LINK_INJECT, data);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0070_7021);
      env.read_register(tile, `MAR_REG_LINK_INJECT, data);

      env.progress($sformatf("tile %0d: refused values", tile));
      env.write_register(tile, `MAR_REG_CTRL, 32'h33);
      env.read_register(tile, `MAR_REG_CTRL, data);
      env.write_register(tile, `MAR_REG_TILE_SHIFT, 32'd11);
      env.write_register(tile, `MAR_REG_TILE_SHIFT, 32'd34);
      env.write_register(tile, `MAR_REG_ILV_TILES, 32'hC000_0000);
      env.read_register(tile, `MAR_REG_ILV_TILES, data);
      env.write_register(tile, `MAR_REG_LINK_CTRL, 32'h0);
      env.write_register(tile, `MAR_REG_LINK_CTRL, 32'hFFFF_FFF0);
      env.read_register(tile, `MAR_REG_LINK_CTRL, data);
      env.write_register(tile, `MAR_REG_LINK_CTRL, 32'(`MAR_LINK_FAIL_RESET));
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0000_3A00);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0001_0000, 4'b0100);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h13A0_0000);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'hFFFF_FFFF);
      env.read_register(tile, `MAR_REG_LINK_INJECT, data);
      env.write_register(tile, `MAR_REG_LINK_INJECT, 32'h0);

      env.progress($sformatf("tile %0d: held registers read back the new value and apply when idle", tile));
      env.write_register(tile, `MAR_REG_TILE_SHIFT, 32'd20);
      env.write_register(tile, `MAR_REG_ILV_SHIFT, 32'd36);
      env.write_register(tile, `MAR_REG_ILV_BASE_LO, 32'h0);
      env.write_register(tile, `MAR_REG_ILV_TILES, 32'h4000_0100);
      env.write_register(tile, `MAR_REG_TILE_BASE_HI, 32'h12);
      env.read_register(tile, `MAR_REG_TILE_SHIFT, data);
      env.read_register(tile, `MAR_REG_TILE_BASE_HI, data);
      env.wait_change_applied(tile);
      env.write_register(tile, `MAR_REG_TILE_BASE_HI, 32'h0);
      env.write_register(tile, `MAR_REG_TILE_SHIFT, 32'd28);
      env.write_register(tile, `MAR_REG_ILV_SHIFT, 32'd32);
      env.write_register(tile, `MAR_REG_ILV_TILES, 32'hA31E_0500);
      env.write_register(tile, `MAR_REG_CTRL, 32'h31);
      env.wait_change_applied(tile);
      env.read_register(tile, `MAR_REG_CTRL, data);
      for (int offset = 0; offset <= `MAR_REG_LINK_INJECT; offset += 4) env.read_register(tile, 12'(offset), data);
    end
  endtask

  `include "mar_tests_registers.svh"

  // Write and read back every burst kind, size and length class
  task burst_kinds();
    int far = nodes - 1;
    bit [39:0] base = mar_ref_model::tile_address(far, 40'h2_0000);
    bit [1:0] kinds[3] = '{`MAR_BURST_INCR, `MAR_BURST_WRAP, `MAR_BURST_FIXED};
    int lengths[$];
    int size;
    bit [39:0] addr;
    foreach (kinds[kind]) begin
      for (size = 0; size <= 4; size++) begin
        case (kinds[kind])
          `MAR_BURST_WRAP: lengths = '{1, 3, 7, 15};
          `MAR_BURST_FIXED: lengths = '{0, 1, 7, 8, 15};
          default: lengths = '{0, 1, 2, 7, 15, 31, 63, 127, 255};
        endcase
        env.progress($sformatf("burst %0d size %0d", kinds[kind], size));
        foreach (lengths[index]) begin
          if (kinds[kind] == `MAR_BURST_INCR && (lengths[index] + 1) * (1 << size) > 4096) continue;
          addr = base + 40'(kind * 40'h8000) + 40'(index * 40'h1000);
          if (kinds[kind] == `MAR_BURST_WRAP) addr += 40'((1 << size) * (lengths[index] / 2 + 1));
          else if (kinds[kind] == `MAR_BURST_FIXED || (lengths[index] + 1) * (1 << size) < 4096)
            addr += 40'($urandom_range(15));
          if (kinds[kind] == `MAR_BURST_WRAP) addr = addr & ~40'((1 << size) - 1);
          transfer(0, make(1, 8'h3, addr, lengths[index], size, kinds[kind], index % 2 ? 100 : 50));
          transfer(0, make(0, 8'h3, addr, lengths[index], size, kinds[kind]));
        end
      end
    end

    // Read before any write, and move one full 4 KB page each way
    transfer(0, make(0, 8'h4, mar_ref_model::tile_address(far, 40'h7_0000), 255, 4));
    transfer(0, make(1, 8'h4, mar_ref_model::tile_address(far, 40'h7_1000), 255, 4));
    transfer(0, make(0, 8'h4, mar_ref_model::tile_address(far, 40'h7_1000), 255, 4));
  endtask

  // Send narrow, unaligned bursts with sparse strobes
  task narrow_sparse();
    mar_axi_txn txn;
    int dest;
    longint writes_before = mar_cover::count("cc_narrow_sparse_write");
    longint reads_before = mar_cover::count("cc_narrow_unaligned_read");
    for (int round = 0; round < 120; round++) begin
      dest = $urandom_range(nodes - 1);
      txn = make(1, 8'($urandom_range(3)),
                 mar_ref_model::tile_address(dest, 40'h3_0000 + 40'($urandom_range(16'h0FFF))),
                 $urandom_range(31), $urandom_range(3), `MAR_BURST_INCR, 25);
      if (txn.addr % 4096 + (int'(txn.len) + 1) * txn.bytes_per_beat() > 4096) txn.len = 0;
      txn.fill_write(round, 25);
      env.managers[round % nodes].submit(txn);
      if (round % 3 == 2) env.managers[round % nodes].submit(
            make(0, txn.id, txn.addr, txn.len, txn.size, `MAR_BURST_INCR));
    end

    // Wait for the answers, since the points count completed bursts
    drain();
    env.progress($sformatf("%0d narrow sparse writes and %0d narrow unaligned reads completed with OKAY",
                           mar_cover::count("cc_narrow_sparse_write") - writes_before,
                           mar_cover::count("cc_narrow_unaligned_read") - reads_before));
    require_hits("cc_narrow_sparse_write", writes_before, "no narrow, unaligned write with a sparse strobe completed");
    require_hits("cc_narrow_unaligned_read", reads_before, "no narrow, unaligned read completed");
  endtask

  // Send random traffic from every tile to every tile
  task random_traffic(int mode, int per_tile, int backpressure);
    mar_axi_txn txn;
    env.progress($sformatf("mode %0d, %0d transactions per tile, %0d%% backpressure", mode, per_tile,
                           backpressure));
    if (mode != `MAR_MODE_DP) begin
      env.set_mode_all(mode);
      mode_under_test = mode;
      mar_probe::clear_head_log();
      mar_probe::head_log_on = 1;
    end
    add_backpressure(backpressure);
    foreach (env.memories[tile]) begin
      mar_range_t range;
      range.lowest = mar_ref_model::tile_address(tile, 40'hF000);
      range.highest = range.lowest + 40'hFFF;
      env.model.error_ranges[tile].push_back(range);
    end
    for (int tile = 0; tile < nodes; tile++) begin
      for (int index = 0; index < per_tile; index++) begin
        int choice = $urandom_range(99);
        txn = random_txn(tile, $urandom_range(nodes - 1), $urandom_range(1), 4, choice < 20);
        if (choice >= 95) txn.addr = 40'h10_0000_0000 | (txn.addr & 40'hFFFF);
        else if (choice >= 92) txn.addr = mar_ref_model::tile_address(int'(txn.addr >> 28), 40'hF000) | (txn.addr & 40'hF0);
        if (txn.addr % 4096 + (int'(txn.len) + 1) * txn.bytes_per_beat() > 4096 &&
            txn.burst == `MAR_BURST_INCR) txn.len = 0;
        if (txn.write) txn.fill_write(txn.serial, 100 - 30 * (index % 3));
        env.managers[tile].submit(txn);
        submitted.push_back(txn);
      end
    end
    env.progress("traffic submitted");
  endtask

  // Check that every request carries its requester's mode, with PATH 0 outside dual-path mode,
  // and that every response landed with the mode of its request
  int mode_under_test = -1;

  function void check_head_modes(int mode);
    int requests = 0;
    int responses = 0;
    int reported = 0;
    for (int tile = 0; tile < nodes; tile++) begin
      foreach (mar_probe::injected_heads[tile][index]) begin
        mar_packet_t head = mar_probe::injected_heads[tile][index];
        requests++;
        if ((int'(head.mode) != mode || (mode != `MAR_MODE_DP && head.path)) && reported++ < 8)
          mar_log::error($sformatf("tile %0d in mode %0d injected a request with MODE %0d PATH %0d: %s", tile, mode,
                                   head.mode, head.path, mar_flit::describe(head)));
      end
      foreach (mar_probe::ejected_heads[tile][index]) begin
        mar_packet_t head = mar_probe::ejected_heads[tile][index];
        responses++;
        if (int'(head.mode) != mode && reported++ < 8)
          mar_log::error($sformatf("tile %0d in mode %0d received a response with MODE %0d: %s", tile, mode, head.mode,
                                   mar_flit::describe(head)));
      end
    end
    env.progress($sformatf("%0d request heads and %0d response heads checked for mode %0d", requests, responses, mode));
    if (requests == 0 || responses == 0)
      mar_log::error($sformatf("%0d request and %0d response heads logged, so the mode was not checked", requests,
                               responses));
  endfunction

  // Send random traffic from every tile to its own memory
  task random_local();
    mar_axi_txn txn;
    add_backpressure(30);
    for (int tile = 0; tile < nodes; tile++)
      for (int index = 0; index < 60; index++) begin
        txn = random_txn(tile, tile, $urandom_range(1), 4, index % 4 == 0);
        env.managers[tile].submit(txn);
      end
  endtask

  // Send within one column, where no split is allowed
  task same_column();
    int column = env.mesh_x / 2;
    int top = env.node(column, env.mesh_y - 1);
    int bottom = env.node(column, 0);
    longint hits_before = mar_cover::count("cc_column_no_split");
    for (int round = 0; round < 20; round++) begin
      env.managers[top].submit(random_txn(top, bottom, round % 2, 2));
      env.managers[bottom].submit(random_txn(bottom, top, (round + 1) % 2, 2));
      env.managers[top].submit(make(0, 8'h0, mar_ref_model::tile_address(bottom, 40'(round) << 8), 15, 4));
    end

    // Wait for the answers, then check that PATH 1 packets crossed the column
    drain();
    env.progress($sformatf("%0d PATH 1 packets stayed in their column to the destination",
                           mar_cover::count("cc_column_no_split") - hits_before));
    require_hits("cc_column_no_split", hits_before, "no PATH 1 packet was sent inside one column");
  endtask

  // Keep bursts of one kind queued at a tile while feeding is set
  bit feeding = 0;

  task feed(int tile, bit write, bit [39:0] base, int first_id, int ids, int len, int depth = 4);
    int block = 0;
    while (feeding) begin
      while ((write ? env.managers[tile].aw_queue.size() : env.managers[tile].ar_queue.size()) < depth) begin
        env.managers[tile].submit(make(write, 8'(first_id + block % ids), base + 40'(block % 32) * 40'((len + 1) * 16), len, 4));
        block++;
      end
      env.mesh_cycles(4);
    end
  endtask

  // Start one feeder in the background
  task start_feed(int tile, bit write, bit [39:0] base, int first_id, int ids, int len, int depth = 4);
    fork
      feed(tile, write, base, first_id, ids, len, depth);
    join_none
  endtask

  // Delay the first packet of two-packet reads behind traffic on its path
  task split_last_first();
    int east = env.mesh_x - 1;
    int top = env.mesh_y - 1;
    int reader = env.node(0, 0);
    int target = env.node(east, top);
    int below = env.node(east, top - 1);
    int corner = env.node(east, 0);
    int beside = env.node(east - 1, 0);
    longint hits_before = mar_cover::count("cc_split_last_first");
    longint headless_before = mar_cover::count("cc_split_last_first_headless");
    longint overtaken;
    mar_axi_txn txn;

    // Keep the first packet on its Y-first path by turning fallback off where it could leave
    env.write_register(target, `MAR_REG_THRESH, 0);
    env.write_register(below, `MAR_REG_THRESH, 0);

    env.progress("load the south links of the last column, the west links of row 0 and the corner's ejection");
    feeding = 1;
    start_feed(corner, 0, mar_ref_model::tile_address(target, 40'h4_0000), 1, 3, 15);
    start_feed(below, 1, mar_ref_model::tile_address(corner, 40'h4_8000), 1, 2, 15);
    start_feed(corner, 0, mar_ref_model::tile_address(below, 40'h4_C000), 4, 2, 15);
    start_feed(corner, 1, mar_ref_model::tile_address(beside, 40'h5_0000), 1, 2, 15);
    start_feed(beside, 0, mar_ref_model::tile_address(corner, 40'h5_4000), 1, 2, 15);

    // Oversubscribe the corner's ejection link, so the south VCs above it stay taken
    start_feed(target, 1, mar_ref_model::tile_address(corner, 40'h5_8000), 1, 2, 15);
    start_feed(env.node(east - 1, 1), 1, mar_ref_model::tile_address(corner, 40'h5_C000), 1, 2, 15);
    env.mesh_cycles(600);

    // Read 256 bytes from offset 0x10, so one full packet is followed by a one-flit packet, or
    // 320 or 512 bytes from offset 0, so the last packet has two or eight data flits and no head flit
    for (int round = 0; round < 24; round++) begin
      int lengths[3] = '{15, 19, 31};
      int length = lengths[round % 3];
      txn = make(0, 8'h7, mar_ref_model::tile_address(target, 40'h6_0000 + 40'(round * 512) + (length == 15 ? 40'h10 : 40'h0)),
                 length, 4);
      transfer(reader, txn);
      if (txn.rdata.size() != txn.beats())
        mar_log::error($sformatf("%s: %0d of %0d beats", txn.describe(), txn.rdata.size(), txn.beats()));
    end
    feeding = 0;

    overtaken = mar_cover::count("cc_split_last_first") - hits_before;
    env.progress($sformatf("%0d of 24 two-packet reads had their last packet land first, %0d packets overtook in all",
                           overtaken, mar_cover::count("read_packet_overtook")));
    if (overtaken == 0) mar_log::error("no split read had its last packet land first, so the case was not reached");
    env.progress($sformatf("%0d of them had a last packet without a head flit",
                           mar_cover::count("cc_split_last_first_headless") - headless_before));
    require_hits("cc_split_last_first_headless", headless_before, "no headless last packet of a split read landed first");
  endtask

  // Reuse one ID toward one target with growing gaps
  task group_flip();
    int far = nodes - 1;
    mar_axi_txn txn;
    int last_path[2] = '{-1, -1};
    int kept[2] = '{0, 0};
    int flipped[2] = '{0, 0};
    mar_probe::clear_head_log();
    mar_probe::head_log_on = 1;
    for (int gap = 0; gap < 120; gap += 3) begin
      txn = make(gap % 2, 8'h9, mar_ref_model::tile_address(far, 40'h6_0000 + 40'((gap % 8) * 512)), 31, 4);
      env.managers[0].submit(txn);
      env.managers[0].submit(make(0, 8'h9, mar_ref_model::tile_address(far, 40'h6_0000 + 40'((gap % 8) * 512)), 3, 4));
      env.mesh_cycles(gap);
    end
    drain();
    mar_probe::head_log_on = 0;

    // Count the request heads of ID 9 that kept or changed the PATH of the one before in their direction
    foreach (mar_probe::injected_heads[0][index]) begin
      mar_packet_t head = mar_probe::injected_heads[0][index];
      int write = head.kind == `MAR_PKT_WR_REQ;
      if (head.axi_id != 9) continue;
      if (last_path[write] >= 0) begin
        if (int'(head.path) == last_path[write]) kept[write]++;
        else flipped[write]++;
      end
      last_path[write] = int'(head.path);
    end
    env.progress($sformatf("ID 9 request heads: reads kept PATH %0d times and changed it %0d times, writes %0d and %0d",
                           kept[0], flipped[0], kept[1], flipped[1]));
    if (flipped[0] == 0 || flipped[1] == 0)
      mar_log::error("the group of ID 9 never moved to the other PATH in one direction, so the case was not reached");
  endtask

  // Issue a second burst of one group at every offset around the first burst's last landing, reads and writes
  task group_flip_landing();
    int target = nodes - 1;
    string step_kinds[] = '{"before", "at", "after", "window", "restart", "handshake", "handshake_after"};
    int steps[string];
    longint flips_before = mar_cover::count("cc_group_flip_at_landing");
    longint reuses_before = mar_cover::count("cc_group_reuse_at_landing");
    longint same_cycle_before = mar_probe::group_flips_same_cycle;
    longint flips;
    longint reuses;
    longint same_cycle;

    foreach (step_kinds[index]) steps[step_kinds[index]] = 0;

    // Keep W behind AW, so every step has the same timing
    env.managers[0].early_w_percent = 0;
    mar_probe::group_events_on = 1;
    landing_sweep(1, target, steps);
    landing_sweep(0, target, steps);
    mar_probe::group_events_on = 0;

    flips = mar_cover::count("cc_group_flip_at_landing") - flips_before;
    reuses = mar_cover::count("cc_group_reuse_at_landing") - reuses_before;
    same_cycle = mar_probe::group_flips_same_cycle - same_cycle_before;
    env.progress($sformatf("issued before the group left %0d, in the cycle it left %0d, in the cycle after %0d",
                           steps["before"], steps["at"], steps["after"]));
    env.progress($sformatf("new groups accepted before the last handshake %0d, after it %0d, reuse at landing %0d",
                           steps["window"], steps["restart"], reuses));
    env.progress($sformatf("accepted in the cycle of the last handshake %0d times, in the cycle after %0d times",
                           steps["handshake"], steps["handshake_after"]));
    env.progress($sformatf("flip at landing %0d, %0d of them in the cycle of the last handshake", flips, same_cycle));
    if (steps["before"] == 0) mar_log::error("no second burst was issued while the first was in its group");
    if (steps["at"] == 0) mar_log::error("no second burst was issued in the cycle the first left its group");
    if (steps["after"] == 0) mar_log::error("no second burst was issued in the cycle after the first left its group");
    if (steps["window"] == 0)
      mar_log::error("no second burst was issued after the first left its group and accepted before its last handshake");
    if (steps["restart"] == 0) mar_log::error("no second burst was accepted after the first burst's last handshake");
    if (reuses == 0) mar_log::error("no second burst was injected within three cycles of the first burst's last landing");
    if (flips == 0) mar_log::error("cc_group_flip_at_landing was not hit");
  endtask

  // Split the log of a group into requests and landings
  function void split_group_log(bit [16:0] group, ref mar_group_event_t requests[$],
                                ref mar_group_event_t landings[$]);
    requests.delete();
    landings.delete();
    foreach (mar_probe::group_events[group][index])
      if (mar_probe::group_events[group][index].response) landings.push_back(mar_probe::group_events[group][index]);
      else requests.push_back(mar_probe::group_events[group][index]);
  endfunction

  // Send two bursts of two packets each with one ID to one target, the second one step later each time
  task landing_sweep(bit write, int target, ref int steps[string]);
    string kind = write ? "write" : "read";
    bit [16:0] group = {write, 8'd0, 8'h5};
    bit [39:0] base = mar_ref_model::tile_address(target, 40'h9_0000);
    mar_group_event_t requests[$];
    mar_group_event_t landings[$];
    mar_axi_txn first;
    mar_axi_txn second;
    longint start;
    longint landed;
    longint entry_cycle;
    longint end_cycle;
    longint issue_cycle;
    int inject_latency;
    int landing_latency;
    int handshake_latency;
    int entry_latency;
    int last_lane = -1;
    int next_path = -1;
    bit [16:0] other_group = {write, 8'd0, 8'h6};
    mar_group_event_t others[$];
    mar_group_event_t other_landings[$];
    int delay;
    longint accept_gap;
    bit kept;
    bit restarted;
    string outcome;

    // Time one burst alone on the idle mesh
    mar_probe::group_events[group].delete();
    mar_probe::crossing_entries[group].delete();
    mar_probe::group_issues[group].delete();
    first = make(write, 8'h5, base + 40'hF0E0, 3, 4);
    start = mar_probe::mesh_cycle;
    transfer(0, first);
    env.mesh_cycles(40);
    split_group_log(group, requests, landings);
    if (requests.size() != 2 || landings.size() != 2) begin
      mar_log::error($sformatf("%s group: %0d requests and %0d landings for a burst of two packets", kind,
                               requests.size(), landings.size()));
      return;
    end
    if (mar_probe::crossing_entries[group].size() != 1 || mar_probe::group_issues[group].size() != 1) begin
      mar_log::error($sformatf("%s group: the probe saw %0d %s entries and %0d issues for one burst", kind,
                               mar_probe::crossing_entries[group].size(), write ? "B" : "RLAST",
                               mar_probe::group_issues[group].size()));
      return;
    end
    inject_latency = int'(requests[0].cycle - start);
    landing_latency = int'(landings[1].cycle - start);
    entry_latency = int'(mar_probe::crossing_entries[group][0] - landings[1].cycle);
    handshake_latency = int'(first.done_cycle - landings[1].cycle);
    last_lane = requests[0].lane;
    next_path = !requests[0].path;
    env.progress($sformatf("%s alone: issued after %0d cycles, injected after %0d, last landing after %0d, crossing entry %0d later, last handshake %0d later",
                           kind, int'(mar_probe::group_issues[group][0] - start), inject_latency, landing_latency,
                           entry_latency, handshake_latency));

    // Step the second burst from before the landing to past the handshake
    for (int offset = -4; offset <= handshake_latency + inject_latency + 6; offset++) begin
      bit [39:0] addr = base + 40'((offset + 4) * 1024) + 40'hE0;
      delay = landing_latency - inject_latency + offset;
      if (delay < 0) delay = 0;

      // Start one group of another ID in the same direction toward the target on odd steps, so groups of
      // this ID start on both paths
      if (offset % 2 != 0) begin
        mar_probe::group_events[other_group].delete();
        transfer(0, make(write, 8'h6, base + 40'hF800, 0, 4));
        env.mesh_cycles(40);
        last_lane = -1;
        split_group_log(other_group, others, other_landings);
        if (others.size() != 1) begin
          mar_log::error($sformatf("%s step %0d: %0d request heads logged for the %s of the other ID", kind, offset,
                                   others.size(), kind));
          next_path = -1;
        end else begin
          if (next_path >= 0 && others[0].path != 1'(next_path))
            mar_log::error($sformatf("%s step %0d: group of the other ID started on PATH %0d, the previous %s group start toward the target took %0d",
                                     kind, offset, others[0].path, kind, !next_path));
          next_path = !others[0].path;
        end
      end
      mar_probe::group_events[group].delete();
      mar_probe::crossing_entries[group].delete();
      mar_probe::group_issues[group].delete();
      first = make(write, 8'h5, addr, 3, 4);
      second = make(write, 8'h5, addr, 3, 4);
      env.managers[0].submit(first);
      env.mesh_cycles(delay);
      env.managers[0].submit(second);
      wait_done(first);
      wait_done(second);
      env.mesh_cycles(40);

      split_group_log(group, requests, landings);
      if (requests.size() != 4 || landings.size() != 4) begin
        mar_log::error($sformatf("%s step %0d: %0d requests and %0d landings for two bursts of two packets", kind,
                                 offset, requests.size(), landings.size()));
        continue;
      end

      // Check that the first burst starts a group on the other PATH than the group of its direction started before it
      if (next_path >= 0 && requests[0].path != 1'(next_path))
        mar_log::error($sformatf("%s step %0d: new group on PATH %0d, the previous %s group start toward the target took %0d",
                                 kind, offset, requests[0].path, kind, !next_path));
      next_path = !requests[0].path;
      if (requests[0].lane == last_lane)
        mar_log::error($sformatf("%s step %0d: new group kept LANE %0d of the group before", kind, offset,
                                 last_lane));

      // Take the first burst's last landing
      landed = -1;
      foreach (landings[index])
        if (landings[index].packet_number inside {requests[0].packet_number, requests[1].packet_number} &&
            landings[index].cycle > landed)
          landed = landings[index].cycle;

      // Take the cycle the first burst leaves its group, which for a read is the cycle after its RLAST entry
      if (mar_probe::crossing_entries[group].size() != 2 || mar_probe::group_issues[group].size() != 2) begin
        mar_log::error($sformatf("%s step %0d: the probe saw %0d %s entries and %0d issues for two bursts", kind,
                                 offset, mar_probe::crossing_entries[group].size(), write ? "B" : "RLAST",
                                 mar_probe::group_issues[group].size()));
        continue;
      end
      entry_cycle = mar_probe::crossing_entries[group][0];
      end_cycle = write ? entry_cycle : entry_cycle + 1;
      issue_cycle = mar_probe::group_issues[group][1];
      if (entry_cycle < landed || entry_cycle > first.done_cycle)
        mar_log::error($sformatf("%s step %0d: crossing entry at cycle %0d is outside the last landing %0d and the handshake %0d",
                                 kind, offset, entry_cycle, landed, first.done_cycle));

      // Keep the group for a second burst issued up to the cycle the first leaves, and start a new one after it
      kept = requests[2].path == requests[0].path && requests[2].lane == requests[0].lane;
      restarted = requests[2].lane != requests[0].lane && requests[2].path == 1'(next_path);
      accept_gap = second.issue_tile_cycle - first.done_tile_cycle;
      if (issue_cycle <= end_cycle) begin
        outcome = issue_cycle == end_cycle ? "issued as the group left" : "in the group";
        steps[issue_cycle == end_cycle ? "at" : "before"]++;
        if (!kept)
          mar_log::error($sformatf("%s step %0d: issued %s, on PATH %0d LANE %0d, group on %0d %0d", kind, offset,
                                   issue_cycle == end_cycle ? "in the cycle the group left" :
                                   $sformatf("%0d cycles before the group left", end_cycle - issue_cycle),
                                   requests[2].path, requests[2].lane, requests[0].path, requests[0].lane));
      end else begin
        if (issue_cycle == end_cycle + 1) steps["after"]++;
        if (accept_gap >= 0) begin
          outcome = $sformatf("new group, accepted %0d tile cycles after the handshake", accept_gap);
          steps["restart"]++;
        end else begin
          outcome = "new group, accepted before the handshake";
          steps["window"]++;
        end
        if (!restarted)
          mar_log::error($sformatf("%s step %0d: issued %0d cycles after the group left, on PATH %0d LANE %0d, group before on PATH %0d LANE %0d",
                                   kind, offset, int'(issue_cycle - end_cycle), requests[2].path, requests[2].lane,
                                   requests[0].path, requests[0].lane));
        if (restarted) next_path = !requests[2].path;

        // Check that the monitor saw the restart at the handshake
        if (accept_gap >= 0 && accept_gap <= 1) begin
          steps[accept_gap == 0 ? "handshake" : "handshake_after"]++;
          if (!second.group_restart || second.group_restart_same_cycle != (accept_gap == 0))
            mar_log::error($sformatf("%s step %0d: accepted %0d tile cycles after the last handshake, but not flagged as a restart",
                                     kind, offset, accept_gap));
        end
      end
      last_lane = requests[2].lane;
      env.progress($sformatf("%s step %0d: second issued at the group's end %s%0d, injected at landing %s%0d, group left at +%0d, handshake at +%0d, %s, PATH %0d LANE %0d then %0d %0d",
                             kind, offset, issue_cycle >= end_cycle ? "+" : "-",
                             issue_cycle >= end_cycle ? issue_cycle - end_cycle : end_cycle - issue_cycle,
                             requests[2].cycle >= landed ? "+" : "-",
                             requests[2].cycle >= landed ? requests[2].cycle - landed : landed - requests[2].cycle,
                             int'(end_cycle - landed), int'(first.done_cycle - landed), outcome, requests[0].path,
                             requests[0].lane, requests[2].path, requests[2].lane));
    end
  endtask

  // Crowd the north link of the corner with responses from the rest of row 0, so the corner's
  // own loose responses to the far corner find their Y output congested
  task fallback_hotspot();
    int corner = env.node(0, 0);
    int above = env.node(0, 1);
    int top = env.node(0, env.mesh_y - 1);
    int far = env.node(env.mesh_x - 1, env.mesh_y - 1);
    int threshold[2] = '{`MAR_THRESH_RESET, `MAR_THRESH_MAX};
    longint taken[2];
    longint at_source[2];
    longint refused[2];
    longint taken_before;
    longint source_before;
    longint refused_before;

    env.progress("load the north links of column 0 with responses from the other tiles of row 0");
    feeding = 1;
    for (int column = 1; column < env.mesh_x; column++) begin
      start_feed(top, 0, mar_ref_model::tile_address(env.node(column, 0), 40'h8_0000), 1 + 2 * column, 2, 15);
      start_feed(above, 0, mar_ref_model::tile_address(env.node(column, 0), 40'h8_8000), 1 + 2 * column, 2, 15);
    end
    env.mesh_cycles(300);

    // Read and write the corner from the far corner, first at the reset THRESH, then at the largest
    start_feed(far, 0, mar_ref_model::tile_address(corner, 40'h9_0000), 1, 4, 15, 8);
    start_feed(far, 1, mar_ref_model::tile_address(corner, 40'h9_8000), 5, 2, 15);
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) for (int tile = 0; tile < nodes; tile++) env.write_register(tile, `MAR_REG_THRESH, threshold[phase]);
      taken_before = mar_cover::count("fallback_taken");
      source_before = mar_cover::count("fallback_taken_at_source");
      refused_before = mar_cover::count("fallback_refused");
      env.mesh_cycles(2000);
      taken[phase] = mar_cover::count("fallback_taken") - taken_before;
      at_source[phase] = mar_cover::count("fallback_taken_at_source") - source_before;
      refused[phase] = mar_cover::count("fallback_refused") - refused_before;
      env.progress($sformatf("THRESH %0d, loose hops with two outputs: %0d preferred, %0d fallback, %0d of them at the source",
                             threshold[phase], refused[phase], taken[phase], at_source[phase]));
    end
    feeding = 0;

    if (taken[0] + taken[1] == 0) mar_log::error("no loose head took its fallback output, so the case was not reached");
    if (at_source[0] + at_source[1] == 0) mar_log::error("no loose head took its fallback output at its source router");
  endtask

  // Bound the attempts of a test whose case depends on the seed
  int reach_attempts = 3;

  // Count first-cycle checks on s_axi
  int first_cycle_checked = 0;

  task drain();
    bit idle;
    env.wait_idle(idle_limit, idle);
  endtask

  // Count transactions that a tile has accepted on s_axi and not yet answered
  function int open_at(int tile);
    mar_axi_manager manager = env.managers[tile];
    int count = 0;
    foreach (manager.reads_by_id[id]) count += manager.reads_by_id[id].size();
    foreach (manager.writes_by_id[id]) count += manager.writes_by_id[id].size();
    return count;
  endfunction

  // Fail a reset step that found nothing in flight, as its case needs traffic under way
  // Add random traffic while nothing is in flight at or toward a tile, or anywhere for tile -1,
  // because on some seeds eight transactions per tile finish before the reset meant to meet them
  task add_traffic_until_open(int tile);
    for (int attempt = 1; attempt < reach_attempts && (tile < 0 ? open_anywhere() : open_around(tile)) == 0; attempt++) begin
      env.progress($sformatf("attempt %0d: nothing in flight %s, adding traffic", attempt,
                             tile < 0 ? "anywhere" : $sformatf("at or toward tile %0d", tile)));
      random_traffic(`MAR_MODE_DP, 8, 10);
      env.mesh_cycles(100);
    end
  endtask

  function void require_open(int open, string what);
    env.progress($sformatf("%s with %0d transactions accepted and not answered", what, open));
    if (open == 0) mar_log::error($sformatf("%s found no transaction in flight, so the case was not reached", what));
  endfunction

  function int open_around(int tile);
    return open_at(tile) + open_toward(tile);
  endfunction

  function int open_anywhere();
    int count = 0;
    for (int tile = 0; tile < nodes; tile++) count += open_at(tile);
    return count;
  endfunction

  // Count transactions that other tiles have accepted toward a tile and not yet answered
  function int open_toward(int tile);
    mar_axi_manager manager;
    int count = 0;
    for (int other = 0; other < nodes; other++) begin
      if (other == tile) continue;
      manager = env.managers[other];
      foreach (manager.reads_by_id[id])
        foreach (manager.reads_by_id[id][index]) if (manager.reads_by_id[id][index].dest == tile) count++;
      foreach (manager.writes_by_id[id])
        foreach (manager.writes_by_id[id][index]) if (manager.writes_by_id[id][index].dest == tile) count++;
    end
    return count;
  endfunction

  // Read memory model counts
  function int memory_bs(int tile, bit [13:0] wide_id);
    return env.memories[tile].b_taken.exists(wide_id) ? env.memories[tile].b_taken[wide_id] : 0;
  endfunction

  function int memory_rlasts(int tile, bit [13:0] wide_id);
    return env.memories[tile].rlast_taken.exists(wide_id) ? env.memories[tile].rlast_taken[wide_id] : 0;
  endfunction

  function bit presented(virtual mar_axi_if #(.ID_W(8)) port, mar_axi_txn txn);
    if (txn.write) return port.awvalid === 1'b1 && port.awid == txn.id && port.awaddr == txn.addr;
    return port.arvalid === 1'b1 && port.arid == txn.id && port.araddr == txn.addr;
  endfunction

  // Check that each request is offered in the first tile cycle after the tile's own reset
  task check_offer_after_tile_reset(int tile, mar_axi_txn txns[$]);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    int edges = 0;
    bit offered_before = 0;

    // Wait out the synchronized reset
    do begin
      @(posedge port.clk);
      edges++;
    end while (port.domain_rst_n !== 1'b0 && edges < 400);
    do begin
      offered_before = port.awvalid === 1'b1 || port.arvalid === 1'b1;
      @(posedge port.clk);
      edges++;
    end while (port.domain_rst_n !== 1'b1 && edges < 800);
    if (port.domain_rst_n !== 1'b1) begin
      mar_log::error($sformatf("tile %0d: its synchronized reset never ended", tile));
      return;
    end

    // This edge samples the first cycle out of reset
    if (offered_before) mar_log::error($sformatf("tile %0d offered a request while in reset", tile));
    foreach (txns[index]) begin
      first_cycle_checked++;
      if (!presented(port, txns[index]))
        mar_log::error($sformatf("%s: not offered in the first tile cycle after the tile's reset", txns[index].describe()));
    end
  endtask

  // Offer a request in the first tile cycle that begins after the mesh domain leaves reset, three mesh
  // cycles after the input. Call it in the cycle of the input's release, as the check below.
  task offer_after_mesh_reset(int tile, mar_axi_txn txn);
    env.mesh_cycles(3);
    env.managers[tile].submit(txn);
  endtask

  // Check from the cycle of the input's release that the request is presented in the first tile cycle
  // that begins after the mesh domain leaves reset, and not in the cycle before
  task check_offer_after_mesh_reset(int tile, mar_axi_txn txn);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    bit held;
    bit offered_before;
    env.mesh_cycles(3);

    // A request held at the port from before the reset goes first
    held = txn.write ? port.awvalid === 1'b1 : port.arvalid === 1'b1;
    @(posedge port.clk);
    offered_before = txn.write ? port.awvalid === 1'b1 : port.arvalid === 1'b1;
    @(posedge port.clk);
    if (held) return;
    first_cycle_checked++;
    if (offered_before || !presented(port, txn))
      mar_log::error($sformatf("%s: not offered in the first tile cycle after the mesh reset", txn.describe()));
  endtask

  // Check that a request offered after a reset completed with OKAY. The model compares its data.
  function void check_completed(mar_axi_txn txn, string what);
    bit okay = txn.done && !txn.abandoned;
    if (txn.write) okay &= txn.bresp == `MAR_RESP_OKAY;
    else okay &= txn.rresp.size() == txn.beats();
    foreach (txn.rresp[beat]) okay &= txn.rresp[beat] == `MAR_RESP_OKAY;
    if (!okay)
      mar_log::error($sformatf("%s offered in the first cycle after %s: done %0d abandoned %0d, not answered with OKAY",
                               txn.describe(), what, txn.done, txn.abandoned));
  endfunction

  // Make an APB access, whose setup phase starts at the next mesh edge
  task apb_access(int tile, bit write, bit [11:0] offset, bit [31:0] data, string what);
    bit [31:0] read_data;
    string access;
    if (write) begin
      env.write_register(tile, offset, data);
      access = "write";
    end else begin
      env.read_register(tile, offset, read_data);
      access = $sformatf("read returning 0x%08h", read_data);
    end
    env.progress($sformatf("tile %0d APB %s of 0x%03h after %s", tile, access, offset, what));
  endtask

  // Check that an APB setup phase is presented in the mesh cycle that this edge begins, and not before
  task check_apb_setup(int tile, string what);
    virtual mar_apb_if port = env.apbs[tile].vif;
    bit select_before = port.psel === 1'b1;
    @(posedge env.resets.mesh_clk);
    if (select_before || port.psel !== 1'b1 || port.penable !== 1'b0)
      mar_log::error($sformatf("tile %0d: no APB setup phase in the first mesh cycle after %s", tile, what));
  endtask

  // Wait for the tile edge at which the last synchronizer stage takes the release of the tile's reset
  task wait_tile_release(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    int edges = 0;
    do begin
      @(posedge port.clk);
      edges++;
    end while (port.domain_rst_n !== 1'b0 && edges < 400);
    do begin
      @(posedge port.clk);
      edges++;
    end while (!(port.domain_rst_early_n === 1'b1 && port.domain_rst_n === 1'b0) && edges < 800);
  endtask

  // Read a register in the first mesh cycle that begins after the tile's synchronized reset ends
  task apb_after_tile_reset(int tile, bit [11:0] offset);
    fork
      begin
        wait_tile_release(tile);
        apb_access(tile, 0, offset, 0, "the tile's reset");
      end
      begin
        wait_tile_release(tile);
        @(posedge env.resets.mesh_clk);
        check_apb_setup(tile, "the tile's reset");
      end
    join
  endtask

  // Count the groups of a set with a response before a time and an older transaction still open at it
  function int groups_straddling(mar_axi_txn txns[$], time moment);
    int count = 0;
    for (int direction = 0; direction < 2; direction++) begin
      bit found = 0;
      foreach (txns[earlier]) begin
        if (int'(txns[earlier].write) != direction || !txns[earlier].done || txns[earlier].done_time > moment) continue;
        foreach (txns[later])
          if (int'(txns[later].write) == direction && txns[later].issued &&
              txns[later].issue_time < txns[earlier].done_time && (!txns[later].done || txns[later].done_time > moment))
            found = 1;
      end
      if (found) count++;
    end
    return count;
  endfunction

  // Watch a tile's B channel held low while Bs of one ID that the memory has answered wait behind it
  task watch_held_b(int tile, int target, bit [7:0] id, mar_axi_txn writes[$], output int held_cycles,
                    output int most_waiting);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    bit [13:0] wide_id = {6'(tile), id};
    int start = memory_bs(target, wide_id);
    int answered;
    int waiting;
    int cycles = 0;
    bit open_left = 1;
    bit oldest_found;
    held_cycles = 0;
    most_waiting = 0;
    while (open_left && cycles < 200000) begin
      @(posedge port.clk);
      cycles++;
      if (port.bvalid === 1'b1 && port.bready !== 1'b1 && port.bid == id) begin
        // Count pieces answered or held
        answered = 0;
        oldest_found = 0;
        foreach (writes[index]) begin
          if (writes[index].done) answered += writes[index].packets();
          else if (!oldest_found) begin
            answered += writes[index].packets();
            oldest_found = 1;
          end
        end
        waiting = memory_bs(target, wide_id) - start - answered;
        if (waiting > 0) held_cycles++;
        if (waiting > most_waiting) most_waiting = waiting;
      end
      open_left = 0;
      foreach (writes[index]) if (!writes[index].done && !writes[index].abandoned) open_left = 1;
    end
  endtask

  // Reset a tile that others are reading from
  task tile_reset_reads();
    int target = nodes / 2;
    int reading = 0;
    for (int attempt = 1; attempt <= reach_attempts && reading == 0; attempt++) begin
      for (int tile = 0; tile < nodes; tile++) begin
        if (tile == target) continue;
        for (int index = 0; index < 12; index++)
          env.managers[tile].submit(make(0, 8'(index % 3), mar_ref_model::tile_address(target, 40'(tile * 4096 + index * 256)), 15, 4));
      end
      env.mesh_cycles(150);

      // Reset only with reads of other tiles outstanding toward the target
      reading = env.reads_toward(target);
      if (reading == 0) begin
        env.progress($sformatf("attempt %0d: no read outstanding toward tile %0d, draining to try again", attempt, target));
        drain();
        continue;
      end
      env.progress($sformatf("reset tile %0d with %0d reads of other tiles outstanding toward it", target, reading));
      env.reset_tile(target, 40);
      env.wait_isolation_end(target);
    end
    if (reading == 0)
      mar_log::error($sformatf("tile reset while others read from it not reached: no read outstanding toward tile %0d in %0d attempts",
                               target, reach_attempts));
    env.progress("tile open again, reading once more");
    for (int tile = 0; tile < nodes; tile++)
      env.managers[tile].submit(make(0, 8'h1, mar_ref_model::tile_address(target, 40'h9000), 7, 4));
  endtask

  // Run exclusive pairs with other reads in flight
  task exclusive_pairs();
    int far = nodes - 1;
    bit [39:0] addr = mar_ref_model::tile_address(far, 40'h8_0040);
    mar_axi_txn read_txn;
    mar_axi_txn write_txn;
    mar_axi_txn others[$];
    int in_flight;
    for (int round = 0; round < 4; round++) begin
      others.delete();
      for (int index = 0; index < 6; index++) begin
        others.push_back(make(0, 8'(index + 1), mar_ref_model::tile_address(far, 40'h8_1000 + 40'(index * 256)), 15, 4));
        env.managers[0].submit(others[index]);
      end
      read_txn = make(0, 8'h12, addr + 40'(round * 64), 1, 4);
      read_txn.lock = 1;
      transfer(0, read_txn);

      // Check that other reads were outstanding when the exclusive read was accepted
      in_flight = 0;
      foreach (others[index])
        if (others[index].issued && others[index].issue_time < read_txn.issue_time &&
            (!others[index].done || others[index].done_time > read_txn.issue_time))
          in_flight++;
      env.progress($sformatf("round %0d: exclusive read accepted with %0d other reads outstanding", round, in_flight));
      if (in_flight == 0)
        mar_log::error($sformatf("round %0d: no other read was in flight when the exclusive read was accepted, so the case was not reached",
                                 round));
      if (read_txn.rresp.size() > 0 && read_txn.rresp[0] != `MAR_RESP_EXOKAY)
        mar_log::error($sformatf("exclusive read answered %0d", read_txn.rresp[0]));
      write_txn = make(1, 8'h12, addr + 40'(round * 64), 1, 4);
      write_txn.lock = 1;
      transfer(0, write_txn);
      if (write_txn.bresp != `MAR_RESP_EXOKAY)
        mar_log::error($sformatf("exclusive write answered %0d, expected EXOKAY", write_txn.bresp));
    end
  endtask

  // Stall the target's responses under same-ID writes
  task stalled_write_responses();
    int target = nodes - 1;
    mar_axi_txn writes[$];
    mar_axi_txn txn;
    int held_cycles = 0;
    int most_waiting = 0;
    for (int attempt = 1; attempt <= reach_attempts && held_cycles == 0; attempt++) begin
      writes.delete();
      foreach (env.managers[tile]) env.managers[tile].bready_percent = 30;
      for (int tile = 1; tile < nodes - 1; tile++)
        for (int index = 0; index < 10; index++)
          env.managers[tile].submit(make(0, 8'h2, mar_ref_model::tile_address(target, 40'(index * 256)), 15, 4));
      for (int index = 0; index < 24; index++) begin
        txn = make(1, 8'h6, mar_ref_model::tile_address(target, 40'hA_0000 + 40'(index * 64)), 3 + index % 5, 4);
        writes.push_back(txn);
        env.managers[0].submit(txn);
      end
      for (int index = 0; index < 24; index++)
        env.managers[0].submit(make(0, 8'h6, mar_ref_model::tile_address(target, 40'hA_0000 + 40'(index * 64)), 3, 4));

      // Watch the held B channel
      watch_held_b(0, target, 8'h6, writes, held_cycles, most_waiting);
      env.progress($sformatf("attempt %0d: B held with Bs of ID 6 waiting behind it in %0d tile cycles, at most %0d waiting",
                             attempt, held_cycles, most_waiting));
      if (held_cycles == 0) drain();
    end
    if (held_cycles == 0)
      mar_log::error($sformatf("stalled write responses not reached: tile 0 never held a B with Bs of its ID waiting behind it, in %0d attempts",
                               reach_attempts));
  endtask

  // Write a mode and map change in mid burst
  task mode_change_mid_burst();
    int far = nodes - 1;
    mar_axi_txn txn;
    mar_axi_txn write_txn;
    bit [31:0] data;
    bit reached = 0;
    for (int attempt = 1; attempt <= reach_attempts && !reached; attempt++) begin
      txn = make(0, 8'h1, mar_ref_model::tile_address(far, 40'hB_0000), 255, 4);
      write_txn = make(1, 8'h2, mar_ref_model::tile_address(far, 40'hB_1000), 255, 4);
      env.managers[0].submit(txn);
      env.managers[0].submit(write_txn);
      env.mesh_cycles(60);
      env.progress("write mode and tile base while the bursts run");
      env.write_register(0, `MAR_REG_CTRL, 32'h31);

      // Check the bursts under way
      reached = write_txn.issued && write_txn.w_beats_taken > 0 && write_txn.w_beats_taken < write_txn.beats() &&
          txn.issued && !txn.done;
      env.progress($sformatf("attempt %0d: CTRL written after %0d of %0d W beats, with %0d of %0d R beats returned",
                             attempt, write_txn.w_beats_taken, write_txn.beats(), txn.rdata.size(), txn.beats()));
      env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h01);
      env.read_register(0, `MAR_REG_CTRL, data);
      env.wait_change_applied(0);
      wait_done(txn);
      env.progress("new map in force: the old apertures decode to DECERR, the new ones work");
      transfer(0, make(0, 8'h1, mar_ref_model::tile_address(far, 40'hB_0000), 3, 4));
      transfer(0, make(1, 8'h1, 40'h01_0000_0000 | mar_ref_model::tile_address(far, 40'hB_2000), 3, 4));
      transfer(0, make(0, 8'h1, 40'h01_0000_0000 | mar_ref_model::tile_address(far, 40'hB_2000), 3, 4));
      env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h0);
      env.write_register(0, `MAR_REG_CTRL, 32'h32);
      env.wait_change_applied(0);
      if (!reached) drain();
    end
    if (!reached)
      mar_log::error($sformatf("mode change in mid burst not reached: no W burst part-way with the read in flight when CTRL was written, in %0d attempts",
                               reach_attempts));
  endtask

  // Reset the requester in mid write burst, then write at once
  task tile_reset_mid_write();
    int far = nodes - 1;
    mar_axi_txn bursts[2];
    mar_axi_txn open_burst;
    mar_axi_txn txn;
    mar_axi_txn first[$];
    for (int attempt = 1; attempt <= reach_attempts && open_burst == null; attempt++) begin
      env.managers[0].valid_gap_percent = 60;
      bursts[0] = make(1, 8'h1, mar_ref_model::tile_address(far, 40'hC_0000), 63, 4);
      bursts[1] = make(1, 8'h1, mar_ref_model::tile_address(far, 40'hC_1000), 63, 4);
      env.managers[0].submit(bursts[0]);
      env.managers[0].submit(bursts[1]);
      env.mesh_cycles(70);

      // Reset only while an accepted burst has taken some of its W beats and not all
      foreach (bursts[index])
        if (bursts[index].issued && bursts[index].w_beats_taken > 0 && bursts[index].w_beats_taken < bursts[index].beats())
          open_burst = bursts[index];
      if (open_burst == null) begin
        env.progress($sformatf("attempt %0d: no W burst part-way (%0d and %0d of 64 beats taken), draining to try again",
                               attempt, bursts[0].w_beats_taken, bursts[1].w_beats_taken));
        env.managers[0].valid_gap_percent = 0;
        drain();
        continue;
      end
      env.progress($sformatf("reset tile 0 after %0d of the 64 W beats of its burst to 0x%010h", open_burst.w_beats_taken,
                             open_burst.addr));
      env.reset_tile(0, 40);
      env.managers[0].valid_gap_percent = 0;
      txn = make(1, 8'h1, mar_ref_model::tile_address(far, 40'hC_2000), 7, 4);
      env.managers[0].submit(txn);
      first.push_back(txn);
      check_offer_after_tile_reset(0, first);
      wait_done(txn);
      check_completed(txn, "the tile's reset");
      env.wait_isolation_end(0);
      transfer(0, make(0, 8'h1, mar_ref_model::tile_address(far, 40'hC_2000), 7, 4));
    end
    if (open_burst == null)
      mar_log::error($sformatf("tile reset in mid write burst not reached: no W burst part-way at tile 0 in %0d attempts",
                               reach_attempts));
  endtask

  // Reset the mesh in mid write bursts on both ports, then access at once
  task mesh_reset_mid_burst();
    int far = nodes - 1;
    mar_axi_txn write_burst;
    mar_axi_txn txn;
    mar_axi_txn read_txn;
    string missing = "not tried";
    for (int attempt = 1; attempt <= reach_attempts && missing != ""; attempt++) begin
      foreach (env.managers[tile]) env.managers[tile].early_w_percent = 0;
      env.memories[far].wready_percent = 20;
      env.managers[0].valid_gap_percent = 50;
      write_burst = make(1, 8'h1, mar_ref_model::tile_address(far, 40'hD_0000), 255, 4);
      env.managers[0].submit(write_burst);
      env.managers[1].submit(make(0, 8'h1, mar_ref_model::tile_address(far, 40'hD_4000), 255, 4));
      env.managers[1].submit(make(0, 8'h2, mar_ref_model::tile_address(0, 40'hD_4000), 255, 4));

      // Wait for W part-way on both ports with reads pending. The first piece reaches m_axi after
      // about 120 cycles and then takes a beat in five cycles on average.
      for (int cycle = 0; cycle < 2000; cycle++) begin
        missing = "";
        if (!write_burst.issued || write_burst.w_beats_taken == 0 || write_burst.w_beats_taken >= write_burst.beats())
          missing = "no W burst part-way on s_axi of tile 0";
        else if (env.memories[far].w_burst_beats == 0)
          missing = $sformatf("no W burst part-way on m_axi of tile %0d", far);
        else if (open_at(1) == 0)
          missing = "no read of tile 1 pending";
        if (missing == "") break;
        env.mesh_cycles(1);
      end
      if (missing != "") begin
        env.progress($sformatf("attempt %0d: %s, draining to try again", attempt, missing));
        env.memories[far].wready_percent = 100;
        env.managers[0].valid_gap_percent = 0;
        drain();
        continue;
      end
      env.progress($sformatf("mesh reset after %0d of 256 W beats on s_axi, %0d beats into a W burst on m_axi of tile %0d, %0d reads of tile 1 pending",
                             write_burst.w_beats_taken, env.memories[far].w_burst_beats, far, open_at(1)));
      env.reset_mesh(40);
      env.memories[far].wready_percent = 100;
      env.managers[0].valid_gap_percent = 0;
      txn = make(1, 8'h1, mar_ref_model::tile_address(far, 40'hD_8000), 3, 4);
      read_txn = make(0, 8'h1, mar_ref_model::tile_address(far, 40'hD_9000), 3, 4);
      fork
        offer_after_mesh_reset(1, txn);
        offer_after_mesh_reset(0, read_txn);
        check_offer_after_mesh_reset(1, txn);
        check_offer_after_mesh_reset(0, read_txn);
      join
      if (first_cycle_checked < 2) mar_log::error("an older request was still held at the port in the first cycle after the mesh reset");
      wait_done(txn);
      wait_done(read_txn);
      check_completed(txn, "the mesh reset");
      check_completed(read_txn, "the mesh reset");
      transfer(1, make(0, 8'h3, mar_ref_model::tile_address(far, 40'hD_8000), 3, 4));
    end
    if (missing != "")
      mar_log::error($sformatf("mesh reset in mid burst not reached in %0d attempts: %s", reach_attempts, missing));
  endtask

  // Write the own aperture, then an unmapped address, with one ID
  task own_write_then_decerr();
    mar_axi_txn first;
    mar_axi_txn second;
    int waiting = 0;
    bit open;
    env.memories[0].latency = 200;
    for (int round = 0; round < 4; round++) begin
      first = make(1, 8'h4, mar_ref_model::tile_address(0, 40'hE_0000 + 40'(round * 64)), 3, 4);
      second = make(1, 8'h4, 40'h20_0000_0000 + 40'(round * 64), 3, 4);
      env.managers[0].submit(first);
      env.managers[0].submit(second);
      offered_while_open(second, first, open);
      if (open) waiting++;
      wait_done(second);
      if (first.bresp != `MAR_RESP_OKAY || second.bresp != `MAR_RESP_DECERR)
        mar_log::error($sformatf("Bs were %0d then %0d, expected OKAY then DECERR", first.bresp, second.bresp));
    end
    require_waiting(waiting, "unmapped write", "own-aperture write");
  endtask

  // Wait until a request is offered on s_axi, and tell whether an earlier one still had no response then
  task offered_while_open(mar_axi_txn later, mar_axi_txn earlier, output bit open);
    int cycles = 0;
    while (!later.presented && cycles < 5000) begin
      env.mesh_cycles(1);
      cycles++;
    end
    open = later.presented && !earlier.done;
  endtask

  function void require_waiting(int rounds, string later, string earlier);
    env.progress($sformatf("the %s was offered before the %s's B in %0d of 4 rounds", later, earlier, rounds));
    if (rounds == 0)
      mar_log::error($sformatf("the %s was never offered while the %s was outstanding, so the case was not reached",
                               later, earlier));
  endfunction

  // Change the target's mode between responses of one group
  task target_mode_change();
    int target = nodes - 1;
    mar_axi_txn group[$];
    mar_axi_txn txn;
    bit [31:0] control;
    int modes[2] = '{`MAR_MODE_OE, `MAR_MODE_DP};
    int straddled[2] = '{0, 0};

    // Every requester stays in dual-path mode, so every response must land with MODE 2 whatever the target's mode
    mode_under_test = `MAR_MODE_DP;
    mar_probe::clear_head_log();
    mar_probe::head_log_on = 1;
    for (int attempt = 1; attempt <= reach_attempts && (straddled[0] == 0 || straddled[1] == 0); attempt++) begin
      group.delete();
      for (int index = 0; index < 16; index++) begin
        txn = make(index % 2, 8'h5, mar_ref_model::tile_address(target, 40'hF_0000 + 40'((index / 2) * 512)), 15, 4);
        group.push_back(txn);
        env.managers[0].submit(txn);
      end
      for (int tile = 1; tile < nodes - 1; tile++)
        for (int index = 0; index < 4; index++)
          env.managers[tile].submit(make(0, 8'h1, mar_ref_model::tile_address(target, 40'(index * 256)), 15, 4));
      env.progress("target switches to odd-even and back while responses flow");

      // Write each change once a group of tile 0 has had a response and still waits for an older transaction
      foreach (modes[change]) begin
        if (change > 0) env.mesh_cycles(50);
        for (int cycle = 0; cycle < 5000 && groups_straddling(group, $time) == 0; cycle++) env.mesh_cycles(1);
        control = env.model.pending[target][`MAR_REG_CTRL];
        control[1:0] = modes[change][1:0];
        env.write_register(target, `MAR_REG_CTRL, control);
        straddled[change] = groups_straddling(group, $time);
        env.wait_change_applied(target);
      end
      env.progress($sformatf("attempt %0d: groups of tile 0 between two responses at the mode writes: %0d and %0d",
                             attempt, straddled[0], straddled[1]));
      if (straddled[0] == 0 || straddled[1] == 0) drain();
    end
    if (straddled[0] == 0 || straddled[1] == 0)
      mar_log::error($sformatf("target mode change between two responses of one group not reached in %0d attempts",
                               reach_attempts));
  endtask

  // Reset the mesh alone in mid traffic, then access s_axi and APB in the first cycle after
  task mesh_reset_alone();
    int open = 0;
    mar_axi_txn reads[];
    foreach (env.managers[tile]) env.managers[tile].early_w_percent = 0;
    env.write_register(0, `MAR_REG_THRESH, 32'd9);
    for (int attempt = 1; attempt <= reach_attempts && open == 0; attempt++) begin
      random_traffic(`MAR_MODE_DP, 10, 20);
      env.mesh_cycles(300);

      // Reset only with transactions in flight
      foreach (env.managers[tile]) open += open_at(tile);
      if (open == 0) begin
        env.progress($sformatf("attempt %0d: no transaction in flight, draining to try again", attempt));
        drain();
        continue;
      end
      env.progress($sformatf("mesh reset in mid traffic, with %0d transactions accepted and not answered", open));
      env.reset_mesh(40);
      foreach (env.managers[tile]) begin
        env.managers[tile].cancel_unissued();
        env.managers[tile].valid_gap_percent = 0;
      end

      // Access APB and s_axi in the first cycle
      reads = new[nodes];
      fork
        begin
          env.mesh_cycles(2);
          apb_access(0, 0, `MAR_REG_THRESH, 0, "a mesh reset");
        end
        begin
          env.mesh_cycles(2);
          apb_access(1 % nodes, 1, `MAR_REG_THRESH, 32'd11, "a mesh reset");
        end
        begin
          env.mesh_cycles(3);
          fork
            check_apb_setup(0, "a mesh reset");
            check_apb_setup(1 % nodes, "a mesh reset");
          join
        end
        begin
          for (int tile = 0; tile < nodes; tile++) begin
            automatic int index = tile;
            reads[index] = make(0, 8'h7, mar_ref_model::tile_address((index + 1) % nodes, 40'h1_0000), 1, 4);
            fork
              offer_after_mesh_reset(index, reads[index]);
              check_offer_after_mesh_reset(index, reads[index]);
            join_none
          end
          wait fork;
        end
      join
      env.progress($sformatf("%0d requests offered in the first cycle after the mesh reset", first_cycle_checked));
      if (first_cycle_checked == 0) mar_log::error("no tile offered a request in the first cycle after the mesh reset");
      foreach (reads[tile]) begin
        wait_done(reads[tile]);
        check_completed(reads[tile], "the mesh reset");
      end
      read_all_registers(1 % nodes);
    end
    if (open == 0)
      mar_log::error($sformatf("mesh reset in mid traffic not reached: no transaction in flight in %0d attempts", reach_attempts));
  endtask

  // Reset one tile alone in mid traffic, then access s_axi and APB in the first cycle after
  task tile_reset_alone();
    int target = 1 % nodes;
    int own = 0;
    int toward = 0;
    mar_axi_txn first[$];
    env.write_register(target, `MAR_REG_THRESH, 32'd9);
    for (int attempt = 1; attempt <= reach_attempts && own + toward == 0; attempt++) begin
      random_traffic(`MAR_MODE_DP, 10, 20);
      env.mesh_cycles(300);

      // Reset only with transactions in flight at the tile or toward it
      own = open_at(target);
      toward = open_toward(target);
      if (own + toward == 0) begin
        env.progress($sformatf("attempt %0d: nothing in flight at tile %0d, draining to try again", attempt, target));
        drain();
        continue;
      end
      env.progress($sformatf("tile %0d reset in mid traffic, with %0d of its own and %0d of other tiles' transactions toward it in flight",
                             target, own, toward));
      env.reset_tile(target, 40);
      env.managers[target].valid_gap_percent = 0;
      first.push_back(make(0, 8'h7, mar_ref_model::tile_address(0, 40'h1_0000), 1, 4));
      first.push_back(make(1, 8'h7, mar_ref_model::tile_address(0, 40'h1_1000), 1, 4));
      foreach (first[index]) env.managers[target].submit(first[index]);
      fork
        check_offer_after_tile_reset(target, first);
        apb_after_tile_reset(target, `MAR_REG_THRESH);
      join
      env.wait_isolation_end(target);
      foreach (first[index]) begin
        wait_done(first[index]);
        check_completed(first[index], "the tile's reset");
      end
    end
    if (own + toward == 0)
      mar_log::error($sformatf("tile reset in mid traffic not reached: nothing in flight at tile %0d in %0d attempts", target,
                               reach_attempts));
  endtask

  // Hold the mesh reset 1,000 cycles while the tiles run
  task mesh_reset_hold();
    mar_axi_txn txn;
    env.progress("hold the mesh reset for 1000 cycles");
    env.resets.mesh_rst_n <= 1'b0;
    env.mesh_cycles(5);
    txn = make(1, 8'h1, mar_ref_model::tile_address(nodes - 1, 40'h1_2000), 3, 4);
    env.managers[0].submit(txn);
    env.managers[0].submit(make(0, 8'h1, mar_ref_model::tile_address(nodes - 1, 40'h1_3000), 3, 4));
    env.mesh_cycles(995);
    if (txn.issued || env.managers[0].write_beats != 0 || env.managers[0].reads_by_id.size() != 0)
      mar_log::error("the s_axi port accepted a transfer while the mesh was in reset");
    for (int tile = 0; tile < nodes; tile++) env.model.reset_registers(tile);
    env.resets.mesh_rst_n <= 1'b1;
    wait_done(txn);
  endtask

  // Reset the mesh while the memory holds AWREADY low
  task mesh_reset_aw_held();
    int far = nodes - 1;
    mar_axi_txn txn;
    env.memories[far].hold_awready = 1;
    env.managers[0].submit(make(1, 8'h1, mar_ref_model::tile_address(far, 40'h1_4000), 3, 4));
    env.mesh_cycles(200);

    // Check that the AW waits at the memory with all its W beats already taken
    if (env.memories[far].vif.awvalid !== 1'b1 || env.memories[far].w_beats.size() != 4)
      mar_log::error($sformatf("m_axi AWVALID %b with %0d W beats taken before the reset, so the case was not reached",
                               env.memories[far].vif.awvalid, env.memories[far].w_beats.size()));
    env.progress("mesh reset with AW held at the memory");
    env.reset_mesh(40);
    env.mesh_cycles(20);
    if (env.memories[far].vif.awvalid !== 1'b1)
      mar_log::error("m_axi AWVALID fell during the mesh reset while AWREADY was held low");
    env.memories[far].hold_awready = 0;
    txn = make(1, 8'h2, mar_ref_model::tile_address(far, 40'h1_5000), 3, 4);
    env.managers[0].submit(txn);
    wait_done(txn);
    transfer(0, make(0, 8'h2, mar_ref_model::tile_address(far, 40'h1_5000), 3, 4));
  endtask

  // Reset the mesh alone while RVALID and BVALID wait for READY
  task mesh_reset_rvalid_held();
    int far = nodes - 1;
    int waited = 0;
    mar_axi_txn read_txn;
    mar_axi_txn write_txn;
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[0].vif;
    env.managers[0].rready_percent = 0;
    env.managers[0].bready_percent = 0;
    read_txn = make(0, 8'h3, mar_ref_model::tile_address(far, 40'h1_6000), 15, 4);
    write_txn = make(1, 8'h4, mar_ref_model::tile_address(far, 40'h1_7000), 0, 4);
    env.managers[0].submit(read_txn);
    env.managers[0].submit(write_txn);

    // Wait until both responses are presented and held
    while (!(port.rvalid === 1'b1 && port.bvalid === 1'b1) && waited < 4000) begin
      env.mesh_cycles(1);
      waited++;
    end
    if (port.rvalid !== 1'b1 || port.bvalid !== 1'b1) begin
      mar_log::error($sformatf("RVALID %b BVALID %b after %0d cycles, so the case was not reached", port.rvalid,
                               port.bvalid, waited));
      return;
    end

    env.progress("mesh reset with RVALID and BVALID held by READY low");
    env.reset_mesh(40);
    env.mesh_cycles(8);
    if (port.rvalid !== 1'b1 || port.bvalid !== 1'b1)
      mar_log::error($sformatf("RVALID %b BVALID %b after the mesh reset, both were presented and waiting for READY",
                               port.rvalid, port.bvalid));

    // Take the held beat and B, then access the port again
    env.managers[0].rready_percent = 100;
    env.managers[0].bready_percent = 100;
    env.mesh_cycles(100);
    if (env.managers[0].stale_taken != 2)
      mar_log::error($sformatf("%0d of the two held responses were taken after the reset", env.managers[0].stale_taken));
    env.progress("write and read back after the reset");
    transfer(0, make(1, 8'h5, mar_ref_model::tile_address(far, 40'h1_7100), 3, 4));
    transfer(0, make(0, 8'h5, mar_ref_model::tile_address(far, 40'h1_7100), 3, 4));
  endtask

  // Reset the mesh alone while a burst's W beats wait ahead of its AW
  task mesh_reset_early_w();
    int far = nodes - 1;
    mar_axi_manager manager = env.managers[0];
    mar_axi_txn first;
    mar_axi_txn second;
    mar_axi_txn reads[2];

    // Offer three of four W beats with the AW held back
    env.progress("offer W beats ahead of their AW");
    manager.early_w_beats = 3;
    manager.max_writes = 0;
    first = make(1, 8'h9, mar_ref_model::tile_address(far, 40'h1_8000), 3, 4);
    manager.submit(first);
    manager.early_w[first.serial] = 1;
    env.mesh_cycles(100);
    if (manager.vif.wvalid !== 1'b1 || manager.vif.awvalid === 1'b1)
      mar_log::error($sformatf("WVALID %b AWVALID %b before the reset, so the case was not reached",
                               manager.vif.wvalid, manager.vif.awvalid));
    if (manager.write_beats != 0)
      mar_log::error($sformatf("s_axi took %0d W beats before their AW", manager.write_beats));

    // Reset the mesh, then let the AW go and follow it with a second burst of the same ID
    env.progress("mesh reset with W beats waiting for their AW");
    env.reset_mesh(40);
    manager.max_writes = 16;
    second = make(1, 8'h9, mar_ref_model::tile_address(far, 40'h1_8100), 3, 4);
    manager.submit(second);
    wait_done(first);
    wait_done(second);
    if (first.bresp != `MAR_RESP_OKAY || second.bresp != `MAR_RESP_OKAY)
      mar_log::error($sformatf("BRESP %0d and %0d, both bursts were offered whole after the reset", first.bresp,
                               second.bresp));

    // Read both bursts back
    env.progress("read both bursts back");
    reads[0] = make(0, 8'hA, mar_ref_model::tile_address(far, 40'h1_8000), 3, 4);
    reads[1] = make(0, 8'hA, mar_ref_model::tile_address(far, 40'h1_8100), 3, 4);
    foreach (reads[index]) transfer(0, reads[index]);
    manager.early_w_beats = 0;
  endtask

  // Pulse each reset for its shortest lengths in mid traffic, with an access right after
  task reset_short_pulses();
    int target = nodes / 2;
    longint mesh_before;
    longint tile_before;
    foreach (env.managers[tile]) env.managers[tile].early_w_percent = 0;
    for (int pulse = 1; pulse <= 2; pulse++) begin
      random_traffic(`MAR_MODE_DP, 8, 10);
      env.mesh_cycles(250);
      add_traffic_until_open(-1);
      env.progress($sformatf("mesh reset of %0d cycles", pulse));
      mesh_before = mar_cover::count("reset_mesh_alone_first_cycle_access");
      require_open(open_anywhere(), $sformatf("the %0d-cycle mesh reset", pulse));
      env.reset_mesh(pulse);
      foreach (env.managers[tile]) begin
        env.managers[tile].submit(make(0, 8'h20, mar_ref_model::tile_address((tile + 1) % nodes, 40'h1_A000 + 40'(pulse * 256)), 3, 4));
        env.managers[tile].submit(make(1, 8'h21, mar_ref_model::tile_address((tile + 2) % nodes, 40'h1_B000 + 40'(tile * 512 + pulse * 64)), 3, 4));
      end
      env.mesh_cycles(40);
      if (mar_cover::count("reset_mesh_alone_first_cycle_access") == mesh_before)
        mar_log::error($sformatf("no busy port saw an access in its first cycle after the %0d-cycle mesh reset", pulse));

      random_traffic(`MAR_MODE_DP, 8, 10);
      env.mesh_cycles(250);
      add_traffic_until_open(target);

      // The tile input is asynchronous to the tile clock, so it must span two tile clock edges
      env.progress($sformatf("tile %0d reset of %0d cycles", target, pulse + 1));
      tile_before = mar_cover::count("reset_tile_alone_first_cycle_access");
      require_open(open_around(target), $sformatf("the %0d-cycle reset of tile %0d", pulse + 1, target));
      env.reset_tile(target, pulse + 1);
      env.managers[target].submit(make(0, 8'h22, mar_ref_model::tile_address(0, 40'h1_C000 + 40'(pulse * 256)), 3, 4));
      env.managers[target].submit(make(1, 8'h23, mar_ref_model::tile_address(0, 40'h1_D000 + 40'(pulse * 256)), 3, 4));
      env.mesh_cycles(8);
      if (mar_cover::count("reset_tile_alone_first_cycle_access") == tile_before)
        mar_log::error($sformatf("tile %0d saw no access in its first cycle after its %0d-cycle reset", target, pulse + 1));
      env.wait_isolation_end(target);
    end
  endtask

  // Stall one response lane at a target behind a saturated west link while the other lane runs
  task response_lane_stall();
    int target = env.node(1, 1);
    int west = env.node(0, 1);
    int east = env.node(2, 1);
    int north = env.node(1, 2);
    int stalled;
    int longest;
    longint heads_start[2];
    longint during_start[2];
    longint stall_start[2];
    longint heads[2];
    longint during[2];
    longint stall[2];
    real rate_during;
    real rate_outside;
    foreach (env.managers[tile]) env.managers[tile].max_writes = 24;

    // Saturate the link west of the target and the west tile's ejection
    env.progress("load the target's west link, then write to the target from the west and the north");
    feeding = 1;
    start_feed(east, 1, mar_ref_model::tile_address(west, 40'h2_0000), 1, 2, 15);
    start_feed(west, 0, mar_ref_model::tile_address(east, 40'h2_4000), 2, 2, 15);
    start_feed(env.node(2, 0), 1, mar_ref_model::tile_address(west, 40'h2_8000), 1, 2, 15);
    start_feed(env.node(2, 2), 1, mar_ref_model::tile_address(west, 40'h2_C000), 1, 2, 15);
    env.mesh_cycles(300);

    // One group answered westward, and groups answered northward on both lanes
    start_feed(west, 1, mar_ref_model::tile_address(target, 40'h3_0000), 1, 1, 0, 8);
    start_feed(north, 1, mar_ref_model::tile_address(target, 40'h3_4000), 4, 2, 0, 4);
    start_feed(north, 0, mar_ref_model::tile_address(target, 40'h3_4000), 6, 1, 3, 4);
    fork
      watch_memory_responses(target, 3000);
    join_none
    for (int lane = 0; lane < 2; lane++) begin
      heads_start[lane] = mar_probe::response_heads[target][lane];
      during_start[lane] = mar_probe::other_lane_heads[target][lane];
      stall_start[lane] = mar_probe::lane_stall_cycles[target][lane];
    end
    env.mesh_cycles(3000);
    feeding = 0;
    for (int lane = 0; lane < 2; lane++) begin
      heads[lane] = mar_probe::response_heads[target][lane] - heads_start[lane];
      during[lane] = mar_probe::other_lane_heads[target][lane] - during_start[lane];
      stall[lane] = mar_probe::lane_stall_cycles[target][lane] - stall_start[lane];
    end

    stalled = mar_probe::lane_stall_longest[target][1] > mar_probe::lane_stall_longest[target][0] ? 1 : 0;
    longest = mar_probe::lane_stall_longest[target][stalled];
    $display("response lanes at the injection link of tile %0d over 3000 cycles", target);
    $display("| lane | heads | cycles with no credit | longest stall | other lane's heads meanwhile |");
    for (int lane = 0; lane < 2; lane++)
      $display("| %4d | %5d | %21d | %13d | %28d |", lane, heads[lane], stall[lane],
               mar_probe::lane_stall_longest[target][lane], during[lane]);
    env.progress($sformatf("tile %0d m_axi: %0d cycles with a B waiting for BREADY, %0d with R waiting for RREADY",
                           target, bready_low_cycles, rready_low_cycles));
    if (longest < 32)
      mar_log::error($sformatf("longest response-lane stall at tile %0d was %0d cycles, so the case was not reached",
                               target, longest));
    else if (heads[1-stalled] == 0 || stall[stalled] >= 3000)
      mar_log::error($sformatf("lane %0d carried no response of tile %0d outside a stall of lane %0d, so the case was not reached",
                               1 - stalled, target, stalled));
    else begin

      // The other lane's traffic is independent of the stall, so its rate must not drop while the stall lasts
      rate_during = real'(during[stalled]) / stall[stalled];
      rate_outside = real'(heads[1-stalled] - during[stalled]) / (3000 - stall[stalled]);
      env.progress($sformatf("lane %0d heads per cycle: %0.4f while lane %0d stalled, %0.4f otherwise", 1 - stalled,
                             rate_during, stalled, rate_outside));
      if (rate_during < rate_outside / 2)
        mar_log::error($sformatf("lane %0d sent %0.4f heads per cycle while lane %0d stalled, under half of %0.4f otherwise",
                                 1 - stalled, rate_during, stalled, rate_outside));
    end
  endtask

  // Empty and reopen one write group under load, so it changes lane between openings
  task group_lane_reopen();
    int source = env.node(0, 0);
    int target = env.node(env.mesh_x - 1, env.mesh_y - 1);
    int changes;
    longint heads[2];
    longint changes_before = mar_perf::lane_changes[source][8'h21];
    longint heads_before[2];
    mar_axi_txn first;
    mar_axi_txn second;
    for (int lane = 0; lane < 2; lane++) heads_before[lane] = mar_perf::write_heads[source][8'h21][lane];

    // Load the source's injection link and the target with other write groups
    env.progress("load both request lanes of the source, then write one ID in pairs that empty its group");
    feeding = 1;
    start_feed(source, 1, mar_ref_model::tile_address(target, 40'h7_0000), 1, 4, 15, 6);
    start_feed(env.node(1, 0), 1, mar_ref_model::tile_address(target, 40'h7_8000), 1, 2, 15);
    env.mesh_cycles(400);

    // Overlap two bursts of the group, wait for both, and start again after a varying gap
    for (int round = 0; round < 24; round++) begin
      first = make(1, 8'h21, mar_ref_model::tile_address(target, 40'h8_0000 + 40'(round * 512)), 15, 4);
      second = make(1, 8'h21, mar_ref_model::tile_address(target, 40'h8_0100 + 40'(round * 512)), 15, 4);
      env.managers[source].submit(first);
      env.managers[source].submit(second);
      wait_done(first);
      wait_done(second);
      env.mesh_cycles(round % 5);
    end
    feeding = 0;

    for (int lane = 0; lane < 2; lane++) heads[lane] = mar_perf::write_heads[source][8'h21][lane] - heads_before[lane];
    changes = int'(mar_perf::lane_changes[source][8'h21] - changes_before);
    env.progress($sformatf("ID 0x21 of tile %0d: %0d write heads on lane 0, %0d on lane 1, %0d lane changes", source,
                           heads[0], heads[1], changes));
    if (heads[0] == 0 || heads[1] == 0 || changes == 0)
      mar_log::error("the group never reopened on the other lane, so the case was not reached");
  endtask

  // Count cycles in which a tile's memory waits on BREADY or RREADY
  longint bready_low_cycles = 0;
  longint rready_low_cycles = 0;

  task watch_memory_responses(int tile, int cycles);
    virtual mar_axi_if #(.ID_W(14)) port = env.memories[tile].vif;
    repeat (cycles) begin
      @(posedge port.clk);
      if (port.bvalid === 1'b1 && port.bready !== 1'b1) bready_low_cycles++;
      if (port.rvalid === 1'b1 && port.rready !== 1'b1) rready_low_cycles++;
    end
  endtask

  // Measure the read beats that a set of tiles take over a window
  task read_rates(int tiles[], int warmup, int window, output real rates[]);
    longint start[];
    start = new[tiles.size()];
    rates = new[tiles.size()];
    env.mesh_cycles(warmup);
    foreach (tiles[index]) start[index] = env.managers[tiles[index]].read_beats;
    env.mesh_cycles(window);
    foreach (tiles[index]) rates[index] = real'(env.managers[tiles[index]].read_beats - start[index]) / window;
  endtask

  // Write to one slow target from several tiles while reads cross the region
  task slow_target_writes();
    int target = env.node(2, 0);
    int readers[3];
    int sources[3];
    int writers[4];
    real alone[];
    real loaded[];
    bit idle;
    longint written;
    readers = '{target, env.node(1, 0), env.node(0, 0)};
    sources = '{env.node(0, 0), env.node(2, 1), env.node(0, 2)};
    writers = '{env.node(0, 1), env.node(1, 1), env.node(0, 2), env.node(1, 2)};

    // Measure the crossing reads alone
    env.progress("crossing reads alone");
    feeding = 1;
    foreach (readers[index]) start_feed(readers[index], 0, mar_ref_model::tile_address(sources[index], 40'h5_0000 + 40'(index * 40'h2000)), 1, 2, 15);
    read_rates(readers, 300, 1500, alone);

    // Slow the target's write data and load it from four tiles
    env.progress("four tiles write to a target whose memory takes one W beat in ten");
    env.memories[target].wready_percent = 10;
    written = env.memories[target].write_bursts;
    foreach (writers[index]) start_feed(writers[index], 1, mar_ref_model::tile_address(target, 40'h6_0000 + 40'(index * 40'h2000)), 1, 2, 15);
    read_rates(readers, 800, 1500, loaded);
    feeding = 0;
    written = env.memories[target].write_bursts - written;

    // Responses never wait behind requests, and these reads' requests avoid the writers' links
    $display("crossing reads, R beats per cycle, loaded at least half of alone");
    $display("| reader | source | alone | loaded |");
    foreach (readers[index]) begin
      $display("| %6d | %6d | %5.3f | %6.3f |%s", readers[index], sources[index], alone[index], loaded[index],
               loaded[index] < alone[index] / 2 ? " missed" : "");
      if (alone[index] < 0.2)
        mar_log::error($sformatf("tile %0d read only %0.3f beats per cycle alone, so the measurement has no base", readers[index], alone[index]));
      else if (loaded[index] < alone[index] / 2)
        mar_log::error($sformatf("tile %0d read %0.3f beats per cycle beside the slow target, under half of %0.3f alone",
                                 readers[index], loaded[index], alone[index]));
    end
    env.progress($sformatf("the slow target's memory completed %0d write bursts meanwhile", written));
    if (written == 0) mar_log::error("the slow target completed no write, so it was not loaded");
    env.memories[target].wready_percent = 100;
  endtask

  // Reset a target at each quarter cycle around the return of a single-beat response, so that
  // a step lands its B or last R beat in the cycle before the isolation rises. The memory model
  // stops at the raw reset, so the crossing can deliver a response that late only when the tile
  // clock is slower than the mesh clock, and the test runs at a ratio of 1.7. A third pass sends
  // an exclusive read of two 16-byte beats, until a step lands its first beat, EXOKAY, in that
  // cycle. The read is cut off there, so both beats must return SLVERR with zero data.
  task isolation_edge();
    int target = 1;
    int hits[3] = '{0, 0, 0};
    string kinds[3] = '{"write", "read", "exclusive read"};
    env.memories[target].latency = 4;
    for (int pass = 0; pass < 3; pass++) begin
      bit write = pass == 0;
      for (int step = 0; step < 480 && hits[pass] < 2; step++) begin
        int delay = step / 4;
        mar_axi_txn txn;
        int seen;
        bit [1:0] taken;
        bit [1:0] answered;
        if (pass < 2) begin
          txn = make(write, 8'h3, mar_ref_model::tile_address(target, 40'h2_0000 + 40'(step) * 16), 0, 4);
          seen = write ? mar_probe::b_before_isolation[target] : mar_probe::r_before_isolation[target];
        end else begin
          txn = make(0, 8'h5, mar_ref_model::tile_address(target, 40'h7_0000 + 40'(step) * 256), 1, 4);
          txn.lock = 1;
          seen = mar_probe::r_beat_at_isolation[target];
        end
        env.managers[0].submit(txn);
        env.mesh_cycles(delay);
        #((step % 4) * 588);
        env.reset_tile(target, 20);
        env.wait_isolation_end(target);
        wait_done(txn);

        // Check the exclusive read that lost its second beat to the isolation
        if (pass == 2) begin
          if (mar_probe::r_beat_at_isolation[target] == seen) continue;
          hits[pass]++;
          taken = mar_probe::r_beat_at_isolation_resp[target];
          env.progress($sformatf("%s, reset %0d and %0d/4 cycles after it: beat 0 with response %0d taken in the cycle before isolation, answered %p",
                                 kinds[pass], delay, step % 4, taken, txn.rresp));
          if (txn.rresp.size() != 2)
            mar_log::error($sformatf("%s to tile %0d returned %0d beats, expected 2", txn.describe(), target, txn.rresp.size()));
          foreach (txn.rresp[beat]) begin
            if (txn.rresp[beat] !== `MAR_RESP_SLVERR || txn.rdata[beat] !== 128'd0)
              mar_log::error($sformatf("%s to tile %0d: beat %0d answered RESP %0d with data 0x%032h, expected SLVERR with zero data after beat 0 (%0d) was cut off",
                                       txn.describe(), target, beat, txn.rresp[beat], txn.rdata[beat], taken));
          end
          continue;
        end

        if ((write ? mar_probe::b_before_isolation[target] : mar_probe::r_before_isolation[target]) == seen)
          continue;
        hits[pass]++;
        taken = write ? mar_probe::b_before_isolation_resp[target] : mar_probe::r_before_isolation_resp[target];
        answered = write ? txn.bresp : (txn.rresp.size() > 0 ? txn.rresp[0] : 2'bxx);
        env.progress($sformatf("%s, reset %0d and %0d/4 cycles after it: response %0d taken in the cycle before isolation, answered %0d",
                               kinds[pass], delay, step % 4, taken, answered));
        if (answered !== taken)
          mar_log::error($sformatf("%s to tile %0d answered RESP %0d, although its memory response %0d was taken before isolation",
                                   txn.describe(), target, answered, taken));
      end
      if (hits[pass] == 0)
        mar_log::error($sformatf("no step took a %s response in the cycle before isolation", kinds[pass]));
    end
    if (mar_cover::count("rresp_exokay_beat_at_isolation") == 0)
      mar_log::error("no step took an EXOKAY beat of an unfinished read in the cycle before isolation");
  endtask

  // Keep random reads and writes queued at a tile while feeding is set, toward the target or,
  // from the target itself, toward any tile
  task feed_random(int tile, int target, int depth);
    while (feeding) begin
      while (!env.managers[tile].in_reset &&
             env.managers[tile].aw_queue.size() + env.managers[tile].ar_queue.size() < depth) begin
        int dest = tile == target ? $urandom_range(nodes - 1) : target;
        env.managers[tile].submit(random_txn(tile, dest, $urandom_range(1), 4, $urandom_range(3) == 0));
      end
      env.mesh_cycles(4);
    end
  endtask

  // Reset a target for each length from the shortest the specification allows to eight mesh
  // cycles while every other tile reads from it and writes to it, and drain after each reset.
  // Length 1 stands for that shortest pulse, one tile cycle driven from the tile clock; the
  // other lengths are mesh cycles at a random phase. Plusargs narrow the sweep to one case.
  task tile_reset_lengths();
    int target = nodes / 2;
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[target].vif;
    int first_length = 1;
    int last_length = 8;
    int rounds = 2;
    int feed_mask = -1;
    int isolation_limit = 8000;
    time mesh_period;
    time tile_period;
    time started;
    time length;
    string pulse;
    longint first_before;
    bit [31:0] status;
    bit error;
    bit idle;
    void'($value$plusargs("RESET_FIRST=%d", first_length));
    void'($value$plusargs("RESET_LAST=%d", last_length));
    void'($value$plusargs("RESET_ROUNDS=%d", rounds));
    void'($value$plusargs("FEED_MASK=%h", feed_mask));
    idle_limit = 30000;
    add_backpressure(30);
    env.managers[target].valid_gap_percent = 0;

    // Measure both clock periods
    @(posedge env.resets.mesh_clk);
    started = $time;
    @(posedge env.resets.mesh_clk);
    mesh_period = $time - started;
    @(posedge port.clk);
    started = $time;
    @(posedge port.clk);
    tile_period = $time - started;
    env.progress($sformatf("target tile %0d, mesh period %0d ps, tile period %0d ps", target, mesh_period, tile_period));

    for (int round = 0; round < rounds; round++) begin
      for (int cycles = first_length; cycles <= last_length; cycles++) begin

        // Load the target from every tile, and let the target load the mesh
        feeding = 1;
        for (int tile = 0; tile < nodes; tile++) begin
          automatic int source = tile;
          if (feed_mask[tile])
            fork
              feed_random(source, target, 4);
            join_none
        end
        env.mesh_cycles(150 + $urandom_range(250));
        #($urandom_range(int'(mesh_period) - 1));

        // Pulse the reset input
        if (cycles == 1) begin
          @(negedge port.clk);
          length = tile_period;
          pulse = "one tile cycle from the tile clock";
        end else begin
          length = cycles * mesh_period;
          pulse = $sformatf("%0d mesh cycles", cycles);
        end
        env.progress($sformatf("round %0d: reset tile %0d for %s (%0.2f tile cycles)", round, target, pulse,
                               real'(length) / real'(tile_period)));
        first_before = mar_cover::count("reset_tile_alone_first_cycle_access");
        if (feed_mask != 0)
          require_open(open_around(target), $sformatf("round %0d: the reset of %s", round, pulse));
        env.reset_tile_for(target, length);

        // Offer a read and a write in the target's first cycle after its reset
        env.managers[target].submit(make(0, 8'h30, mar_ref_model::tile_address((target + 1) % nodes, 40'h1_E000 + 40'(cycles * 256)), 3, 4));
        env.managers[target].submit(make(1, 8'h31, mar_ref_model::tile_address((target + 2) % nodes, 40'h1_F000 + 40'(cycles * 256)), 3, 4));
        env.mesh_cycles(20);
        if (feed_mask[target] && mar_cover::count("reset_tile_alone_first_cycle_access") == first_before)
          mar_log::error($sformatf("tile %0d saw no access in its first cycle after its reset of %s", target, pulse));
        env.wait_isolation_end(target, isolation_limit);

        // Stop at the first isolation that outlasts its limit, since every later round would wait it out too
        env.apbs[target].read(`MAR_REG_STATUS, status, error);
        if (status[2]) begin
          feeding = 0;
          return;
        end
        env.progress($sformatf("round %0d: isolation seen to end %0d mesh cycles after the reset input fell", round,
                               (env.model.isolation[target][$].finish - env.model.isolation[target][$].start) / mesh_period));

        // Keep the load a while after the isolation, then drain
        env.mesh_cycles(200);
        feeding = 0;
        env.wait_idle(idle_limit, idle);
        env.mesh_cycles(8);
        if (!idle) begin
          mar_log::error($sformatf("round %0d: accesses left unanswered after the reset of %s", round, pulse));
          return;
        end

        // Stop at a tile left isolated, after telling whether it stays so with the mesh idle
        env.apbs[target].read(`MAR_REG_STATUS, status, error);
        if (status[2]) begin
          env.mesh_cycles(isolation_limit);
          env.apbs[target].read(`MAR_REG_STATUS, status, error);
          mar_log::error($sformatf("round %0d: tile %0d %s isolated after its reset of %s, with no access outstanding for %0d cycles",
                                   round, target, status[2] ? "still" : "was left", pulse, isolation_limit));
          return;
        end
        env.progress($sformatf("round %0d, reset of %s: every access answered", round, pulse));
      end
    end
  endtask

  // Stream single-beat transfers from tile 0 and compare the rate with the limits
  task single_beat_phase(string name, bit write, bit [39:0] base, real link_bound);
    int warmup = 400;
    int window = 1200;
    longint start;
    longint count;
    real latency = 0;
    int samples = 0;
    real rate;
    real bound;
    mar_axi_txn sent[$];
    mar_axi_manager manager = env.managers[0];
    bit idle;
    int block = 0;
    longint stop;
    longint window_start;

    stop = mar_probe::mesh_cycle + warmup + window;
    window_start = mar_probe::mesh_cycle + warmup;
    start = -1;
    while (mar_probe::mesh_cycle < stop) begin
      while ((write ? manager.aw_queue.size() : manager.ar_queue.size()) < 16) begin
        mar_axi_txn txn = make(write, 8'(block % 16), base + 40'(block % 256) * 16, 0, 4);
        manager.submit(txn);
        sent.push_back(txn);
        block++;
      end
      if (start < 0 && mar_probe::mesh_cycle >= window_start)
        start = write ? manager.aw_handshakes : manager.ar_handshakes;
      env.mesh_cycles(1);
    end
    count = (write ? manager.aw_handshakes : manager.ar_handshakes) - start;
    env.wait_idle(idle_limit, idle);

    // Apply Little's law to the limit of 32 outstanding transactions
    foreach (sent[index])
      if (sent[index].done && sent[index].issue_time >= time'(window_start) * 2353) begin
        latency += real'(sent[index].done_time - sent[index].issue_time) / 2353.0;
        samples++;
      end
    if (samples > 0) latency /= samples;
    rate = real'(count) / window;
    bound = link_bound;
    if (samples > 0 && 32.0 / latency < bound) bound = 32.0 / latency;
    $display("| %-22s | %5.3f | %7.1f | %5.3f |%s", name, rate, latency, bound, rate < 0.95 * bound ? " missed" : "");
    if (samples == 0) mar_log::error($sformatf("%s: no transfer completed in the window", name));
    else if (rate < 0.95 * bound)
      mar_log::error($sformatf("%s: %0.3f accepted per cycle, expected at least 0.95 of %0.3f", name, rate, bound));
  endtask

  // Accept single-beat writes and reads back to back at a tile clock ratio of 1.0
  task single_beat_rate();
    int neighbor = 1;
    env.managers[0].max_writes = 48;
    env.managers[0].max_reads = 48;
    env.managers[0].early_w_percent = 100;
    env.memories[neighbor].latency = 1;
    $display("single-beat transfers accepted per cycle at s_axi of tile 0");
    $display("| traffic                | rate  | latency | bound |");

    // A decode error goes to the own node, so its request flit and its response flit share the
    // one injection link and the one ejection link of tile 0, which bounds the rate at 0.5
    single_beat_phase("unmapped writes", 1, 40'h20_0000_0000, 0.5);
    single_beat_phase("unmapped reads", 0, 40'h20_0000_0000, 0.5);

    // A mapped single-beat packet is two flits, so the injection or ejection link bounds it at 0.5
    single_beat_phase("writes to tile 1", 1, mar_ref_model::tile_address(neighbor, 40'h7_0000), 0.5);
    single_beat_phase("reads from tile 1", 0, mar_ref_model::tile_address(neighbor, 40'h7_0000), 0.5);
  endtask

  // Stream reads of one group past another group held by a slow memory
  task rob_fast_group();
    int slow = nodes - 1;
    int fast = 1;
    int waited = 0;
    int held;
    bit idle;
    real alone[];
    real loaded[];
    int readers[1] = '{0};
    bit [15:0] slow_group = {8'd0, 8'h1};
    mar_axi_txn slow_reads[$];
    env.managers[0].max_reads = 40;
    env.memories[slow].latency = 3000;

    // Measure the fast group alone
    env.progress("512-byte reads of one ID stream from a fast memory, alone");
    feeding = 1;
    start_feed(0, 0, mar_ref_model::tile_address(fast, 40'h8_4000), 2, 1, 31);
    read_rates(readers, 400, 1500, alone);
    feeding = 0;
    env.wait_idle(4000, idle);
    if (!idle) mar_log::error("the fast group did not drain after its measurement alone");

    // Hold 2 KB of reorder slots with four 512-byte reads
    env.progress("four 512-byte reads wait on a memory of 3000 cycles");
    for (int index = 0; index < 4; index++) begin
      slow_reads.push_back(make(0, 8'h1, mar_ref_model::tile_address(slow, 40'h8_0000 + 40'(index * 512)), 31, 4));
      env.managers[0].submit(slow_reads[index]);
    end
    while (waited < 2000 && !(mar_probe::read_packets.exists(slow_group) && mar_probe::read_packets[slow_group].size() == 8)) begin
      env.mesh_cycles(4);
      waited += 4;
    end

    // Measure the same reads beside the held slots
    env.progress("the same reads of the fast group beside the held slots");
    feeding = 1;
    start_feed(0, 0, mar_ref_model::tile_address(fast, 40'h8_4000), 2, 1, 31);
    read_rates(readers, 400, 1500, loaded);
    feeding = 0;
    held = mar_probe::read_packets.exists(slow_group) ? mar_probe::read_packets[slow_group].size() : 0;
    foreach (slow_reads[index])
      if (slow_reads[index].done) held = 0;

    // Slots are freed per packet, so the held group must not slow the other one
    $display("fast group, R beats per cycle over 1500 cycles, beside the held slots at least 0.95 of alone");
    $display("| alone | beside %0d held packets | ratio |", held);
    $display("| %5.3f | %22.3f | %5.3f |", alone[0], loaded[0], alone[0] > 0.0 ? loaded[0] / alone[0] : 0.0);
    if (held != 8) mar_log::error($sformatf("%0d of the slow group's 8 packets were in flight through the window, so the case was not reached", held));
    if (alone[0] == 0.0) mar_log::error("the fast group read nothing alone, so the case was not reached");
    else if (loaded[0] < 0.95 * alone[0])
      mar_log::error($sformatf("fast group read %0.3f beats per cycle beside the held slots, under 0.95 of %0.3f alone",
                               loaded[0], alone[0]));
  endtask

  // Put a decode-error read between two reads of one ID, with its DECERR beats held
  task decerr_read_in_group();
    int far = nodes - 1;
    int waited = 0;
    int pieces;
    int bursts_before;
    mar_axi_txn first;
    mar_axi_txn unmapped;
    mar_axi_txn whole;
    mar_axi_txn second;
    first = make(0, 8'h5, mar_ref_model::tile_address(far, 40'h1_8000), 15, 4);
    transfer(0, first);

    env.progress("a 4 KB decode-error read waits at R with RREADY low");
    env.managers[0].rready_percent = 0;
    unmapped = make(0, 8'h5, 40'h20_0000_0000, 255, 4);
    env.managers[0].submit(unmapped);
    env.mesh_cycles(300);

    // A read needing all 4 KB of reorder buffer must still issue every packet
    bursts_before = env.memories[far].read_bursts;
    whole = make(0, 8'h6, mar_ref_model::tile_address(far, 40'h1_9000), 255, 4);
    second = make(0, 8'h5, mar_ref_model::tile_address(far, 40'h1_8100), 15, 4);
    env.managers[0].submit(whole);
    env.managers[0].submit(second);
    while (env.memories[far].read_bursts - bursts_before < 16 && waited < 3000) begin
      env.mesh_cycles(10);
      waited += 10;
    end
    pieces = env.memories[far].read_bursts - bursts_before;
    if (!unmapped.issued || unmapped.done)
      mar_log::error("the decode-error read was not held at R, so the case was not reached");
    if (pieces < 16)
      mar_log::error($sformatf("only %0d of the 16 packets of a 4 KB read reached memory while the DECERR beats waited",
                               pieces));
    env.managers[0].rready_percent = 100;
    wait_done(second);
    wait_done(whole);
    if (!(first.done_time < unmapped.done_time && unmapped.done_time < second.done_time))
      mar_log::error("the reads of ID 5 did not complete in issue order");
    foreach (unmapped.rresp[beat])
      if (unmapped.rresp[beat] != `MAR_RESP_DECERR) begin
        mar_log::error($sformatf("decode-error read beat %0d answered %0d", beat, unmapped.rresp[beat]));
        break;
      end
  endtask

  // Read the error log and compare it with one transaction
  task check_error_log(string what, bit [1:0] resp, bit write, bit [39:0] addr, bit [7:0] id, int tile, int count,
                       int requester = 0);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] info;
    bit error;
    env.mesh_cycles(20);
    env.apbs[requester].read(`MAR_REG_ERR_STATUS, status, error);
    env.apbs[requester].read(`MAR_REG_ERR_ADDR_LO, low, error);
    env.apbs[requester].read(`MAR_REG_ERR_ADDR_HI, high, error);
    env.apbs[requester].read(`MAR_REG_ERR_INFO, info, error);
    env.progress($sformatf("%s: ERR_STATUS 0x%08h ERR_ADDR 0x%02h_%08h ERR_INFO 0x%08h", what, status, high[7:0], low, info));
    if (status[0] != 1 || status[2:1] != resp || status[3] != write || int'(status[31:16]) != count)
      mar_log::error($sformatf("%s: ERR_STATUS 0x%08h, expected VALID 1 RESP %0d WRITE %0d COUNT %0d", what, status, resp,
                               write, count));
    if (status[5:4] != `MAR_ERR_TYPE_AXI || status[6] || info[17:16] != 0)
      mar_log::error($sformatf("%s: ERR_STATUS 0x%08h ERR_INFO 0x%08h, expected TYPE 0, LINK_FAIL 0 and DIR 0 for an AXI entry",
                               what, status, info));
    if ({high[7:0], low} != addr || info[7:0] != id || int'(info[13:8]) != tile)
      mar_log::error($sformatf("%s: logged 0x%02h_%08h ID 0x%0h tile %0d, expected 0x%010h ID 0x%0h tile %0d", what,
                               high[7:0], low, info[7:0], info[13:8], addr, id, tile));
  endtask

  // Log split bursts whose packets answer differently, and a decode error
  task error_log_severity();
    int far = nodes - 1;
    mar_range_t range;
    mar_axi_txn txn;
    range.lowest = mar_ref_model::tile_address(far, 40'h2_1100);
    range.highest = range.lowest + 40'hFF;
    env.model.error_ranges[far].push_back(range);

    // Error in the first packet of a write, OKAY in the second
    txn = make(1, 8'h31, range.lowest, 31, 4);
    transfer(0, txn);
    check_error_log("write, SLVERR then OKAY", `MAR_RESP_SLVERR, 1, txn.addr, 8'h31, far, 0);
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h1);

    // OKAY in the first packet of a read, error in the second
    txn = make(0, 8'h32, mar_ref_model::tile_address(far, 40'h2_1000), 31, 4);
    transfer(0, txn);
    check_error_log("read, OKAY then SLVERR", `MAR_RESP_SLVERR, 0, txn.addr, 8'h32, far, 0);
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h1);

    // Decode error split over two windows, then two more errors counted once each
    txn = make(0, 8'h33, 40'h20_0000_00F0, 3, 4);
    transfer(0, txn);
    check_error_log("split decode-error read", `MAR_RESP_DECERR, 0, txn.addr, 8'h33, 0, 0);
    transfer(0, make(0, 8'h32, mar_ref_model::tile_address(far, 40'h2_1000), 31, 4));
    transfer(0, make(1, 8'h31, range.lowest, 31, 4));
    check_error_log("two more split errors", `MAR_RESP_DECERR, 0, txn.addr, 8'h33, 0, 2);
  endtask

  // Hold BREADY low until two same-ID Bs have landed, then take them in AW order
  task same_id_b_order();
    int target = nodes - 1;
    bit [16:0] group = {1'b1, 8'd0, 8'h1};
    mar_axi_txn first;
    mar_axi_txn second;
    mar_range_t range;
    range.lowest = mar_ref_model::tile_address(target, 40'h3_0000);
    range.highest = range.lowest + 40'hFF;
    env.model.error_ranges[target].push_back(range);
    mar_probe::group_events_on = 1;
    for (int round = 0; round < 6; round++) begin
      env.managers[0].bready_percent = 0;
      mar_probe::crossing_entries[group].delete();
      first = make(1, 8'h1, round % 2 ? range.lowest : mar_ref_model::tile_address(target, 40'h3_1000), 0, 4);
      second = make(1, 8'h1, mar_ref_model::tile_address(target, 40'h3_1000), 0, 4);
      env.managers[0].submit(first);
      env.managers[0].submit(second);
      env.mesh_cycles(400);

      // Check both Bs landed
      if (mar_probe::crossing_entries[group].size() != 2 || env.managers[0].vif.bvalid !== 1'b1 ||
          env.managers[0].vif.bid != 8'h1)
        mar_log::error($sformatf("same-ID Bs landed before BREADY not reached in round %0d: %0d of 2 Bs in the crossing, BVALID %0d",
                                 round, mar_probe::crossing_entries[group].size(), env.managers[0].vif.bvalid));
      env.managers[0].bready_percent = 100;
      wait_done(second);
      transfer(0, make(0, 8'h2, mar_ref_model::tile_address(target, 40'h3_1000), 0, 4));
    end
    mar_probe::group_events_on = 0;
  endtask

  // Issue a same-ID read around the cycle the previous RLAST is taken, over a range of offsets
  task same_id_read_at_rlast();
    int target = nodes - 1;
    int other = nodes / 2;
    mar_axi_txn first;
    mar_axi_txn second;
    mar_axi_txn third;
    longint gap;
    int same_cycle = 0;
    int cycle_before;
    int cycle_after;
    for (int sweep = 1; sweep <= reach_attempts && same_cycle == 0; sweep++) begin
      cycle_before = 0;
      cycle_after = 0;
      for (int offset = 0; offset < 30; offset++) begin
        env.managers[0].rready_percent = 0;
        first = make(0, 8'h1, mar_ref_model::tile_address(target, 40'h3_2000 + 40'(offset * 64)), 3, 4);
        env.managers[0].submit(first);
        env.mesh_cycles(300);
        env.managers[0].rready_percent = 100;
        env.mesh_cycles(offset / 3);
        second = make(0, 8'h1, mar_ref_model::tile_address(target, 40'h3_3000 + 40'(offset * 64)), 3, 4);
        third = make(0, 8'h2, mar_ref_model::tile_address(other, 40'h3_4000 + 40'(offset * 64)), 3, 4);
        env.managers[0].submit(second);
        env.managers[0].submit(third);
        wait_done(second);
        wait_done(third);

        // Count AR handshakes near RLAST
        gap = second.issue_tile_cycle - first.done_tile_cycle;
        if (gap == 0) same_cycle++;
        if (gap == -1) cycle_before++;
        if (gap == 1) cycle_after++;
      end
      env.progress($sformatf("sweep %0d: next AR of ID 1 taken in the cycle of the RLAST %0d times, one cycle before %0d, one after %0d",
                             sweep, same_cycle, cycle_before, cycle_after));
    end
    if (same_cycle == 0)
      mar_log::error($sformatf("same-ID AR in the cycle of RLAST not reached in %0d sweeps", reach_attempts));
  endtask

  // Land both packets of a 512-byte read before RREADY, then read the same ID elsewhere
  task split_read_rready_low();
    int target = nodes - 1;
    int other = 1;
    bit [13:0] wide_id = {6'd0, 8'h1};
    mar_axi_txn first;
    mar_axi_txn second;
    int answered;
    for (int round = 0; round < 4; round++) begin
      env.managers[0].rready_percent = 0;
      first = make(0, 8'h1, mar_ref_model::tile_address(target, 40'h3_5000 + 40'(round * 1024)), 31, 4);
      answered = memory_rlasts(target, wide_id);
      env.managers[0].submit(first);
      env.mesh_cycles(400);

      // Check both pieces sent
      answered = memory_rlasts(target, wide_id) - answered;
      if (answered != first.packets() || env.managers[0].vif.rvalid !== 1'b1 || env.managers[0].vif.rid != 8'h1 ||
          env.managers[0].vif.rready !== 1'b0)
        mar_log::error($sformatf("split read landed under RREADY low not reached in round %0d: %0d of %0d packets answered by the memory, RVALID %0d RREADY %0d",
                                 round, answered, first.packets(), env.managers[0].vif.rvalid,
                                 env.managers[0].vif.rready));
      env.managers[0].rready_percent = 100;
      second = make(0, 8'h1, mar_ref_model::tile_address(other, 40'h3_6000 + 40'(round * 1024)), 7, 4);
      env.managers[0].submit(second);
      wait_done(first);
      wait_done(second);
      if (!second.issued || second.issue_time >= first.done_time)
        mar_log::error($sformatf("round %0d: the read of ID 1 to tile %0d was not accepted before the split read's RLAST",
                                 round, other));
    end
  endtask

  // Write one address twice with one ID under congestion, then read it after both Bs
  task same_id_same_address();
    int target = nodes - 1;
    bit [39:0] addr = mar_ref_model::tile_address(target, 40'h3_7000);
    mar_axi_txn first;
    mar_axi_txn second;
    mar_axi_txn check;
    int overlapped = 0;
    for (int round = 0; round < 6; round++) begin
      for (int tile = 1; tile < nodes - 1; tile++)
        for (int index = 0; index < 3; index++)
          env.managers[tile].submit(make(1, 8'h3, mar_ref_model::tile_address(target, 40'h3_8000 + 40'(tile * 4096 + index * 256)), 15, 4));
      first = make(1, 8'h1, addr + 40'(round * 64), 3, 4);
      second = make(1, 8'h1, addr + 40'(round * 64), 3, 4);
      env.managers[0].submit(first);
      env.managers[0].submit(second);
      wait_done(second);
      if (second.issued && first.done && second.issue_time < first.done_time) overlapped++;
      check = make(0, 8'h1, addr + 40'(round * 64), 3, 4);
      transfer(0, check);
      foreach (check.rdata[beat])
        if (check.rdata.size() == 4 && check.rdata[beat] != second.wdata[beat])
          mar_log::error($sformatf("read after both Bs beat %0d: 0x%032h, expected the second write 0x%032h", beat,
                                   check.rdata[beat], second.wdata[beat]));
    end
    env.progress($sformatf("the second write was accepted before the first B in %0d of 6 rounds", overlapped));
    if (overlapped == 0)
      mar_log::error("the two writes of one ID were never in flight together, so the case was not reached");
  endtask

  // Write one address with two IDs in flight together, with one path or the other congested,
  // then read it after both Bs. The memory can keep either write, and the model allows both.
  task two_id_same_address();
    int target = nodes - 1;
    int kept_first = 0;
    bit [39:0] addr;
    mar_axi_txn first;
    mar_axi_txn second;
    mar_axi_txn check;
    for (int round = 0; round < 12; round++) begin

      // Load the first row and last column, or the first column and last row, toward the target
      for (int tile = 1; tile < nodes - 1; tile++) begin
        bit on_x_path = (tile / env.mesh_x == 0) || (tile % env.mesh_x == env.mesh_x - 1);
        if (on_x_path != (round % 2 == 0)) continue;
        for (int index = 0; index < 3; index++)
          env.managers[tile].submit(make(1, 8'h3, mar_ref_model::tile_address(target, 40'h3_A000 + 40'(tile * 4096 + index * 256)), 15, 4));
      end

      // Send a long write and a short one to the same bytes under two IDs
      addr = mar_ref_model::tile_address(target, 40'h3_C000 + 40'(round * 256));
      first = make(1, 8'h4, addr, 15, 4);
      second = make(1, 8'h5, addr, 3, 4);
      env.managers[0].submit(first);
      env.managers[0].submit(second);
      wait_done(first);
      wait_done(second);
      check = make(0, 8'h6, addr, 3, 4);
      transfer(0, check);
      if (check.rdata.size() == 4 && check.rdata[0] == first.wdata[0] && first.wdata[0] != second.wdata[0])
        kept_first++;
    end
    env.progress($sformatf("the memory kept the first write in %0d of 12 rounds", kept_first));
    if (kept_first == 0) mar_log::error("the second write never reached the memory first");
  endtask

  // Split write to an unmapped address, then the same ID to the own tile
  task decerr_then_own_write();
    mar_axi_txn first;
    mar_axi_txn second;
    int waiting = 0;
    bit open;
    for (int round = 0; round < 4; round++) begin
      first = make(1, 8'h1, 40'h20_0000_00F0 + 40'(round * 4096), 3, 4);
      second = make(1, 8'h1, mar_ref_model::tile_address(0, 40'h3_9000 + 40'(round * 64)), 0, 4);
      env.managers[0].submit(first);
      env.managers[0].submit(second);
      offered_while_open(second, first, open);
      if (open) waiting++;
      wait_done(second);
      if (first.bresp != `MAR_RESP_DECERR || second.bresp != `MAR_RESP_OKAY)
        mar_log::error($sformatf("Bs were %0d then %0d, expected DECERR then OKAY", first.bresp, second.bresp));
    end
    require_waiting(waiting, "own-tile write", "unmapped write");
  endtask

  // Spread 4 KB granules over four tiles through the interleaved window
  task interleave();
    int tiles[4];
    bit [39:0] base = 40'h80_0000_0000;
    bit [31:0] value;
    mar_axi_txn txn;
    tiles = '{0, nodes - 1, nodes / 2, env.mesh_x + 1};
    value = {2'd2, 2'd0, 6'(tiles[3]), 2'd0, 6'(tiles[2]), 2'd0, 6'(tiles[1]), 2'd0, 6'(tiles[0])};
    env.progress($sformatf("ILV_TILES 0x%08h on every tile", value));
    for (int tile = 0; tile < nodes; tile++) env.write_register(tile, `MAR_REG_ILV_TILES, value);
    for (int tile = 0; tile < nodes; tile++) env.wait_change_applied(tile);
    for (int round = 0; round < 16; round++) begin
      int tile = round % nodes;
      txn = make(1, 8'(round % 4), base + 40'(round * 4096 + tile * 256), 15, 4);
      env.managers[tile].submit(txn);
      env.managers[tile].submit(make(0, 8'(round % 4), txn.addr, 15, 4));
    end
  endtask

  // Check the error log, count and interrupt
  task error_log();
    int far = nodes - 1;
    bit [31:0] data;
    bit error;
    mar_range_t range;
    range.lowest = mar_ref_model::tile_address(far, 40'h2_0000);
    range.highest = range.lowest + 40'hFF;
    env.model.error_ranges[far].push_back(range);
    env.write_register(0, `MAR_REG_IRQ_ENABLE, 32'h1);
    transfer(0, make(1, 8'h2A, 40'h30_0000_1230, 0, 4));
    env.mesh_cycles(20);
    env.apbs[0].read(`MAR_REG_ERR_STATUS, data, error);
    if (data[0] != 1 || data[2:1] != 2'd3 || data[3] != 1 || data[31:16] != 0)
      mar_log::error($sformatf("ERR_STATUS 0x%08h after a decode error on a write", data));
    env.apbs[0].read(`MAR_REG_ERR_ADDR_LO, data, error);
    if (data != 32'h0000_1230) mar_log::error($sformatf("ERR_ADDR_LO 0x%08h", data));
    env.apbs[0].read(`MAR_REG_ERR_ADDR_HI, data, error);
    if (data != 32'h30) mar_log::error($sformatf("ERR_ADDR_HI 0x%08h", data));
    env.apbs[0].read(`MAR_REG_ERR_INFO, data, error);
    if (data[7:0] != 8'h2A || data[13:8] != 0) mar_log::error($sformatf("ERR_INFO 0x%08h", data));
    if (env.resets.irq[0] !== 1'b1) mar_log::error("irq low with an error captured and IRQ_ENABLE set");
    transfer(0, make(0, 8'h2B, range.lowest, 3, 4));
    env.mesh_cycles(20);
    env.apbs[0].read(`MAR_REG_ERR_STATUS, data, error);
    if (data[0] != 1 || data[2:1] != 2'd3 || data[31:16] != 1)
      mar_log::error($sformatf("ERR_STATUS 0x%08h after a second error, expected the first kept and COUNT 1", data));
    env.write_register(0, `MAR_REG_ERR_STATUS, 32'h1);
    env.apbs[0].read(`MAR_REG_ERR_STATUS, data, error);
    if (data != 0) mar_log::error($sformatf("ERR_STATUS 0x%08h after the clear", data));
    env.mesh_cycles(2);
    if (env.resets.irq[0] !== 1'b0) mar_log::error("irq still high after the log was cleared");
    for (int tile = 1; tile < nodes; tile++)
      if (env.resets.irq[tile] !== 1'b0) mar_log::error($sformatf("irq of tile %0d high with no error", tile));
  endtask

  // Compare the flit and packet counters with the link probes
  task counters();
    bit [31:0] data;
    bit error;
    bit idle;
    int node;
    bit [11:0] offsets[8] = '{`MAR_REG_INJ_FLITS_REQ, `MAR_REG_INJ_FLITS_RSP, `MAR_REG_EJ_FLITS_REQ,
                              `MAR_REG_EJ_FLITS_RSP, `MAR_REG_INJ_PKTS_REQ, `MAR_REG_INJ_PKTS_RSP,
                              `MAR_REG_EJ_PKTS_REQ, `MAR_REG_EJ_PKTS_RSP};
    longint expected;
    longint predicted[64][8];
    int headless_reads = 0;
    for (int tile = 0; tile < nodes; tile++) env.write_register(tile, `MAR_REG_CNT_CTRL, 32'h1);
    env.mesh_cycles(4);
    mar_probe::clear_counts();
    submitted.delete();
    random_traffic(`MAR_MODE_DP, 10, 10);
    env.wait_idle(idle_limit, idle);
    env.mesh_cycles(100);

    // Predict every counter from the transactions, each packet counted at both of its nodes
    foreach (predicted[tile, index]) predicted[tile][index] = 0;
    foreach (submitted[index]) begin
      if (!submitted[index].done) continue;
      env.model.predict_counters(submitted[index], predicted);
      if (!submitted[index].write)
        for (int packet = 0; packet < submitted[index].packets(); packet++)
          if (!env.model.packet_answers_error(submitted[index], packet) &&
              env.model.packet_data_flits(submitted[index], packet) >= 2)
            headless_reads++;
    end
    env.progress($sformatf("%0d transactions predicted, %0d of their read responses without a head flit", submitted.size(),
                           headless_reads));
    if (headless_reads == 0) mar_log::error("no read response of two or more data flits, so the prediction was not tested");
    for (int tile = 0; tile < nodes; tile++) begin
      foreach (offsets[index]) begin
        env.apbs[tile].read(offsets[index], data, error);
        case (index)
          0: expected = mar_probe::in_flits[tile][0][0];
          1: expected = mar_probe::in_flits[tile][0][1];
          2: expected = mar_probe::out_flits[tile][0][0];
          3: expected = mar_probe::out_flits[tile][0][1];
          4: expected = mar_probe::in_heads[tile][0][0];
          5: expected = mar_probe::in_heads[tile][0][1];
          6: expected = mar_probe::out_heads[tile][0][0];
          default: expected = mar_probe::out_heads[tile][0][1];
        endcase
        if (data != 32'(expected))
          mar_log::error($sformatf("tile %0d counter 0x%03h reads %0d, the link probe counted %0d", tile,
                                   offsets[index], data, expected));
        if (data != 32'(predicted[tile][index]))
          mar_log::error($sformatf("tile %0d counter 0x%03h reads %0d, the model predicts %0d", tile, offsets[index],
                                   data, predicted[tile][index]));
      end
    end
  endtask

  // Keep a stream of 256-byte bursts with four IDs queued at one tile
  bit streaming = 0;

  task feed_stream(int tile, int dest, bit write, bit [39:0] base);
    int block = 0;
    while (streaming) begin
      if (write) begin
        while (env.managers[tile].aw_queue.size() < 4) begin
          env.managers[tile].submit(make(1, 8'(block % 4), mar_ref_model::tile_address(dest, base + 40'(block % 64) * 256), 15, 4));
          block++;
        end
      end else begin
        while (env.managers[tile].ar_queue.size() < 4) begin
          env.managers[tile].submit(make(0, 8'(block % 4), mar_ref_model::tile_address(dest, base + 40'(block % 64) * 256), 15, 4));
          block++;
        end
      end
      env.mesh_cycles(8);
    end
  endtask

  // Count data flits of one direction at tile 0
  function longint stream_flits(bit write);
    if (write) return mar_probe::in_flits[0][0][0] - mar_probe::in_heads[0][0][0];
    return mar_probe::out_data_flits[0][0][1];
  endfunction

  // Run one stream phase and return the data flits seen in the window
  task stream_phase(bit write, int dest, bit [39:0] base, int warmup, int window, output longint flits);
    bit idle;
    longint start;
    streaming = 1;
    fork
      feed_stream(0, dest, write, base);
    join_none
    env.mesh_cycles(warmup);
    start = stream_flits(write);
    env.mesh_cycles(window);
    flits = stream_flits(write) - start;
    streaming = 0;
    env.wait_idle(idle_limit, idle);
    env.mesh_cycles(50);
  endtask

  // Check one regulator against its token bound, then with it disabled
  task regulator_direction(bit write, bit [11:0] offset, int dest, bit [39:0] base);
    string name = write ? "WR_REGULATOR" : "RD_REGULATOR";
    int rate = 'h10;
    int depth = 8;
    int warmup = 600;
    int window = 4000;
    real allowed;
    real configured;
    longint regulated;
    longint free;

    env.progress($sformatf("%s: EN 1, RATE 0x%02h, DEPTH %0d", name, rate, depth));
    env.write_register(0, offset, {4'd0, 12'(depth), 8'(rate), 7'd0, 1'b1});

    // Bound the drain by the regulated rate. At most 32 outstanding bursts and 4 queued
    // ones of 8 data flits leave at RATE/256 flits per cycle, so a regulator that stops
    // granting is reported after 20,000 cycles instead of the general idle limit.
    idle_limit = 20000;
    stream_phase(write, dest, base, warmup, window, regulated);
    idle_limit = 200000;

    env.progress($sformatf("%s: EN 0", name));
    env.write_register(0, offset, {4'd0, 12'(depth), 8'(rate), 7'd0, 1'b0});
    stream_phase(write, dest, base, warmup, window, free);

    // Compare with the token bound over the window
    configured = real'(window) * rate / 256.0;
    allowed = depth + 8 + configured;
    $display("%s: data flits per cycle over %0d cycles", name, window);
    $display("| regulator | flits | flits per cycle | limit           |");
    $display("| enabled   | %5d | %15.4f | at most %7.1f |", regulated, real'(regulated) / window, allowed);
    $display("| disabled  | %5d | %15.4f | at least %6.1f |", free, real'(free) / window, 2.0 * configured);
    if (regulated > allowed)
      mar_log::error($sformatf("%s enabled: %0d data flits in %0d cycles, at most %0.1f allowed", name, regulated,
                               window, allowed));

    // A stalled stream would pass the bound without testing it
    if (regulated < configured / 2)
      mar_log::error($sformatf("%s enabled: only %0d data flits in %0d cycles, under half of %0.1f", name, regulated,
                               window, configured));
    if (free < 2.0 * configured || free < 2 * regulated)
      mar_log::error($sformatf("%s disabled: %0d data flits in %0d cycles, expected at least twice %0.1f and %0d",
                               name, free, window, configured, regulated));
  endtask

  // Throttle tile 0 writes, then reads of the same blocks
  task regulator();
    int far = nodes - 1;
    regulator_direction(1, `MAR_REG_WR_REGULATOR, far, 40'hC_0000);
    regulator_direction(0, `MAR_REG_RD_REGULATOR, far, 40'hC_0000);
  endtask

  // Measure zero-load latency for every hop count
  task perf_latency();
    int source;
    int dest;
    int hops;
    int worst[int];
    int failures = 0;
    mar_axi_txn txn;
    for (int x = 0; x < env.mesh_x; x++) begin
      for (int y = 0; y < env.mesh_y; y++) begin
        source = env.node(0, 0);
        dest = env.node(x, y);
        mar_probe::latency_samples.delete();
        mar_probe::latency_hops.delete();
        txn = make(0, 8'h1, mar_ref_model::tile_address(dest, 40'h100), 0, 4);
        transfer(source, txn);
        env.mesh_cycles(20);
        foreach (mar_probe::latency_hops[index]) begin
          hops = mar_probe::latency_hops[index];
          if (!worst.exists(hops) || mar_probe::latency_samples[index] > worst[hops])
            worst[hops] = mar_probe::latency_samples[index];
        end
      end
    end
    $display("%s: zero-load latency of a single-flit packet, injection link to ejection link", label);
    $display("| hops | cycles | target |");
    for (hops = 0; hops <= env.mesh_x + env.mesh_y - 2; hops++) begin
      if (!worst.exists(hops)) begin
        mar_log::error($sformatf("no latency sample for %0d hops", hops));
        continue;
      end
      $display("| %4d | %6d | %6d |%s", hops, worst[hops], 3 * hops + 4, worst[hops] != 3 * hops + 4 ? " missed" : "");
      if (worst[hops] != 3 * hops + 4) begin
        mar_log::error($sformatf("%0d hops took %0d cycles, the specification gives exactly %0d", hops,
                                 worst[hops], 3 * hops + 4));
        failures++;
      end
    end
    $display("%s: %0d of %0d hop counts off 3h+4", label, failures, env.mesh_x + env.mesh_y - 1);
  endtask

  // Start transpose reads of 256-byte blocks on every tile
  task start_transpose(int cycles);
    foreach (env.managers[tile]) env.managers[tile].max_reads = 32;
    for (int x = 0; x < env.mesh_x; x++) begin
      for (int y = 0; y < env.mesh_y; y++) begin
        automatic int tile = env.node(x, y);
        automatic int dest = env.node(env.mesh_x - 1 - x, env.mesh_y - 1 - y);
        fork
          feed_reads(tile, dest, cycles);
        join_none
      end
    end
  endtask

  function string mode_name(int mode);
    return mode == `MAR_MODE_XY ? "XY" : mode == `MAR_MODE_OE ? "odd-even" : "dual-path";
  endfunction

  function void ejection_rates(mar_perf_report report, output real rates[64], output real lowest,
                           output real mean, output int slowest);
    lowest = 1.0;
    mean = 0;
    slowest = 0;
    for (int tile = 0; tile < nodes; tile++) begin
      rates[tile] = report.read_rate(tile);
      mean += rates[tile] / nodes;
      if (rates[tile] < lowest) begin
        lowest = rates[tile];
        slowest = tile;
      end
    end
  endfunction

  // Measure transpose reads in one routing mode; the target applies to dual-path mode at the
  // reset THRESH, and +THRESH sets another threshold on every node for a sweep point
  task perf_transpose(int mode);
    int warmup = 5000;
    int window = 12000;
    int threshold = -1;
    real rates[64];
    real lowest;
    real mean;
    int slowest;
    longint choices = 0;
    longint off = 0;
    mar_perf_report report = new(env, label);
    void'($value$plusargs("WARMUP=%d", warmup));
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("THRESH=%d", threshold));
    if (mode != `MAR_MODE_DP) env.set_mode_all(mode);
    if (threshold >= 0) set_threshold_all(threshold);
    env.progress($sformatf("transpose reads in %s mode%s, warm-up %0d, window %0d cycles", mode_name(mode),
                           threshold >= 0 ? $sformatf(" at THRESH %0d", threshold) : "", warmup, window));
    report.start_monitors();
    start_transpose(warmup + window + 2000);
    env.mesh_cycles(warmup);
    report.open_window();
    env.mesh_cycles(window);
    report.close_window();

    ejection_rates(report, rates, lowest, mean, slowest);
    report.grid($sformatf("read data flits per cycle at each tile, %s mode", mode_name(mode)), rates);
    report.line($sformatf("%s mode: lowest tile %0.3f (tile %0d), mean %0.3f data flits per cycle, target 0.22 in dual-path mode",
                          mode_name(mode), lowest, slowest, mean));
    report.link_table("load of every mesh link, both classes, flits per cycle", -1);
    report.choice_table();
    report.interface_table();
    report.wait_summary(1);
    report.trip_tables(rates);
    for (int tile = 0; tile < nodes; tile++) begin
      choices += mar_perf::two_way[tile];
      off += mar_perf::off_path[tile];
    end
    if (lowest == 0) mar_log::error($sformatf("tile %0d received no read data in the window", slowest));

    // Check a sweep point against the rule, and leave the target to the reset THRESH
    if (threshold >= 0) begin
      report.line($sformatf("sweep point: THRESH %0d, lowest tile %0.3f (tile %0d), mean %0.3f, %0d of %0d two-way loose heads off their PATH axis",
                            threshold, lowest, slowest, mean, off, choices));
      if (threshold == 0 && off != 0)
        mar_log::error($sformatf("%0d loose heads left their PATH axis at THRESH 0", off));
      if (choices == 0) mar_log::error("no loose head had two admissible outputs");
      return;
    end
    if (mode == `MAR_MODE_DP && lowest < 0.22)
      mar_log::error($sformatf("transpose rate %0.3f at tile %0d below the 0.22 target", lowest, slowest));
  endtask

  // Keep a tile's reads queued for a number of cycles
  task feed_reads(int tile, int dest, int cycles);
    longint stop = mar_probe::mesh_cycle + cycles;
    int block = 0;
    while (mar_probe::mesh_cycle < stop) begin
      while (env.managers[tile].ar_queue.size() < 4) begin
        env.managers[tile].submit(make(0, 8'(block % 4), mar_ref_model::tile_address(dest, 40'(block % 64) * 256), 15, 4));
        block++;
      end
      env.mesh_cycles(8);
    end
  endtask

  // Measure uniform random 256-byte writes
  task perf_uniform(int mode);
    int warmup = 5000;
    int window = 12000;
    real rates[64];
    real lowest = 1.0;
    real mean = 0;
    int slowest = 0;
    mar_perf_report report = new(env, label);
    void'($value$plusargs("WARMUP=%d", warmup));
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("WRITE_IDS=%d", write_ids));
    if (mode != `MAR_MODE_DP) env.set_mode_all(mode);
    env.progress($sformatf("uniform random writes in %s mode over %0d AXI IDs per tile, warm-up %0d, window %0d cycles",
                           mode_name(mode), write_ids, warmup, window));
    foreach (env.managers[tile]) begin
      env.managers[tile].max_writes = 32;
      env.managers[tile].early_w_percent = 100;
    end
    report.start_write_monitors();
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        feed_writes(index, warmup + window + 2000);
      join_none
    end
    env.mesh_cycles(warmup);
    report.open_window();
    env.mesh_cycles(window);
    report.close_window();

    for (int tile = 0; tile < nodes; tile++) begin
      rates[tile] = report.inject_rate(tile, 0);
      mean += rates[tile] / nodes;
      if (rates[tile] < lowest) begin
        lowest = rates[tile];
        slowest = tile;
      end
    end
    report.grid($sformatf("request flits accepted on the injection link per cycle at each tile, %s mode",
                          mode_name(mode)), rates);
    report.line($sformatf("mean %0.3f, lowest %0.3f (tile %0d) flits per tile per cycle in %s mode, target 0.40 in dual-path mode",
                          mean, lowest, slowest, mode_name(mode)));
    report.ejection_table(0);
    report.link_table("request-class load of every mesh link, flits per cycle", 0);
    report.wait_summary(0);
    report.tail_table();
    report.write_path_table();
    if (mode == `MAR_MODE_DP && mean < 0.40)
      mar_log::error($sformatf("uniform write rate %0.3f below the 0.40 target", mean));
    if (lowest == 0.0) mar_log::error($sformatf("tile %0d injected no write flit in the window", slowest));
  endtask

  int write_ids = `MAR_REMAP_ENTRIES;

  task feed_writes(int tile, int cycles);
    longint stop = mar_probe::mesh_cycle + cycles;
    int block = 0;
    mar_axi_txn txn;
    while (mar_probe::mesh_cycle < stop) begin
      while (env.managers[tile].aw_queue.size() < 4) begin
        int dest = $urandom_range(nodes - 2);
        if (dest >= tile) dest++;
        // Spread the writes over as many AXI IDs as the remap table has entries. A write waits
        // while its ID is in flight to another tile, so four IDs would cap a tile at four
        // writes per round trip whatever the mesh can carry.
        txn = make(1, 8'(block % write_ids), mar_ref_model::tile_address(dest, 40'(tile) * 40'h1_0000 + 40'(block % 32) * 256), 15, 4);
        env.managers[tile].submit(txn);
        block++;
      end
      env.mesh_cycles(8);
    end
  endtask

  // Load one target from four tiles on both response lanes and count its turns
  task target_lane_turns();
    int target = env.node(1, 1);
    int sources[4];
    int cycles;
    longint turns;
    sources = '{env.node(0, 1), env.node(2, 1), env.node(1, 0), env.node(1, 2)};
    env.progress($sformatf("four tiles read and write tile %0d over four groups each", target));
    turns = mar_probe::lane_turns;
    feeding = 1;
    foreach (sources[index]) begin
      start_feed(sources[index], 0, mar_ref_model::tile_address(target, 40'h4_0000 + 40'(index * 40'h2000)), 1, 4, 15, 8);
      start_feed(sources[index], 1, mar_ref_model::tile_address(target, 40'h4_8000 + 40'(index * 40'h2000)), 5, 4, 0, 8);
    end
    env.mesh_cycles(3000);
    cycles = 3000;

    // Keep the load in steps of 1,000 cycles until the contention is reached. Over the first
    // 3,000 cycles it ranges from 7 to 52 turns with the seed.
    while (mar_probe::lane_turns - turns < 20 && cycles < 15000) begin
      env.mesh_cycles(1000);
      cycles += 1000;
    end
    feeding = 0;
    turns = mar_probe::lane_turns - turns;

    // Every target checker asserts the alternation, so the test only has to show contention
    env.progress($sformatf("%0d response flits sent in %0d cycles while both lanes of a target could send", turns, cycles));
    if (turns < 20)
      mar_log::error($sformatf("only %0d response flits met a ready flit on the other lane, so the case was not reached", turns));
  endtask

  // Mark the 256-byte windows of a 1 KB block as SLVERR, one bit of the pattern per window
  function void error_windows(int target, bit [39:0] block, int pattern);
    mar_range_t range;
    for (int window = 0; window < 4; window++)
      if (pattern[window]) begin
        range.lowest = block + 40'(window * 256);
        range.highest = range.lowest + 40'hFF;
        env.model.error_ranges[target].push_back(range);
      end
  endfunction

  // Split bursts over a 1 KB block as offset, beats of 16 bytes and packets. The last two end with
  // short packets, which the target can send right behind the packet before.
  int shape_offset[6] = '{'h000, 'h100, 'h080, 'h2F0, 'h0F0, 'h0E0};
  int shape_len[6] = '{63, 31, 39, 1, 17, 3};
  int shape_packets[6] = '{4, 2, 3, 2, 3, 2};

  function bit shape_has_error(int pattern, int shape);
    int first = shape_offset[shape] / 256;
    bit any = 0;
    for (int window = first; window < first + shape_packets[shape]; window++) any |= pattern[window];
    return any;
  endfunction

  // Fail when the tile memory held RREADY or BREADY low or went over a limit
  task check_target_ports(int target);
    mar_axi_memory memory = env.memories[target];
    env.progress($sformatf("tile %0d m_axi: at most %0d read packets and %0d writes at the memory, %0d cycles with R and %0d with B waiting for READY",
                           target, memory.most_reads, memory.most_writes, memory.rready_low_cycles,
                           memory.bready_low_cycles));
    if (memory.rready_low_cycles != 0 || memory.bready_low_cycles != 0)
      mar_log::error($sformatf("tile %0d m_axi: RREADY low in %0d cycles and BREADY low in %0d cycles with a response presented",
                               target, memory.rready_low_cycles, memory.bready_low_cycles));
  endtask

  // Split writes whose packets answer SLVERR and OKAY, with the memory sending the packets' Bs back to back
  task split_write_b_back_to_back();
    int pairs[2][2] = '{'{0, nodes - 1}, '{env.node(0, env.mesh_y - 1), env.node(env.mesh_x - 1, 0)}};
    longint back_before = mar_cover::count("cc_write_responses_back_to_back");
    longint mixed_before = mar_cover::count("cc_write_responses_back_to_back_mixed");
    longint back;
    longint mixed;
    int bursts = 0;
    mar_axi_txn txn;

    foreach (pairs[pair]) begin
      int requester = pairs[pair][0];
      int target = pairs[pair][1];
      bit [39:0] region = mar_ref_model::tile_address(target, 40'h7_0000);
      for (int pattern = 0; pattern < 16; pattern++) error_windows(target, region + 40'(pattern) * 40'h1000, pattern);
      env.memories[target].check_target = 1;

      // Write every shape over every error pattern, BREADY high and then 30 percent
      for (int round = 0; round < 2; round++) begin
        env.progress($sformatf("tile %0d writes split bursts to tile %0d, BREADY %0d%%", requester, target,
                               round == 0 ? 100 : 30));
        env.managers[requester].bready_percent = round == 0 ? 100 : 30;
        for (int pattern = 0; pattern < 16; pattern++)
          foreach (shape_offset[shape]) begin
            txn = make(1, 8'(8'h20 + shape), region + 40'(pattern) * 40'h1000 + 40'(shape_offset[shape]),
                       shape_len[shape], 4);
            env.memories[target].b_gather = shape_packets[shape];
            transfer(requester, txn);
            bursts++;
            if (txn.bresp != (shape_has_error(pattern, shape) ? `MAR_RESP_SLVERR : `MAR_RESP_OKAY))
              mar_log::error($sformatf("%s: pattern %0d, BRESP %0d", txn.describe(), pattern, txn.bresp));
            if (round == 0 && txn.bresp == `MAR_RESP_SLVERR) begin
              check_error_log($sformatf("pattern %0d shape %0d", pattern, shape), `MAR_RESP_SLVERR, 1, txn.addr,
                              txn.id, target, 0, requester);
              env.write_register(requester, `MAR_REG_ERR_STATUS, 32'h1);
            end
          end
      end
      env.memories[target].b_gather = 0;
      env.managers[requester].bready_percent = 100;

      // Read every block back through the model
      for (int pattern = 0; pattern < 16; pattern++)
        transfer(requester, make(0, 8'h28, region + 40'(pattern) * 40'h1000, 63, 4));
      check_target_ports(target);
    end

    back = mar_cover::count("cc_write_responses_back_to_back") - back_before;
    mixed = mar_cover::count("cc_write_responses_back_to_back_mixed") - mixed_before;
    env.progress($sformatf("%0d split writes, %0d B pairs of one group landed in consecutive cycles, %0d of them with different codes",
                           bursts, back, mixed));
    if (mixed < 20)
      mar_log::error($sformatf("only %0d B pairs with different codes landed back to back, so the case was not reached", mixed));
  endtask

  // Split reads whose packets answer SLVERR and OKAY, one at a time and then several in one group
  task split_read_r_back_to_back();
    int pairs[2][2] = '{'{0, nodes - 1}, '{env.node(0, env.mesh_y - 1), env.node(env.mesh_x - 1, 0)}};
    longint back_before = mar_cover::count("cc_read_packets_back_to_back");
    longint mixed_before = mar_cover::count("cc_read_packets_back_to_back_mixed");
    longint back;
    longint mixed;
    mar_axi_txn txn;
    mar_axi_txn group[$];

    foreach (pairs[pair]) begin
      int requester = pairs[pair][0];
      int target = pairs[pair][1];
      bit [39:0] region = mar_ref_model::tile_address(target, 40'h7_0000);
      for (int pattern = 0; pattern < 16; pattern++) error_windows(target, region + 40'(pattern) * 40'h1000, pattern);
      env.memories[target].check_target = 1;

      // Fill the blocks with known data, the error windows dropping theirs
      env.progress($sformatf("tile %0d fills 16 blocks of tile %0d", requester, target));
      for (int pattern = 0; pattern < 16; pattern++)
        transfer(requester, make(1, 8'h30, region + 40'(pattern) * 40'h1000, 63, 4));
      env.write_register(requester, `MAR_REG_ERR_STATUS, 32'h1);

      // Read every shape alone and check the error log
      env.progress("read every shape over every pattern, one burst at a time");
      for (int pattern = 0; pattern < 16; pattern++)
        foreach (shape_offset[shape]) begin
          txn = make(0, 8'(8'h31 + shape), region + 40'(pattern) * 40'h1000 + 40'(shape_offset[shape]),
                     shape_len[shape], 4);
          transfer(requester, txn);
          if (txn.rdata.size() != txn.beats())
            mar_log::error($sformatf("%s: %0d of %0d beats", txn.describe(), txn.rdata.size(), txn.beats()));
          if (shape_has_error(pattern, shape)) begin
            check_error_log($sformatf("pattern %0d shape %0d", pattern, shape), `MAR_RESP_SLVERR, 0, txn.addr,
                            txn.id, target, 0, requester);
            env.write_register(requester, `MAR_REG_ERR_STATUS, 32'h1);
          end
        end

      // Queue all shapes of a pattern in one group with RREADY at 40 percent
      env.progress("read the shapes of each pattern back to back in one group, RREADY 40%");
      env.managers[requester].rready_percent = 40;
      for (int pattern = 0; pattern < 16; pattern++) begin
        group.delete();
        foreach (shape_offset[shape]) begin
          txn = make(0, 8'h3A, region + 40'(pattern) * 40'h1000 + 40'(shape_offset[shape]), shape_len[shape], 4);
          env.managers[requester].submit(txn);
          group.push_back(txn);
        end
        foreach (group[index]) wait_done(group[index]);
      end
      env.managers[requester].rready_percent = 100;
      env.write_register(requester, `MAR_REG_ERR_STATUS, 32'h1);
      check_target_ports(target);
    end

    back = mar_cover::count("cc_read_packets_back_to_back") - back_before;
    mixed = mar_cover::count("cc_read_packets_back_to_back_mixed") - mixed_before;
    env.progress($sformatf("%0d read response flits followed a flit of another packet of their group in the cycle before, %0d with a different code",
                           back, mixed));
    if (mixed < 20)
      mar_log::error($sformatf("only %0d read packets with different codes landed back to back, so the case was not reached", mixed));
  endtask

  // Every other tile reads and writes the centre tile, whose memory sends each B with an R beat
  task target_r_and_b_same_edge();
    int target = env.node(env.mesh_x / 2, env.mesh_y / 2);
    longint pairs_before = mar_cover::count("cc_target_r_and_b_same_edge");
    longint pairs;
    int source = 0;
    bit idle;

    for (int tile = 0; tile < nodes; tile++) begin
      mar_range_t range;
      range.lowest = mar_ref_model::tile_address(target, 40'h10_0000 + 40'(tile) * 40'h4000 + 40'h300);
      range.highest = range.lowest + 40'hFF;
      env.model.error_ranges[target].push_back(range);
    end
    env.memories[target].b_with_r = 1;
    env.memories[target].check_target = 1;

    env.progress($sformatf("every other tile reads and writes tile %0d, whose memory pairs each B with an R beat", target));
    feeding = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      bit [39:0] base = mar_ref_model::tile_address(target, 40'h10_0000 + 40'(tile) * 40'h4000);
      if (tile == target) continue;
      start_feed(tile, 0, base, 1, 3, source % 2 ? 15 : 7, 4);
      start_feed(tile, 1, base, 4, 2, source % 3, 4);
      source++;
    end
    env.mesh_cycles(5000);
    feeding = 0;
    env.wait_idle(idle_limit, idle);
    env.memories[target].b_with_r = 0;

    pairs = mar_cover::count("cc_target_r_and_b_same_edge") - pairs_before;
    env.progress($sformatf("tile %0d m_axi: %0d edges took an R beat and a B together", target, pairs));
    check_target_ports(target);
    if (pairs < 200)
      mar_log::error($sformatf("only %0d edges took an R beat and a B together, so the case was not reached", pairs));
  endtask

  // Reopen one group after another on the other lane, with other tiles loading the same links
  bit [39:0] reopen_addresses[4];

  task reopen_rounds(int requester, int target, bit [7:0] id, int rounds);
    mar_axi_txn txns[$];
    mar_axi_txn txn;
    bit [39:0] base = mar_ref_model::tile_address(target, 40'h20_0000 + 40'(requester) * 40'h1000);
    for (int round = 0; round < rounds; round++) begin
      int count = 1 + $urandom_range(2);
      bit write = round % 3 != 2;
      txns.delete();

      // Issue one to three same-ID bursts over the same four addresses, split or not
      for (int index = 0; index < count; index++) begin
        bit [39:0] address = base + 40'($urandom_range(3)) * 40'h100 + (index % 2 ? 40'hF0 : 40'h0);
        txn = make(write, id, address, index % 2 ? 3 : 15, 4);
        env.managers[requester].submit(txn);
        txns.push_back(txn);
      end
      foreach (txns[index]) wait_done(txns[index]);

      // Leave a gap of 0 to 5 tile cycles after the last handshake, so the group reopens
      repeat ($urandom_range(5)) @(posedge env.managers[requester].vif.clk);
      if (round % 10 == 9) env.progress($sformatf("tile %0d: %0d rounds done", requester, round + 1));
    end
  endtask

  task group_reopen_other_lane();
    int reopen_pairs[3][2] = '{'{0, nodes - 1}, '{env.node(env.mesh_x - 1, 0), env.node(0, env.mesh_y - 1)},
                               '{env.node(1, 1), env.node(0, 0)}};
    longint reopen_before = mar_cover::count("cc_group_reopen_other_lane");
    longint interleaved_before = mar_cover::count("cc_request_lanes_interleaved");
    longint reopened;
    longint interleaved;
    int rounds = 40;
    void'($value$plusargs("REOPEN_ROUNDS=%d", rounds));

    // Load every tile with writes and reads on both lanes toward the same targets
    env.progress("load the mesh with writes and reads of four IDs from every tile");
    feeding = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      int target = reopen_pairs[tile % 3][1];
      bit requester = tile inside {reopen_pairs[0][0], reopen_pairs[1][0], reopen_pairs[2][0]};
      if (target == tile) target = env.node(env.mesh_x / 2, env.mesh_y / 2);

      // Keep the load light enough that each round waits behind few bursts
      env.managers[tile].max_writes = requester ? 4 : 8;
      env.managers[tile].max_reads = requester ? 4 : 8;
      start_feed(tile, 1, mar_ref_model::tile_address(target, 40'h30_0000 + 40'(tile) * 40'h2000), 8, 4, 7, 1);
      start_feed(tile, 0, mar_ref_model::tile_address(target, 40'h30_0000 + 40'(tile) * 40'h2000), 12, 2, 7, 1);
    end
    env.mesh_cycles(400);

    // Run the reopening sequences from three tiles at once
    env.progress($sformatf("three tiles reopen one group at a time, %0d rounds each", rounds));
    fork
      reopen_rounds(reopen_pairs[0][0], reopen_pairs[0][1], 8'h3, rounds);
      reopen_rounds(reopen_pairs[1][0], reopen_pairs[1][1], 8'h3, rounds);
      reopen_rounds(reopen_pairs[2][0], reopen_pairs[2][1], 8'h5, rounds);
    join
    feeding = 0;

    reopened = mar_cover::count("cc_group_reopen_other_lane") - reopen_before;
    interleaved = mar_cover::count("cc_request_lanes_interleaved") - interleaved_before;
    env.progress($sformatf("%0d groups reopened on the other lane, %0d request flits interleaved with the other lane's write packet",
                           reopened, interleaved));
    if (reopened < 40)
      mar_log::error($sformatf("only %0d groups reopened on the other lane, so the case was not reached", reopened));
    if (interleaved < 100)
      mar_log::error($sformatf("only %0d request flits interleaved on an injection link, so the case was not reached", interleaved));
  endtask

  // Write THRESH on every node and let the writes take effect
  task set_threshold_all(int threshold);
    for (int tile = 0; tile < nodes; tile++) env.write_register(tile, `MAR_REG_THRESH, 32'(threshold));
    env.mesh_cycles(10);
  endtask

  // Load the mesh with reads across it and count the loose choices over a window
  task threshold_phase(int threshold, int cycles, output longint taken, output longint refused);
    longint taken_before;
    longint refused_before;
    bit idle;
    set_threshold_all(threshold);
    taken_before = mar_cover::count("fallback_taken");
    refused_before = mar_cover::count("fallback_refused");
    feeding = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      int opposite = nodes - 1 - tile;
      if (opposite == tile) opposite = 0;
      start_feed(tile, 0, mar_ref_model::tile_address(opposite, 40'h40_0000 + 40'(tile) * 40'h2000), 1, 4, 15, 8);
      start_feed(tile, 1, mar_ref_model::tile_address(opposite, 40'h48_0000 + 40'(tile) * 40'h2000), 6, 2, 15, 2);
    end
    env.mesh_cycles(cycles);
    feeding = 0;

    // Drain before the next THRESH, so no choice made under this one is counted there
    env.wait_idle(idle_limit, idle);
    taken = mar_cover::count("fallback_taken") - taken_before;
    refused = mar_cover::count("fallback_refused") - refused_before;
    env.progress($sformatf("THRESH %0d: loose dual-path hops with two outputs, %0d on the PATH axis, %0d off it",
                           threshold, refused, taken));
  endtask

  task thresh_zero_no_fallback();
    int thresholds[3] = '{0, `MAR_THRESH_MAX, 0};
    longint taken;
    longint refused;
    foreach (thresholds[phase]) begin
      threshold_phase(thresholds[phase], 3000, taken, refused);
      if (thresholds[phase] == 0) begin
        mar_cover::hit("cc_loose_choice_at_thresh_zero", refused + taken);
        if (taken != 0)
          mar_log::error($sformatf("THRESH 0 on every node: %0d loose heads left their PATH axis", taken));
        if (refused < 300)
          mar_log::error($sformatf("THRESH 0: only %0d loose heads had two outputs, so the case was not reached", refused));
      end else if (taken == 0) begin
        mar_log::error($sformatf("THRESH %0d: no loose head left its PATH axis under the load, so the case was not reached",
                                 thresholds[phase]));
      end
    end
  endtask

  // Every tile reads and writes one target with many IDs, checking its memory port against the limits
  task target_limits_under_load();
    int target = env.node(env.mesh_x / 2, env.mesh_y / 2);
    mar_axi_memory memory = env.memories[target];
    bit idle;
    memory.check_target = 1;
    foreach (env.managers[tile]) begin
      env.managers[tile].max_reads = 32;
      env.managers[tile].max_writes = 32;
    end

    env.progress($sformatf("every tile reads and writes tile %0d over eight IDs each", target));
    feeding = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      bit [39:0] base = mar_ref_model::tile_address(target, 40'h50_0000 + 40'(tile) * 40'h4000);
      start_feed(tile, 0, base, 1, 4, tile % 2 ? 15 : 1, 8);
      start_feed(tile, 1, base, 5, 4, tile % 3, 8);
    end
    env.mesh_cycles(4000);
    feeding = 0;
    env.wait_idle(idle_limit, idle);
    check_target_ports(target);
    if (memory.most_reads < 4 || memory.most_writes < 8)
      mar_log::error($sformatf("tile %0d memory held at most %0d reads and %0d writes, so the limits were not approached",
                               target, memory.most_reads, memory.most_writes));
  endtask

  // Record the requests a tile memory takes, with the fields that must pass through unchanged
  typedef struct {
    int tile;
    bit write;
    bit [13:0] id;
    bit [39:0] addr;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    bit [3:0] region;
  } memory_request_t;

  memory_request_t memory_requests[$];
  bit watching_memories = 0;

  task watch_memory_requests(int tile);
    virtual mar_axi_if #(.ID_W(14)) port = env.memories[tile].vif;
    memory_request_t request;
    while (watching_memories) begin
      @(posedge port.clk);
      request.tile = tile;
      if (port.arvalid === 1'b1 && port.arready === 1'b1) begin
        request.write = 0;
        request.id = port.arid;
        request.addr = port.araddr;
        request.lock = port.arlock;
        request.cache = port.arcache;
        request.prot = port.arprot;
        request.qos = port.arqos;
        request.region = port.arregion;
        memory_requests.push_back(request);
      end
      if (port.awvalid === 1'b1 && port.awready === 1'b1) begin
        request.write = 1;
        request.id = port.awid;
        request.addr = port.awaddr;
        request.lock = port.awlock;
        request.cache = port.awcache;
        request.prot = port.awprot;
        request.qos = port.awqos;
        request.region = port.awregion;
        memory_requests.push_back(request);
      end
    end
  endtask

  // Give a transaction random side-band fields
  function void random_sideband(mar_axi_txn txn);
    txn.cache = 4'($urandom_range(15));
    txn.prot = 3'($urandom_range(7));
    txn.qos = 4'($urandom_range(15));
    txn.region = 4'($urandom_range(15));
  endfunction

  // Run one exclusive pair with side-band fields and expect EXOKAY on both
  mar_axi_txn sideband_txns[$];

  task exclusive_sideband(int tile, int dest, int level);
    bit [39:0] addr = mar_ref_model::tile_address(dest, 40'h68_0000 + 40'(tile) * 40'h100);
    mar_axi_txn read_txn = make(0, 8'h7E, addr, 1, 4);
    mar_axi_txn write_txn = make(1, 8'h7E, addr, 1, 4);
    read_txn.lock = 1;
    write_txn.lock = 1;
    random_sideband(read_txn);
    random_sideband(write_txn);
    read_txn.qos = 4'(level);
    write_txn.qos = level > 0 ? 4'(level - 1) : 4'd0;
    sideband_txns.push_back(read_txn);
    sideband_txns.push_back(write_txn);
    transfer(tile, read_txn);
    transfer(tile, write_txn);
    if (read_txn.rresp.size() != 2 || read_txn.rresp[0] != `MAR_RESP_EXOKAY || read_txn.rresp[1] != `MAR_RESP_EXOKAY)
      mar_log::error($sformatf("%s: RRESP %p, expected EXOKAY on both beats", read_txn.describe(), read_txn.rresp));
    if (write_txn.bresp != `MAR_RESP_EXOKAY)
      mar_log::error($sformatf("%s: BRESP %0d, expected EXOKAY", write_txn.describe(), write_txn.bresp));
  endtask

  // Compare the heads and memory requests of one transaction with its AXI fields and the tile's QoS level
  function void check_sideband(mar_axi_txn txn, int level, ref int checked);
    bit [2:0] request_type = txn.write ? `MAR_PKT_WR_REQ : `MAR_PKT_RD_REQ;
    bit [2:0] response_type = txn.write ? `MAR_PKT_WR_RSP : `MAR_PKT_RD_RSP;
    bit priority_expected = txn.qos >= 4'(level);
    bit [13:0] memory_id = {6'(txn.tile), txn.id};
    int requests = 0;
    int responses = 0;
    int pieces = 0;
    string name = txn.describe();

    // Check each request head injected for the transaction
    foreach (mar_probe::injected_heads[txn.tile][index]) begin
      mar_packet_t head = mar_probe::injected_heads[txn.tile][index];
      if (head.kind != request_type || head.axi_id != int'(txn.id)) continue;
      requests++;
      if (head.prio != priority_expected || head.qos != txn.qos || head.lock != txn.lock || head.cache != txn.cache ||
          head.prot != txn.prot || head.region != txn.region)
        mar_log::error($sformatf("%s qos %0d at LEVEL %0d: request head PRIO %0d QOS %0d LOCK %0d CACHE %0d PROT %0d REGION %0d, expected PRIO %0d and the AXI fields %0d %0d %0d %0d %0d",
                                 name, txn.qos, level, head.prio, head.qos, head.lock, head.cache, head.prot,
                                 head.region, priority_expected, txn.qos, txn.lock, txn.cache, txn.prot, txn.region));
    end

    // Check each response that landed for it, PRIO from the router fields of its head flit
    foreach (mar_probe::ejected_heads[txn.tile][index]) begin
      mar_packet_t head = mar_probe::ejected_heads[txn.tile][index];
      if (head.kind != response_type || head.axi_id != int'(txn.id)) continue;
      responses++;
      if (head.prio != priority_expected)
        mar_log::error($sformatf("%s qos %0d at LEVEL %0d: response head PRIO %0d, expected the request's %0d", name,
                                 txn.qos, level, head.prio, priority_expected));
    end

    // Check each piece the target memory took
    foreach (memory_requests[index]) begin
      memory_request_t request = memory_requests[index];
      if (request.write != txn.write || request.id != memory_id) continue;
      pieces++;
      if (request.tile != txn.dest)
        mar_log::error($sformatf("%s: piece at 0x%010h reached tile %0d, expected %0d", name, request.addr, request.tile,
                                 txn.dest));
      if (request.lock != txn.lock || request.cache != txn.cache || request.prot != txn.prot || request.qos != txn.qos ||
          request.region != txn.region)
        mar_log::error($sformatf("%s: m_axi piece at 0x%010h LOCK %0d CACHE %0d PROT %0d QOS %0d REGION %0d, expected %0d %0d %0d %0d %0d",
                                 name, request.addr, request.lock, request.cache, request.prot, request.qos,
                                 request.region, txn.lock, txn.cache, txn.prot, txn.qos, txn.region));
    end

    if (requests != txn.packets() || responses != txn.packets() || pieces != txn.packets())
      mar_log::error($sformatf("%s: %0d request heads, %0d response heads and %0d m_axi pieces with ID 0x%04h, expected %0d of each",
                               name, requests, responses, pieces, memory_id, txn.packets()));
    checked += requests + responses + pieces;
  endfunction

  // Map AxQOS to PRIO against a different QOS_CTRL.LEVEL on every tile, and pass the side-band fields to m_axi
  task qos_sideband();
    int levels[9] = '{0, 4, 8, 15, 1, 9, 12, 3, 7};
    mar_axi_txn txn;
    int checked = 0;
    int high = 0;
    bit idle;

    env.progress("program a different QOS_CTRL.LEVEL on every tile");
    for (int tile = 0; tile < nodes; tile++) env.write_register(tile, `MAR_REG_QOS_CTRL, 32'(levels[tile % 9]));
    mar_probe::clear_head_log();
    mar_probe::head_log_on = 1;
    memory_requests.delete();
    watching_memories = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_memory_requests(index);
      join_none
    end

    // Send one-packet and split bursts, one transaction per ID and direction, with AxQOS on both sides of LEVEL
    env.progress("every tile reads and writes with random AxQOS, AxCACHE, AxPROT and AxREGION");
    for (int tile = 0; tile < nodes; tile++) begin
      int level = levels[tile % 9];
      for (int k = 0; k < 12; k++) begin
        int dest = (tile + 1 + k) % nodes;
        bit [39:0] addr = mar_ref_model::tile_address(dest, 40'h60_0000 + 40'(tile) * 40'h4000 + 40'(k) * 40'h200 +
                                                      (k % 3 == 0 ? 40'hF0 : 40'h0));
        txn = make(k % 2, 8'(8'h70 + k / 2), addr, k % 3 == 0 ? 3 : 15, 4);
        random_sideband(txn);
        if (k < 2) txn.qos = 4'(level);
        else if (k < 4) txn.qos = level > 0 ? 4'(level - 1) : 4'd15;
        env.managers[tile].submit(txn);
        sideband_txns.push_back(txn);
      end
    end
    env.wait_idle(idle_limit, idle);

    // Run an exclusive pair from every tile
    env.progress("every tile runs an exclusive pair with side-band fields");
    fork
      begin
        for (int tile = 0; tile < nodes; tile++) begin
          automatic int index = tile;
          fork
            exclusive_sideband(index, (index + 2) % nodes, levels[index % 9]);
          join_none
        end
        wait fork;
      end
    join
    env.mesh_cycles(50);
    watching_memories = 0;
    mar_probe::head_log_on = 0;

    // Compare every transaction's heads and memory pieces
    foreach (sideband_txns[index]) begin
      txn = sideband_txns[index];
      if (!txn.done) continue;
      if (txn.qos >= 4'(levels[txn.tile % 9])) high++;
      check_sideband(txn, levels[txn.tile % 9], checked);
    end
    env.progress($sformatf("%0d transactions, %0d of them high priority, %0d heads and m_axi pieces compared",
                           sideband_txns.size(), high, checked));
    if (high == 0 || high == sideband_txns.size()) mar_log::error("the transactions did not cover both priorities");
  endtask

  // Wait until a tile's handshakes of one direction stop rising, and return the count
  task settle_handshakes(int tile, bit write, output longint count);
    longint last = -1;
    int quiet = 0;
    int waited = 0;
    count = write ? env.managers[tile].aw_handshakes : env.managers[tile].ar_handshakes;
    while (quiet < 600 && waited < 8000) begin
      env.mesh_cycles(50);
      waited += 50;
      count = write ? env.managers[tile].aw_handshakes : env.managers[tile].ar_handshakes;
      if (count == last) quiet += 50;
      else quiet = 0;
      last = count;
    end
  endtask

  // Finished responses that the crossing toward the tile holds past the tables, and requests it holds ahead of them
  localparam int crossing_responses = 9;
  localparam int crossing_requests = 8;
  localparam int waiting_requests = 2;

  // Offer more requests than a limit with READY low, and compare what was accepted and injected with the limit
  task limit_phase(bit write, int ids, int count, int limit);
    int requester = 0;
    mar_axi_manager manager = env.managers[requester];
    longint accepted_before = write ? manager.aw_handshakes : manager.ar_handshakes;
    longint accepted_after;
    longint accepted;
    int injected = 0;
    int expected = limit + crossing_responses;
    int accepted_most = expected + waiting_requests + crossing_requests;
    bit seen_ids[bit [7:0]];
    bit seen_rids[bit [`MAR_RID_W-1:0]];
    bit idle;
    string kind = write ? "writes" : "reads";
    bit [2:0] request_type = write ? `MAR_PKT_WR_REQ : `MAR_PKT_RD_REQ;

    // Offer more than can be injected, or an overrun would go unseen
    if (count <= expected) begin
      mar_log::error($sformatf("%0d %s offered, not more than the %0d that can be injected", count, kind, expected));
      return;
    end
    if (accepted_most > count) accepted_most = count;

    env.progress($sformatf("offer %0d single-beat %s over %0d IDs with %s low", count, kind, ids, write ? "BREADY" : "RREADY"));
    if (write) manager.bready_percent = 0;
    else manager.rready_percent = 0;
    mar_probe::clear_head_log();
    mar_probe::head_log_on = 1;
    for (int index = 0; index < count; index++) begin
      int dest = ids == 2 ? (index % 2 ? 1 : nodes - 1) : nodes - 1;
      bit [7:0] id = ids == 2 ? 8'(8'h60 + index % 2) : 8'(8'h40 + index % ids);
      bit [39:0] addr = mar_ref_model::tile_address(dest, 40'h70_0000 + 40'(write) * 40'h1_0000 + 40'(ids) * 40'h1000 +
                                                    40'(index) * 40'h40);
      manager.submit(make(write, id, addr, 0, 4));
    end
    settle_handshakes(requester, write, accepted_after);
    accepted = accepted_after - accepted_before;
    mar_probe::head_log_on = 0;

    // Count the request packets injected and the IDs they carry
    foreach (mar_probe::injected_heads[requester][index]) begin
      mar_packet_t head = mar_probe::injected_heads[requester][index];
      if (head.kind != request_type) continue;
      injected++;
      seen_ids[8'(head.axi_id)] = 1;
      seen_rids[head.rid] = 1;
    end
    env.progress($sformatf("%s: %0d accepted on s_axi, %0d injected over %0d IDs and %0d remapped IDs, limit %0d plus %0d in the crossing",
                           kind, accepted, injected, seen_ids.size(), seen_rids.size(), limit, crossing_responses));

    // Check the table limit, or the ID limit, plus the finished responses in the crossing
    if (ids == 2) begin
      if (injected != expected)
        mar_log::error($sformatf("%0d %s of two IDs injected with none answered, expected %0d (limit %0d plus %0d)",
                                 injected, kind, expected, limit, crossing_responses));
      if (seen_ids.size() != 2)
        mar_log::error($sformatf("%s of two IDs injected over %0d IDs", kind, seen_ids.size()));
    end else begin
      if (seen_ids.size() != expected)
        mar_log::error($sformatf("%s of %0d IDs: %0d IDs injected with none answered, expected %0d (limit %0d plus %0d)",
                                 kind, ids, seen_ids.size(), expected, limit, crossing_responses));
      if (injected != expected)
        mar_log::error($sformatf("%s of %0d IDs, one each: %0d injected, expected %0d", kind, ids, injected, expected));
    end

    // Check acceptance against the waiting requests and the request crossing
    if (accepted < expected || accepted > accepted_most)
      mar_log::error($sformatf("%0d %s accepted on s_axi, expected %0d to %0d (%0d injected, up to %0d waiting and %0d in the crossing)",
                               accepted, kind, expected, accepted_most, expected, waiting_requests, crossing_requests));

    // Release READY and let every response return through the model
    if (write) manager.bready_percent = 100;
    else manager.rready_percent = 100;
    env.wait_idle(idle_limit, idle);
  endtask

  // Fill the outstanding tables and the ID remap entries of one requester
  task requester_limits();
    env.managers[0].max_reads = 64;
    env.managers[0].max_writes = 64;
    env.managers[0].early_w_percent = 0;
    limit_phase(0, 2, 56, `MAR_OUTSTANDING);
    limit_phase(0, 48, 48, `MAR_REMAP_ENTRIES);
    limit_phase(1, 2, 56, `MAR_OUTSTANDING);
    limit_phase(1, 48, 48, `MAR_REMAP_ENTRIES);
  endtask

  // Check that a port of a tile in reset presents no request to its memory
  int memory_requests_in_reset = 0;
  bit watching_reset_port = 0;

  task watch_memory_in_reset(int tile);
    virtual mar_axi_if #(.ID_W(14)) port = env.memories[tile].vif;
    while (watching_reset_port) begin
      @(posedge port.clk);
      if (port.awvalid === 1'b1 || port.arvalid === 1'b1 || port.wvalid === 1'b1) memory_requests_in_reset++;
    end
  endtask

  // Hold a tile in reset while the others read and write it, and expect SLVERR without a memory access
  task isolated_tile_slverr();
    int target = env.node(env.mesh_x / 2, env.mesh_y / 2);
    bit [39:0] region = mar_ref_model::tile_address(target, 40'h9_0000);
    mar_axi_txn fills[4];
    mar_axi_txn first[64];
    mar_axi_txn during[$];
    mar_axi_txn txn;
    bit [31:0] status;
    bit error;
    int waited = 0;
    bit all_done;

    // Fill the region with known data
    env.progress($sformatf("tile 0 fills 4 KB of tile %0d", target));
    foreach (fills[block]) begin
      fills[block] = make(1, 8'h50, region + 40'(block) * 40'h400, 63, 4);
      transfer(0, fills[block]);
    end
    for (int tile = 0; tile < nodes; tile++) begin
      env.write_register(tile, `MAR_REG_ERR_STATUS, 32'h1);
      env.write_register(tile, `MAR_REG_IRQ_ENABLE, 32'h1);
    end

    // Hold the target in reset and check that its memory port stays quiet
    env.progress($sformatf("hold tile %0d in reset", target));
    env.assert_tile_reset(target);
    env.mesh_cycles(100);
    env.apbs[target].read(`MAR_REG_STATUS, status, error);
    if (!status[2]) mar_log::error($sformatf("tile %0d STATUS 0x%08h in reset, expected ISOLATED 1", target, status));
    memory_requests_in_reset = 0;
    watching_reset_port = 1;
    fork
      watch_memory_in_reset(target);
    join_none

    // Send one split read alone from each tile, so it is the first error logged, then reads and writes together
    env.progress("every other tile reads and writes the isolated tile");
    for (int tile = 0; tile < nodes; tile++) begin
      if (tile == target) continue;
      first[tile] = make(0, 8'h51, region + 40'(tile) * 40'h100 + 40'hF0, 3, 4);
      env.managers[tile].submit(first[tile]);
      during.push_back(first[tile]);
    end
    for (int tile = 0; tile < nodes; tile++) begin
      if (tile == target) continue;
      wait_done(first[tile], 5000);
      txn = make(0, 8'h52, region + 40'h400, 63, 4);
      env.managers[tile].submit(txn);
      during.push_back(txn);
      txn = make(1, 8'h53, region + 40'(tile) * 40'h100 + 40'hF0, 3, 4);
      env.managers[tile].submit(txn);
      during.push_back(txn);
      txn = make(1, 8'h54, region + 40'h800, 31, 4);
      env.managers[tile].submit(txn);
      during.push_back(txn);
    end
    do begin
      env.mesh_cycles(10);
      waited += 10;
      all_done = 1;
      foreach (during[index]) if (!during[index].done) all_done = 0;
    end while (!all_done && waited < 5000);

    // Expect SLVERR with zero data on every beat and every B
    foreach (during[index]) begin
      txn = during[index];
      if (!txn.done) begin
        mar_log::error($sformatf("%s: not answered within 5000 cycles while tile %0d was held in reset", txn.describe(), target));
        continue;
      end
      if (txn.write && txn.bresp != `MAR_RESP_SLVERR)
        mar_log::error($sformatf("%s: BRESP %0d to an isolated tile, expected SLVERR", txn.describe(), txn.bresp));
      if (!txn.write) begin
        if (txn.rresp.size() != txn.beats())
          mar_log::error($sformatf("%s: %0d of %0d beats", txn.describe(), txn.rresp.size(), txn.beats()));
        foreach (txn.rresp[beat])
          if (txn.rresp[beat] != `MAR_RESP_SLVERR || txn.rdata[beat] != 0) begin
            mar_log::error($sformatf("%s: beat %0d RRESP %0d data 0x%032h from an isolated tile, expected SLVERR with zero data",
                                     txn.describe(), beat, txn.rresp[beat], txn.rdata[beat]));
            break;
          end
      end
    end
    env.progress($sformatf("%0d transactions answered while tile %0d was held in reset", during.size(), target));

    // Check the error log and interrupt of every requester
    for (int tile = 0; tile < nodes; tile++) begin
      if (tile == target) continue;
      check_error_log($sformatf("tile %0d after four errors", tile), `MAR_RESP_SLVERR, 0, first[tile].addr, 8'h51, target,
                      3, tile);
      if (env.resets.irq[tile] !== 1'b1)
        mar_log::error($sformatf("tile %0d irq low with an error logged and IRQ_ENABLE set", tile));
    end
    env.apbs[target].read(`MAR_REG_STATUS, status, error);
    if (!status[2]) mar_log::error($sformatf("tile %0d STATUS 0x%08h still in reset, expected ISOLATED 1", target, status));
    watching_reset_port = 0;
    env.mesh_cycles(2);
    if (memory_requests_in_reset != 0)
      mar_log::error($sformatf("tile %0d m_axi presented AW, W or AR in %0d cycles while the tile was held in reset",
                               target, memory_requests_in_reset));

    // Release the tile and read the region back unchanged
    env.progress($sformatf("release tile %0d and read the region back", target));
    env.release_tile_reset(target, "held");
    env.wait_isolation_end(target);
    foreach (fills[block]) begin
      txn = make(0, 8'h55, fills[block].addr, 63, 4);
      transfer(0, txn);
      foreach (txn.rdata[beat])
        if (txn.rresp[beat] != `MAR_RESP_OKAY || txn.rdata[beat] != fills[block].wdata[beat]) begin
          mar_log::error($sformatf("%s: beat %0d RRESP %0d data 0x%032h, expected OKAY and the data written before the reset 0x%032h",
                                   txn.describe(), beat, txn.rresp[beat], txn.rdata[beat], fills[block].wdata[beat]));
          break;
        end
    end
    for (int tile = 0; tile < nodes; tile++)
      if (tile != target) env.managers[tile].submit(make(0, 8'h56, region + 40'(tile) * 40'h100, 15, 4));
  endtask

  // Name the release orders of a reset of both domains. Strings stay out of forked task arguments,
  // because Verilator 5.052 freed a string captured by a nested fork twice.
  string reset_orders[3] = '{"released together", "mesh released first", "tiles released first"};

  // Check that a tile offers a request in its first or second cycle out of reset
  task check_first_cycle_offer(int tile, int order);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    int edges = 0;
    bit offered = 0;
    while (port.domain_rst_n !== 1'b1 && edges < 400) begin
      @(posedge port.clk);
      edges++;
    end
    offered = port.awvalid === 1'b1 || port.arvalid === 1'b1;
    @(posedge port.clk);
    offered |= port.awvalid === 1'b1 || port.arvalid === 1'b1;
    if (!offered)
      mar_log::error($sformatf("tile %0d offered no request in its first cycle after a reset of both domains, %s", tile,
                               reset_orders[order]));
  endtask

  task check_first_cycle_offers(int order);
    fork
      begin
        for (int tile = 0; tile < nodes; tile++) begin
          automatic int index = tile;
          fork
            check_first_cycle_offer(index, order);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Offer a read and a write on every tile, right after its reset
  task offer_after_reset(int round);
    foreach (env.managers[tile]) begin
      env.managers[tile].valid_gap_percent = 0;
      env.managers[tile].submit(make(0, 8'h24, mar_ref_model::tile_address((tile + 1) % nodes, 40'h7_8000 + 40'(round * 256)), 3, 4));
      env.managers[tile].submit(make(1, 8'h25, mar_ref_model::tile_address((tile + 2) % nodes, 40'h7_C000 + 40'(tile * 1024 + round * 64)), 3, 4));
    end
  endtask

  // Release every tile reset and check the first-cycle offers
  task release_all_tiles(string what);
    for (int tile = 0; tile < nodes; tile++) env.resets.tile_rst_n[tile] <= 1'b1;
    for (int tile = 0; tile < nodes; tile++) env.release_tile_reset(tile, what);
  endtask

  // Read every register of a tile against the model
  task read_all_registers(int tile);
    bit [31:0] data;
    for (int offset = 0; offset <= 'h9C; offset += 4) env.read_register(tile, 12'(offset), data);
  endtask

  // Reset one domain alone and then both together in mid traffic, and check what the registers keep
  task both_resets_mid_traffic();
    int target = env.node(env.mesh_x / 2, env.mesh_y / 2);
    bit [31:0] data;
    bit error;
    bit idle;
    longint handshakes;

    // Program registers on every tile, odd-even mode on the even tiles
    env.progress("program THRESH, QOS_CTRL, regulators, IRQ_ENABLE and the mode on every tile");
    for (int tile = 0; tile < nodes; tile++) begin
      env.write_register(tile, `MAR_REG_THRESH, 32'(3 + tile % 5));
      env.write_register(tile, `MAR_REG_QOS_CTRL, 32'(tile % 16));
      env.write_register(tile, `MAR_REG_RD_REGULATOR, 32'h0020_1000);
      env.write_register(tile, `MAR_REG_WR_REGULATOR, 32'h0030_2000);
      env.write_register(tile, `MAR_REG_IRQ_ENABLE, 32'h1);
      if (tile % 2 == 0) env.set_mode(tile, `MAR_MODE_OE);
    end

    // A tile reset alone keeps the tile's registers
    random_traffic(`MAR_MODE_DP, 8, 10);
    env.mesh_cycles(300);
    add_traffic_until_open(target);
    require_open(open_around(target), $sformatf("the reset of tile %0d alone", target));
    env.reset_tile(target, 40);
    env.wait_isolation_end(target);
    env.progress($sformatf("tile %0d keeps its registers", target));
    read_all_registers(target);
    env.wait_idle(idle_limit, idle);

    // Log an error on tile 0 so that the mesh reset has a log and an interrupt to clear
    transfer(0, make(1, 8'h26, 40'h30_0000_0040, 0, 4));
    env.mesh_cycles(20);
    if (env.resets.irq[0] !== 1'b1) mar_log::error("tile 0 irq low after a decode error with IRQ_ENABLE set");

    // A mesh reset alone clears every register, and an APB write started during it waits for
    // the end of the reset and is then performed
    env.progress("mesh reset alone in mid traffic, with an APB write to THRESH of tile 1 during it");
    feeding = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      start_feed(tile, 0, mar_ref_model::tile_address((tile + 1) % nodes, 40'h7_0000 + 40'(tile) * 40'h800), 1, 2, 7);
      start_feed(tile, 1, mar_ref_model::tile_address((tile + 2) % nodes, 40'h7_4000 + 40'(tile) * 40'h800), 3, 2, 7);
    end
    env.mesh_cycles(300);
    fork
      begin
        bit refused;
        env.mesh_cycles(15);
        env.apbs[1 % nodes].write(`MAR_REG_THRESH, 32'h1, refused);
        if (env.resets.mesh_rst_n !== 1'b1) mar_log::error("tile 1 APB write of THRESH completed while the mesh reset was asserted");
        if (refused) mar_log::error("tile 1 APB write of THRESH after a mesh reset refused with PSLVERR");
        void'(env.model.register_write(1 % nodes, `MAR_REG_THRESH, 32'h1, 4'hF));
      end
    join_none
    require_open(open_anywhere(), "the mesh reset alone");
    env.reset_mesh(40);
    feeding = 0;
    foreach (env.managers[tile]) env.managers[tile].cancel_unissued();
    env.mesh_cycles(10);
    for (int tile = 0; tile < nodes; tile++) begin
      read_all_registers(tile);
      env.apbs[tile].read(`MAR_REG_STATUS, data, error);
      if (data[2]) mar_log::error($sformatf("tile %0d STATUS 0x%08h after a mesh reset alone, expected ISOLATED 0", tile, data));
      env.apbs[tile].read(`MAR_REG_ERR_STATUS, data, error);
      if (data != 0) mar_log::error($sformatf("tile %0d ERR_STATUS 0x%08h after a mesh reset, expected 0", tile, data));
      if (env.resets.irq[tile] !== 1'b0) mar_log::error($sformatf("tile %0d irq high after a mesh reset", tile));
    end
    env.wait_idle(idle_limit, idle);

    // Reset both domains together in mid traffic, released in three orders
    for (int order = 0; order < 3; order++) begin
      for (int tile = 0; tile < nodes; tile++) begin
        env.write_register(tile, `MAR_REG_THRESH, 32'd9);
        env.write_register(tile, `MAR_REG_QOS_CTRL, 32'd3);
      end
      random_traffic(`MAR_MODE_DP, 8, 10);
      env.mesh_cycles(300);
      add_traffic_until_open(-1);
      require_open(open_anywhere(), $sformatf("the reset of both domains, %s,", reset_orders[order]));
      for (int tile = 0; tile < nodes; tile++) env.assert_tile_reset(tile);
      env.resets.mesh_rst_n <= 1'b0;
      mar_probe::forget_all();
      env.mesh_cycles(40);
      case (order)
        0: begin
          for (int tile = 0; tile < nodes; tile++) env.model.reset_registers(tile);
          env.resets.mesh_rst_n <= 1'b1;
          release_all_tiles("a reset of both domains");
          offer_after_reset(order);
          check_first_cycle_offers(order);
        end
        1: begin
          for (int tile = 0; tile < nodes; tile++) env.model.reset_registers(tile);
          env.resets.mesh_rst_n <= 1'b1;
          env.mesh_cycles(10);
          for (int tile = 0; tile < nodes; tile++) begin
            env.apbs[tile].read(`MAR_REG_STATUS, data, error);
            if (!data[2])
              mar_log::error($sformatf("tile %0d STATUS 0x%08h with the tile still in reset, expected ISOLATED 1", tile, data));
          end
          env.mesh_cycles(60);
          release_all_tiles("a reset of both domains");
          offer_after_reset(order);
          check_first_cycle_offers(order);
        end
        default: begin
          release_all_tiles("a reset of both domains");
          offer_after_reset(order);
          handshakes = 0;
          foreach (env.managers[tile]) handshakes += env.managers[tile].aw_handshakes + env.managers[tile].ar_handshakes;
          check_first_cycle_offers(order);
          env.mesh_cycles(80);
          foreach (env.managers[tile]) handshakes -= env.managers[tile].aw_handshakes + env.managers[tile].ar_handshakes;
          if (handshakes != 0)
            mar_log::error($sformatf("%0d AW or AR taken on s_axi while the mesh was still in reset", -handshakes));
          for (int tile = 0; tile < nodes; tile++) env.model.reset_registers(tile);
          env.resets.mesh_rst_n <= 1'b1;
        end
      endcase

      // Every access after the reset must complete, and every tile must leave isolation
      env.wait_idle(idle_limit, idle);
      for (int tile = 0; tile < nodes; tile++) env.wait_isolation_end(tile);
      read_all_registers(0);
      read_all_registers(target);
      env.progress($sformatf("%s: every access answered, every tile out of isolation", reset_orders[order]));
    end
  endtask

  // One address sample of a decode table: the requester, the address and the tile expected, or -1
  typedef struct {
    int requester;
    bit [39:0] addr;
    int expected;
  } decode_sample_t;

  decode_sample_t decode_samples[$];

  function void add_sample(int requester, bit [39:0] addr, int expected);
    decode_sample_t sample;
    sample.requester = requester;
    sample.addr = addr;
    sample.expected = expected;
    decode_samples.push_back(sample);
  endfunction

  // Write and read back each sample, and compare the model's decode with the table
  task run_decode_samples();
    mar_axi_txn writes[$];
    mar_axi_txn reads[$];
    bit idle;
    int decode_errors = 0;
    foreach (decode_samples[index]) begin
      decode_sample_t sample = decode_samples[index];
      mar_axi_txn write_txn = make(1, 8'(8'h10 + index % 8), sample.addr, 1, 4);
      mar_axi_txn read_txn = make(0, 8'(8'h10 + index % 8), sample.addr, 1, 4);
      env.managers[sample.requester].submit(write_txn);
      env.managers[sample.requester].submit(read_txn);
      writes.push_back(write_txn);
      reads.push_back(read_txn);
    end
    env.wait_idle(idle_limit, idle);
    foreach (decode_samples[index]) begin
      decode_sample_t sample = decode_samples[index];
      bit [1:0] expected_resp = sample.expected < 0 ? `MAR_RESP_DECERR : `MAR_RESP_OKAY;
      if (sample.expected < 0) decode_errors++;
      if (writes[index].dest != sample.expected || reads[index].dest != sample.expected)
        mar_log::error($sformatf("tile %0d address 0x%010h: the model decodes tile %0d, the table gives %0d",
                                 sample.requester, sample.addr, writes[index].dest, sample.expected));
      if (writes[index].bresp != expected_resp || reads[index].rresp.size() == 0 || reads[index].rresp[0] != expected_resp)
        mar_log::error($sformatf("tile %0d address 0x%010h: BRESP %0d and RRESP %p, expected %0d for tile %0d",
                                 sample.requester, sample.addr, writes[index].bresp, reads[index].rresp, expected_resp,
                                 sample.expected));
    end
    env.progress($sformatf("%0d addresses written and read back, %0d of them decode errors", decode_samples.size(),
                           decode_errors));
  endtask

  // Program a different address map on every tile, then change one while reads are outstanding
  task address_map_windows();
    int slow = env.node(env.mesh_x - 1, env.mesh_y - 1);
    int bursts_before;
    mar_axi_txn old_reads[$];
    mar_axi_txn new_read;
    mar_axi_txn txn;
    time last_old;
    bit [31:0] status;
    bit error;
    int waited = 0;

    // The address table names the tiles of the 3x3 mesh
    if (nodes != 9) begin
      mar_log::error("address_map_windows needs the 3x3 mesh");
      return;
    end

    // Program the maps; every field takes effect once the tile is idle
    env.progress("program a different address map on every tile");
    env.write_register(0, `MAR_REG_TILE_BASE_LO, 32'h3450_0000);
    env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h12);
    env.write_register(0, `MAR_REG_TILE_SHIFT, 32'd12);
    env.write_register(1, `MAR_REG_ILV_BASE_LO, 32'h0000_C000);
    env.write_register(1, `MAR_REG_ILV_BASE_HI, 32'h05);
    env.write_register(1, `MAR_REG_ILV_SHIFT, 32'd14);
    env.write_register(1, `MAR_REG_ILV_TILES, 32'h0000_0007);
    env.write_register(2, `MAR_REG_ILV_BASE_LO, 32'h4010_0000);
    env.write_register(2, `MAR_REG_ILV_BASE_HI, 32'h0);
    env.write_register(2, `MAR_REG_ILV_SHIFT, 32'd20);
    env.write_register(2, `MAR_REG_ILV_TILES, 32'h4000_0803);
    env.write_register(3, `MAR_REG_CTRL, 32'h12);
    env.write_register(4, `MAR_REG_CTRL, 32'h22);
    env.write_register(4, `MAR_REG_ILV_TILES, 32'h8806_0201);
    env.write_register(6, `MAR_REG_TILE_BASE_HI, 32'h7F);
    env.write_register(6, `MAR_REG_TILE_SHIFT, 32'd16);
    env.write_register(7, `MAR_REG_ILV_SHIFT, 32'd39);
    env.write_register(7, `MAR_REG_ILV_TILES, 32'h8208_0400);
    env.write_register(8, `MAR_REG_TILE_SHIFT, 32'd33);
    for (int tile = 0; tile < nodes; tile++) env.wait_change_applied(tile);

    // Tile 0: 4 KB tile apertures above 0x12_3450_0000
    add_sample(0, 40'h12_3450_0000, 0);
    add_sample(0, 40'h12_3450_7A40, 7);
    add_sample(0, 40'h12_3450_8FE0, 8);
    add_sample(0, 40'h12_3450_9000, -1);
    add_sample(0, 40'h12_3453_F000, -1);
    add_sample(0, 40'h12_3454_2000, -1);
    add_sample(0, 40'h00_2000_0000, -1);

    // Tile 1: a 16 KB window at 0x05_0000_C000 on one tile, the tile window as at reset
    add_sample(1, 40'h05_0000_C000, 7);
    add_sample(1, 40'h05_0000_F7C0, 7);
    add_sample(1, 40'h05_0001_0000, -1);
    add_sample(1, 40'h05_0000_8000, -1);
    add_sample(1, 40'h00_3000_0100, 3);

    // Tile 2: a 1 MB window at 0x4010_0000 over two tiles by bit 12, ahead of the tile window
    add_sample(2, 40'h00_4010_0000, 3);
    add_sample(2, 40'h00_4010_1000, 8);
    add_sample(2, 40'h00_4010_2080, 3);
    add_sample(2, 40'h00_401F_F000, 8);
    add_sample(2, 40'h00_4020_0000, 4);

    // Tile 3: interleaved window disabled
    add_sample(3, 40'h80_0000_0000, -1);
    add_sample(3, 40'h80_0000_1000, -1);
    add_sample(3, 40'h00_5000_0200, 5);

    // Tile 4: tile window disabled, four granules over tiles 1, 2, 6 and 8
    add_sample(4, 40'h00_1000_0000, -1);
    add_sample(4, 40'h80_0000_0000, 1);
    add_sample(4, 40'h80_0000_1000, 2);
    add_sample(4, 40'h80_0000_2000, 6);
    add_sample(4, 40'h80_1234_7000, 8);

    // Tile 5: the reset map, with window indexes of N and above
    add_sample(5, 40'h00_8000_0300, 8);
    add_sample(5, 40'(nodes) << 28, -1);
    add_sample(5, 40'h03_F000_0000, -1);
    add_sample(5, 40'h02_4000_0000, -1);

    // Tile 6: 64 KB apertures above 0x7F_0000_0000
    add_sample(6, 40'h7F_0000_5000, 0);
    add_sample(6, 40'h7F_0008_0400, 8);
    add_sample(6, 40'h7F_0009_0000, -1);
    add_sample(6, 40'h7F_0040_0000, -1);

    // Tile 7: the upper half of the address space interleaved over tiles 0, 4, 8 and 2
    add_sample(7, 40'hC0_0000_0000, 0);
    add_sample(7, 40'h80_0000_1000, 4);
    add_sample(7, 40'hA5_5555_2000, 8);
    add_sample(7, 40'hFF_FFFF_F000, 2);
    add_sample(7, 40'h00_1000_0000, 1);

    // Tile 8: 8 GB apertures, the largest TILE_SHIFT
    add_sample(8, 40'h02_0000_0000, 1);
    add_sample(8, 40'h10_0000_0040, 8);
    add_sample(8, 40'h12_0000_0000, -1);
    add_sample(8, 40'h00_0000_0080, 0);
    run_decode_samples();

    // Hold four reads of tile 0 at a slow memory, then restore the reset map with them outstanding
    env.progress($sformatf("tile 0 reads a slow tile %0d, then restores the reset map with the reads outstanding", slow));
    env.memories[slow].latency = 1500;
    bursts_before = env.memories[slow].read_bursts;
    for (int index = 0; index < 4; index++) begin
      txn = make(0, 8'h2C, 40'h12_3450_0000 + 40'(slow) * 40'h1000 + 40'(index) * 40'h100, 15, 4);
      env.managers[0].submit(txn);
      old_reads.push_back(txn);
    end
    while (env.memories[slow].read_bursts - bursts_before < 4 && waited < 2000) begin
      env.mesh_cycles(10);
      waited += 10;
    end
    if (env.memories[slow].read_bursts - bursts_before < 4) mar_log::error("the reads did not reach the slow memory, so the case was not reached");
    env.write_register(0, `MAR_REG_TILE_SHIFT, 32'd28);
    env.write_register(0, `MAR_REG_TILE_BASE_LO, 32'h0);
    env.write_register(0, `MAR_REG_TILE_BASE_HI, 32'h0);
    env.apbs[0].read(`MAR_REG_STATUS, status, error);
    if (!status[0] || status[1])
      mar_log::error($sformatf("STATUS 0x%08h with reads outstanding and a map change written, expected CHANGE_PENDING 1 and IDLE 0",
                               status));

    // A read offered now is decoded with the new map, once the outstanding reads have left
    env.model.apply_pending(0);
    new_read = make(0, 8'h2D, mar_ref_model::tile_address(2, 40'h7_4000), 3, 4);
    transfer(0, new_read);
    foreach (old_reads[index]) wait_done(old_reads[index]);
    last_old = 0;
    foreach (old_reads[index]) if (old_reads[index].done_time > last_old) last_old = old_reads[index].done_time;
    if (new_read.dest != 2 || new_read.rresp.size() == 0 || new_read.rresp[0] != `MAR_RESP_OKAY)
      mar_log::error($sformatf("%s offered while the change was pending: RRESP %p, expected OKAY from tile 2 under the new map",
                               new_read.describe(), new_read.rresp));
    if (new_read.done_time <= last_old)
      mar_log::error($sformatf("%s completed at %0t, before the last outstanding read at %0t, so it was taken while the change was pending",
                               new_read.describe(), new_read.done_time, last_old));
    env.wait_change_applied(0);
    env.memories[slow].latency = 40;
  endtask

  // Add an error range of a tile memory
  function void add_error_range(int tile, bit [39:0] lowest, bit [39:0] highest);
    mar_range_t range;
    range.lowest = lowest;
    range.highest = highest;
    env.model.error_ranges[tile].push_back(range);
  endfunction

  // Check the codes of a read beat by beat against a list of expected codes
  function void check_read_codes(mar_axi_txn txn, bit [1:0] expected[$]);
    if (txn.rresp.size() != expected.size()) begin
      mar_log::error($sformatf("%s: %0d R beats, expected %0d", txn.describe(), txn.rresp.size(), expected.size()));
      return;
    end
    foreach (expected[beat])
      if (txn.rresp[beat] != expected[beat]) begin
        mar_log::error($sformatf("%s: beat %0d RRESP %0d, expected %0d", txn.describe(), beat, txn.rresp[beat],
                                 expected[beat]));
        return;
      end
  endfunction

  // Read packets in which the memory fails some beats and not others
  task error_beat_in_packet();
    int target = nodes - 1;
    int second = nodes / 2;
    bit [39:0] base = mar_ref_model::tile_address(target, 40'h5_0000);
    bit [1:0] codes[$];
    mar_axi_txn whole_read;
    mar_axi_txn txn;
    mar_axi_txn shapes[$];
    bit idle;

    // Fail one 16-byte beat mid-window, the first 4 bytes of a window and its last 4 bytes
    env.model.precise_errors[target] = 1;
    add_error_range(target, base + 40'h1C0, base + 40'h1CF);
    add_error_range(target, base + 40'h300, base + 40'h303);
    add_error_range(target, base + 40'h5FC, base + 40'h5FF);

    env.progress("write 1.5 KB over the three error ranges, then read it back in one burst");
    txn = make(1, 8'h21, base, 95, 4);
    transfer(0, txn);
    if (txn.bresp != `MAR_RESP_SLVERR)
      mar_log::error($sformatf("%s over three failing beats: BRESP %0d, expected SLVERR", txn.describe(), txn.bresp));
    whole_read = make(0, 8'h21, base, 63, 4);
    transfer(0, whole_read);

    // Windows 0 and 2 return data, windows 1 and 3 fail whole
    for (int beat = 0; beat < 64; beat++)
      codes.push_back(beat / 16 == 1 || beat / 16 == 3 ? `MAR_RESP_SLVERR : `MAR_RESP_OKAY);
    check_read_codes(whole_read, codes);

    // Bursts whose failing beat sits at the start, middle or end of a packet, or in one piece of a WRAP
    shapes.push_back(make(0, 8'h22, base + 40'h100, 15, 4));
    shapes.push_back(make(0, 8'h23, base + 40'h500, 15, 4));
    shapes.push_back(make(0, 8'h24, base + 40'h300, 15, 4));
    shapes.push_back(make(0, 8'h25, base + 40'h1B0, 31, 2));
    shapes.push_back(make(0, 8'h26, base + 40'h2F5, 3, 4));
    shapes.push_back(make(0, 8'h27, base + 40'h180, 15, 4, `MAR_BURST_WRAP));
    shapes.push_back(make(0, 8'h28, base + 40'h1D0, 15, 4, `MAR_BURST_WRAP));
    shapes.push_back(make(0, 8'h29, base + 40'h5F0, 7, 1));
    shapes.push_back(make(0, 8'h2A, base + 40'h1C8, 0, 3));
    shapes.push_back(make(0, 8'h2B, base + 40'h1BF, 0, 0));
    shapes.push_back(make(0, 8'h2C, base + 40'h1C4, 15, 2, `MAR_BURST_FIXED));
    shapes.push_back(make(0, 8'h2D, base + 40'h0F0, 47, 4));
    env.progress("read each shape alone from tile 0");
    foreach (shapes[index]) transfer(0, make(0, shapes[index].id, shapes[index].addr, shapes[index].len,
                                              shapes[index].size, shapes[index].burst));

    // Repeat them from two tiles at once with RREADY at 50%, so that packets of several IDs interleave
    env.progress($sformatf("read every shape from tiles 0 and %0d together, RREADY at 50%%", second));
    env.managers[0].rready_percent = 50;
    env.managers[second].rready_percent = 50;
    for (int round = 0; round < 3; round++)
      foreach (shapes[index]) begin
        env.managers[0].submit(make(0, shapes[index].id, shapes[index].addr, shapes[index].len, shapes[index].size,
                                    shapes[index].burst));
        env.managers[second].submit(make(0, 8'(shapes[index].id + round), shapes[index].addr, shapes[index].len,
                                         shapes[index].size, shapes[index].burst));
      end
    env.wait_idle(idle_limit, idle);
    env.managers[0].rready_percent = 100;
    env.managers[second].rready_percent = 100;

    // The case is reached only if the memory answered pieces with both codes
    env.progress($sformatf("%0d read pieces at the memory mixed OKAY and SLVERR beats",
                           env.memories[target].mixed_read_pieces));
    if (env.memories[target].mixed_read_pieces < 20)
      mar_log::error($sformatf("only %0d read pieces mixed OKAY and SLVERR beats, so the case was not reached",
                               env.memories[target].mixed_read_pieces));
  endtask

  // Run one exclusive access and compare its response
  task exclusive_access(int tile, bit write, bit [7:0] id, bit [39:0] addr, int len, bit [1:0] expected,
                        string step);
    mar_axi_txn txn = make(write, id, addr, len, 4);
    txn.lock = 1;
    txn.exclusive_fails = write && expected == `MAR_RESP_OKAY;
    transfer(tile, txn);
    if (write && txn.bresp != expected)
      mar_log::error($sformatf("%s: exclusive write of tile %0d BRESP %0d, expected %0d", step, tile, txn.bresp,
                               expected));
    if (!write) foreach (txn.rresp[beat])
      if (txn.rresp[beat] != expected) begin
        mar_log::error($sformatf("%s: exclusive read of tile %0d beat %0d RRESP %0d, expected %0d", step, tile, beat,
                                 txn.rresp[beat], expected));
        break;
      end
  endtask

  // Exclusive writes that lose their reservation, next to ones that keep it
  task exclusive_lost();
    int target = nodes - 1;
    int first = 0;
    int second = nodes / 2;
    bit [39:0] addr = mar_ref_model::tile_address(target, 40'h6_0040);
    bit [39:0] other = addr + 40'h40;
    mar_axi_txn check;

    for (int round = 0; round < 3; round++) begin
      env.progress($sformatf("round %0d: an exclusive pair keeps its reservation", round));
      exclusive_access(first, 0, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "pair alone");
      exclusive_access(first, 1, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "pair alone");

      env.progress($sformatf("round %0d: a plain write of another tile takes the reservation", round));
      exclusive_access(first, 0, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "plain write between");
      transfer(second, make(1, 8'h12, addr, 1, 4));
      exclusive_access(first, 1, 8'h12, addr, 1, `MAR_RESP_OKAY, "plain write between");
      check = make(0, 8'h13, addr, 1, 4);
      transfer(first, check);

      env.progress($sformatf("round %0d: two tiles with one AXI ID reserve one address", round));
      exclusive_access(first, 0, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "two tiles, one address");
      exclusive_access(second, 0, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "two tiles, one address");
      exclusive_access(first, 1, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "two tiles, one address");
      exclusive_access(second, 1, 8'h12, addr, 1, `MAR_RESP_OKAY, "two tiles, one address");

      env.progress($sformatf("round %0d: two tiles with one AXI ID reserve two addresses", round));
      exclusive_access(first, 0, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "two tiles, two addresses");
      exclusive_access(second, 0, 8'h12, other, 1, `MAR_RESP_EXOKAY, "two tiles, two addresses");
      exclusive_access(first, 1, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "two tiles, two addresses");
      exclusive_access(second, 1, 8'h12, other, 1, `MAR_RESP_EXOKAY, "two tiles, two addresses");

      env.progress($sformatf("round %0d: one tile, two IDs on one address", round));
      exclusive_access(first, 0, 8'h12, addr, 1, `MAR_RESP_EXOKAY, "two IDs");
      exclusive_access(first, 0, 8'h14, addr, 1, `MAR_RESP_EXOKAY, "two IDs");
      exclusive_access(first, 1, 8'h14, addr, 1, `MAR_RESP_EXOKAY, "two IDs");
      exclusive_access(first, 1, 8'h12, addr, 1, `MAR_RESP_OKAY, "two IDs");

      env.progress($sformatf("round %0d: an exclusive write with no reservation or another length", round));
      exclusive_access(first, 1, 8'h15, addr, 1, `MAR_RESP_OKAY, "no reservation");
      exclusive_access(first, 0, 8'h15, addr, 1, `MAR_RESP_EXOKAY, "other length");
      exclusive_access(first, 1, 8'h15, addr, 0, `MAR_RESP_OKAY, "other length");
      check = make(0, 8'h13, addr, 1, 4);
      transfer(second, check);
    end
  endtask

  // Follow R per tile, so that a beat of another ID inside an open packet is found
  mar_axi_txn boundary_reads[int][$];
  int boundary_beat[int];
  bit boundary_watch = 0;
  longint boundary_switches[string];

  function string boundary_kind(mar_axi_txn txn);
    if (txn.burst == `MAR_BURST_FIXED) return "fixed";
    if (txn.burst == `MAR_BURST_WRAP) return "wrap";
    return txn.size < 4 ? "narrow" : "window";
  endfunction

  task watch_read_boundaries(int tile);
    virtual mar_axi_if #(.ID_W(8)) port = env.managers[tile].vif;
    mar_axi_txn txn;
    mar_axi_txn previous;
    int key;
    int beat;
    bit packet_open = 0;
    bit burst_open = 0;
    bit [7:0] previous_id;
    while (boundary_watch) begin
      @(posedge port.clk);
      if (!(port.rvalid && port.rready)) continue;
      key = tile * 256 + int'(port.rid);
      if (!boundary_reads.exists(key) || boundary_reads[key].size() == 0) begin
        mar_log::error($sformatf("tile %0d: R beat of ID 0x%0h with no read of this test outstanding", tile, port.rid));
        continue;
      end
      txn = boundary_reads[key][0];
      beat = boundary_beat[key];

      // Check the beat against the packet left open by the previous one
      if (port.rid != previous_id && packet_open)
        mar_log::error($sformatf("tile %0d: beat %0d of ID 0x%0h (%s) arrived inside packet %0d of ID 0x%0h (%s)",
                                 tile, beat, port.rid, txn.describe(), previous.packet_of(boundary_beat[tile * 256 + int'(previous_id)] - 1),
                                 previous_id, previous.describe()));
      else if (port.rid != previous_id && burst_open)
        boundary_switches[boundary_kind(previous)]++;

      // Advance the beat count of the ID
      beat++;
      burst_open = beat < txn.beats();
      packet_open = burst_open && txn.packet_of(beat) == txn.packet_of(beat - 1);
      if (burst_open) begin
        boundary_beat[key] = beat;
      end else begin
        void'(boundary_reads[key].pop_front());
        boundary_beat[key] = 0;
      end
      previous = txn;
      previous_id = port.rid;
    end
  endtask

  // Read multi-packet bursts of many IDs at once, and check that R switches ID only between packets
  task read_interleave_boundaries();
    mar_axi_txn reads[$];
    mar_axi_txn txn;
    string kinds[4] = '{"window", "narrow", "wrap", "fixed"};
    longint total = 0;
    add_backpressure(40);
    foreach (kinds[index]) boundary_switches[kinds[index]] = 0;

    env.progress("every tile reads split bursts of eight IDs from two other tiles, RREADY 60%");
    for (int tile = 0; tile < nodes; tile++) begin
      int targets[2] = '{(tile + 1) % nodes, (tile + nodes / 2) % nodes};
      for (int index = 0; index < 48; index++) begin
        bit [7:0] id = 8'(8'h40 + index % 8);
        int dest = targets[index % 8 < 4 ? 0 : 1];
        bit [39:0] offset = 40'h9_0000 + 40'(index * 40'h1000);
        case ($urandom_range(9))
          0, 1, 2: txn = make(0, id, mar_ref_model::tile_address(dest, offset + 40'($urandom_range(255) & ~16'hF)),
                               15 + $urandom_range(40), 4);
          3, 4: txn = make(0, id, mar_ref_model::tile_address(dest, offset + 40'($urandom_range(255))),
                           63 + $urandom_range(64), 2);
          5, 6: txn = make(0, id, mar_ref_model::tile_address(dest, offset + 40'(16 * (1 + $urandom_range(14)))),
                           15, 4, `MAR_BURST_WRAP);
          7, 8: txn = make(0, id, mar_ref_model::tile_address(dest, offset + 40'($urandom_range(255) & ~16'hF)),
                           8 + $urandom_range(7), 4, `MAR_BURST_FIXED);
          default: txn = make(0, id, 40'h10_0000_0000 | offset, 31, 4);
        endcase
        boundary_reads[tile * 256 + int'(id)].push_back(txn);
        boundary_beat[tile * 256 + int'(id)] = 0;
        env.managers[tile].submit(txn);
        reads.push_back(txn);
      end
    end

    // Watch every port until the last read returns
    boundary_watch = 1;
    for (int tile = 0; tile < nodes; tile++) begin
      automatic int index = tile;
      fork
        watch_read_boundaries(index);
      join_none
    end
    foreach (reads[index]) wait_done(reads[index], 200000);
    boundary_watch = 0;
    env.mesh_cycles(10);

    foreach (kinds[index]) begin
      env.progress($sformatf("%0d switches of R to another ID after a %s packet boundary in mid burst",
                             boundary_switches[kinds[index]], kinds[index]));
      total += boundary_switches[kinds[index]];
    end
    foreach (boundary_reads[key])
      if (boundary_reads[key].size() != 0)
        mar_log::error($sformatf("tile %0d ID 0x%0h: %0d reads not seen to finish on R", key / 256, key % 256,
                                 boundary_reads[key].size()));
    if (total < 200)
      mar_log::error($sformatf("R switched ID in mid burst only %0d times, so the case was not reached", total));
  endtask

  // Require a cover point hit since a count taken earlier
  function void require_hits(string point, longint earlier, string reason);
    if (mar_cover::count(point) - earlier == 0) mar_log::error($sformatf("%s was not hit, so %s", point, reason));
  endfunction

  // Read one-, two- and eight-flit responses and error responses from every other tile into one
  // tile at once, so that packets of every shape eject on both response VCs back to back
  task mixed_read_sizes();
    int reader = env.node(env.mesh_x / 2, env.mesh_y / 2);
    string shapes[] = '{"eject_read_error", "eject_read_one_flit", "eject_read_two_flits", "eject_read_eight_flits"};
    longint counts[string];
    longint next_before[2];
    longint gap_before[2];
    longint next;
    longint gap;
    mar_axi_txn reads[$];
    mar_axi_txn txn;
    foreach (shapes[index])
      for (int lane = 0; lane < `MAR_LANES; lane++) begin
        string point = $sformatf("%s_lane%0d", shapes[index], lane);
        counts[point] = mar_cover::count(point);
      end
    counts["route_headless_hops"] = mar_cover::count("route_headless_hops");
    foreach (next_before[lane]) begin
      next_before[lane] = mar_probe::headless_second_next[lane];
      gap_before[lane] = mar_probe::headless_second_gap[lane];
    end
    env.managers[reader].max_reads = 32;

    // Let the memories fail the reads of one 256-byte window of every tile
    for (int tile = 0; tile < nodes; tile++) begin
      mar_range_t range;
      range.lowest = mar_ref_model::tile_address(tile, 40'hA_7000);
      range.highest = range.lowest + 40'hFF;
      env.model.error_ranges[tile].push_back(range);
    end

    for (int phase = 0; phase < 2; phase++) begin
      env.progress(phase == 0 ? "one read at a time of each shape from every tile" :
                   "reads of every shape from every tile at once, with other tiles writing to the reader");
      if (phase == 1) begin
        feeding = 1;
        for (int tile = 0; tile < nodes; tile++)
          if (tile != reader) start_feed(tile, 1, mar_ref_model::tile_address(reader, 40'hB_0000 + 40'(tile) * 40'h1000), 1, 2, 15, 2);
      end
      for (int round = 0; round < 8; round++) begin
        for (int tile = 0; tile < nodes; tile++) begin
          bit [39:0] base = mar_ref_model::tile_address(tile, 40'hA_0000 + 40'(round) * 40'h800);
          bit [7:0] id = 8'(16 * phase + (tile + round) % 16);
          case ((tile + round) % 5)
            0: txn = make(0, id, base + 40'h20, 0, 4);
            1: txn = make(0, id, base + 40'h40, 3, 4);
            2: txn = make(0, id, base, 15, 4);
            3: txn = make(0, id, mar_ref_model::tile_address(tile, 40'hA_7000 + 40'(round) * 40'h20), 3, 4);
            default: txn = make(0, id, 40'h10_0000_0000 | 40'(round * 256 + tile * 16), 15, 4);
          endcase
          env.managers[reader].submit(txn);
          reads.push_back(txn);
          if (phase == 0) wait_done(txn);
        end
      end
      foreach (reads[index]) wait_done(reads[index]);
      feeding = 0;
    end

    // Report the shapes and the spacing of the first two flits of headless packets
    foreach (shapes[index])
      for (int lane = 0; lane < `MAR_LANES; lane++) begin
        string point = $sformatf("%s_lane%0d", shapes[index], lane);
        env.progress($sformatf("%s: %0d", point, mar_cover::count(point) - counts[point]));
        require_hits(point, counts[point], "that shape did not eject on that VC");
      end
    for (int lane = 0; lane < `MAR_LANES; lane++) begin
      next = mar_probe::headless_second_next[lane] - next_before[lane];
      gap = mar_probe::headless_second_gap[lane] - gap_before[lane];
      env.progress($sformatf("response VC %0d: second flit of a headless packet in the next cycle %0d times, after a gap %0d times",
                             lane, next, gap));
    end
    next = mar_probe::headless_second_next[0] + mar_probe::headless_second_next[1] - next_before[0] - next_before[1];
    gap = mar_probe::headless_second_gap[0] + mar_probe::headless_second_gap[1] - gap_before[0] - gap_before[1];
    if (next == 0) mar_log::error("no headless packet had its second flit ejected in the cycle after its first");
    if (gap == 0) mar_log::error("no headless packet had a gap between its first two ejected flits");
    require_hits("route_headless_hops", counts["route_headless_hops"], "the route checker saw no headless head");
  endtask

  // Read one 256-byte block from every tile into every tile, and count the router hops the route
  // checker judged for heads without a header: each such packet leaves h + 1 routers
  task headless_route_every_hop();
    longint counted = mar_cover::count("route_headless_hops");
    longint expected = 0;
    longint seen;
    mar_axi_txn reads[$];
    mar_axi_txn txn;
    for (int reader = 0; reader < nodes; reader++) begin
      for (int target = 0; target < nodes; target++) begin
        int hops = (reader % env.mesh_x > target % env.mesh_x ? reader % env.mesh_x - target % env.mesh_x :
                    target % env.mesh_x - reader % env.mesh_x) +
                   (reader / env.mesh_x > target / env.mesh_x ? reader / env.mesh_x - target / env.mesh_x :
                    target / env.mesh_x - reader / env.mesh_x);
        txn = make(0, 8'(target), mar_ref_model::tile_address(target, 40'hC_0000 + 40'(reader) * 40'h100), 15, 4);
        env.managers[reader].submit(txn);
        reads.push_back(txn);
        expected += hops + 1;
      end
    end
    foreach (reads[index]) wait_done(reads[index]);
    env.mesh_cycles(50);
    seen = mar_cover::count("route_headless_hops") - counted;
    env.progress($sformatf("%0d 256-byte reads: the route checker judged %0d router hops of their headless responses, %0d expected",
                           reads.size(), seen, expected));
    if (seen != expected)
      mar_log::error($sformatf("the route checker judged %0d hops of headless heads, %0d expected", seen, expected));
  endtask

  // Reset the reader's tile, and then the mesh, while a headless response to it is half ejected
  task reset_headless_half_ejected();
    int reader = env.node(env.mesh_x / 2, env.mesh_y / 2);
    int far = nodes - 1 == reader ? 0 : nodes - 1;
    longint tile_before = mar_cover::count("cc_tile_reset_headless_half_ejected");
    longint mesh_before = mar_cover::count("cc_mesh_reset_headless_half_ejected");
    int attempts;
    mar_axi_txn txn;

    // Load the reader's ejection link with 256-byte reads from every tile and writes to it
    for (int round = 0; round < 2; round++) begin
      string kind = round == 0 ? "tile" : "mesh";
      string point = round == 0 ? "cc_tile_reset_headless_half_ejected" : "cc_mesh_reset_headless_half_ejected";
      longint hits_before = mar_cover::count(point);
      for (attempts = 0; attempts < 16 && mar_cover::count(point) == hits_before; attempts++) begin
        longint arrivals;
        env.progress($sformatf("%s reset, attempt %0d: load the ejection link of tile %0d", kind, attempts, reader));
        env.managers[reader].max_reads = 32;
        feeding = 1;
        for (int tile = 0; tile < nodes; tile++) begin
          if (tile == reader) continue;
          start_feed(reader, 0, mar_ref_model::tile_address(tile, 40'hD_0000 + 40'(attempts) * 40'h4000), 1 + tile % 8, 1, 15, 3);
          start_feed(tile, 1, mar_ref_model::tile_address(reader, 40'hD_8000 + 40'(tile) * 40'h800), 1, 2, 15, 2);
        end
        env.mesh_cycles(300 + 37 * attempts);

        // Assert a tile reset in the cycle after a headless first flit ejects at the reader. The
        // mesh reset passes a synchronizer first, so it is asserted up to three cycles after a
        // headless head enters the reader's router, the lead changing with each attempt.
        if (round == 0) begin
          while (mar_probe::half_ejected[reader] == 0) @(negedge env.resets.mesh_clk);
        end else begin
          arrivals = mar_probe::headless_arrivals[reader];
          while (mar_probe::headless_arrivals[reader] == arrivals) @(negedge env.resets.mesh_clk);
          repeat (attempts % 4) @(negedge env.resets.mesh_clk);
        end
        if (round == 0) begin
          mar_probe::tile_reset_cycle[reader] = mar_probe::mesh_cycle;
          feeding = 0;
          env.assert_tile_reset(reader);
          env.mesh_cycles(30);
          env.release_tile_reset(reader, "30-cycle");
          env.wait_isolation_end(reader);
        end else begin
          feeding = 0;
          foreach (env.managers[tile]) env.managers[tile].cancel_unissued();
          env.reset_mesh(40);
          env.mesh_cycles(100);
        end
        foreach (env.managers[tile]) wait_manager_idle(tile);
      end
      env.progress($sformatf("%s reset: %0d attempts, half-ejected headless response caught %0d times", kind, attempts,
                             mar_cover::count(point) - hits_before));

      // Access at once after the reset, and read back what was written
      txn = make(1, 8'h2, mar_ref_model::tile_address(far, 40'hE_0000 + 40'(round) * 40'h100), 15, 4);
      transfer(reader, txn);
      transfer(reader, make(0, 8'h2, txn.addr, 15, 4));
      transfer(far, make(0, 8'h3, mar_ref_model::tile_address(reader, 40'hD_8000 + 40'(far) * 40'h800), 15, 4));
    end
    require_hits("cc_tile_reset_headless_half_ejected", tile_before, "no tile reset met a half-ejected headless response");
    require_hits("cc_mesh_reset_headless_half_ejected", mesh_before, "no mesh reset reached a router holding half a headless response on its ejection link");
  endtask

  // Wait until a manager has nothing queued or outstanding
  task wait_manager_idle(int tile, int limit = 50000);
    int waited = 0;
    while (!env.managers[tile].idle() && waited < limit) begin
      env.mesh_cycles(8);
      waited += 8;
    end
    if (!env.managers[tile].idle()) mar_log::error($sformatf("tile %0d: master not idle after %0d cycles", tile, limit));
  endtask

  // Fill the target's write store while 9-flit write packets eject, the memory holding WREADY low
  task target_store_full_ejection();
    int target = env.node(env.mesh_x / 2, env.mesh_y / 2);
    mar_axi_memory memory = env.memories[target];
    longint tails_before = mar_probe::out_tails[target][`MAR_PORT_LOCAL][0];
    int done_before = memory.w_bursts_done;
    longint held;
    longint held_most = 0;
    longint flits_last;
    longint moved_full = 0;
    longint full_cycles = 0;
    longint hits_before = mar_cover::count("cc_target_store_full_ejection");

    // Take the write store size from the specification's limits table
    int store_packets = 16;

    env.progress($sformatf("tile %0d holds WREADY low while every other tile writes 256-byte blocks to it", target));
    memory.wready_percent = 0;
    feeding = 1;
    for (int tile = 0; tile < nodes; tile++)
      if (tile != target) start_feed(tile, 1, mar_ref_model::tile_address(target, 40'hF_0000 + 40'(tile) * 40'h1000), 1, 4, 15, 4);

    // Count write packets taken off the ejection link and not yet written, and the flits still
    // ejected while they fill the store
    flits_last = mar_probe::out_flits[target][`MAR_PORT_LOCAL][0];
    repeat (2000) begin
      env.mesh_cycles(1);
      held = mar_probe::out_tails[target][`MAR_PORT_LOCAL][0] - tails_before - (memory.w_bursts_done - done_before);
      if (held > held_most) held_most = held;
      if (held >= store_packets) begin
        full_cycles++;
        moved_full += mar_probe::out_flits[target][`MAR_PORT_LOCAL][0] - flits_last;
      end
      flits_last = mar_probe::out_flits[target][`MAR_PORT_LOCAL][0];
    end
    mar_cover::hit("cc_target_store_full_ejection", moved_full);
    env.progress($sformatf("at most %0d write packets held at the target, %0d cycles with %0d or more, %0d request flits ejected in them",
                           held_most, full_cycles, store_packets, moved_full));
    if (held_most < store_packets) mar_log::error($sformatf("the target held at most %0d write packets, so its store never filled", held_most));
    require_hits("cc_target_store_full_ejection", hits_before, "no flit ejected while the write store was full");

    env.progress("release WREADY and drain");
    memory.wready_percent = 100;
    feeding = 0;
  endtask

  // Open 32 groups in each direction at one tile, then offer a 33rd ID and a second request of one
  // open ID. Neither may inject before the first response of the 32 groups lands.
  task remap_full_table();
    int requester = 0;
    int read_target = env.node(env.mesh_x - 1, 0);
    int write_target = env.node(0, env.mesh_y - 1);
    int groups = `MAR_REMAP_ENTRIES;
    mar_axi_txn txns[$];
    mar_axi_txn extra[$];

    // Slow both memories so the groups stay open, but not so far that requests queued at a
    // target stay in the network for 4,096 cycles
    env.managers[requester].max_reads = 64;
    env.managers[requester].max_writes = 64;
    env.memories[read_target].latency = 300;
    env.memories[write_target].latency = 300;
    mar_probe::group_events.delete();
    mar_probe::group_events_on = 1;

    env.progress($sformatf("tile %0d reads from tile %0d and writes to tile %0d on %0d IDs each, then offers ID %0d and ID 0 again",
                           requester, read_target, write_target, groups, groups));
    for (int id = 0; id < groups; id++) begin
      txns.push_back(make(0, 8'(id), mar_ref_model::tile_address(read_target, 40'h10_0000 + 40'(id) * 40'h100), 0, 4));
      txns.push_back(make(1, 8'(id), mar_ref_model::tile_address(write_target, 40'h10_0000 + 40'(id) * 40'h100), 0, 4));
    end
    for (int write = 0; write < 2; write++) begin
      int target = write ? write_target : read_target;
      extra.push_back(make(write, 8'(groups), mar_ref_model::tile_address(target, 40'h10_8000), 0, 4));
      extra.push_back(make(write, 8'h0, mar_ref_model::tile_address(target, 40'h10_0000), 0, 4));
    end
    foreach (txns[index]) env.managers[requester].submit(txns[index]);
    foreach (extra[index]) env.managers[requester].submit(extra[index]);
    foreach (txns[index]) wait_done(txns[index], 20000);
    foreach (extra[index]) wait_done(extra[index], 20000);
    mar_probe::group_events_on = 0;
    env.memories[read_target].latency = 40;
    env.memories[write_target].latency = 40;

    // Compare the first landing of the 32 groups with the injection of the held requests
    for (int write = 0; write < 2; write++) begin
      string kind = write ? "write" : "read";
      longint first_landing = -1;
      longint held_injected[2] = '{-1, -1};
      int opened = 0;
      for (int id = 0; id < groups; id++) begin
        bit [16:0] group = {1'(write), 8'(requester), 8'(id)};
        int requests = 0;
        foreach (mar_probe::group_events[group][index]) begin
          mar_group_event_t entry = mar_probe::group_events[group][index];
          if (!entry.response) begin
            requests++;
            if (requests == 1) opened++;
            else if (id == 0) held_injected[1] = entry.cycle;
          end else if (requests == 1 && (first_landing < 0 || entry.cycle < first_landing)) begin
            first_landing = entry.cycle;
          end
        end
      end
      foreach (mar_probe::group_events[{1'(write), 8'(requester), 8'(groups)}][index])
        if (!mar_probe::group_events[{1'(write), 8'(requester), 8'(groups)}][index].response && held_injected[0] < 0)
          held_injected[0] = mar_probe::group_events[{1'(write), 8'(requester), 8'(groups)}][index].cycle;
      env.progress($sformatf("%s: %0d groups opened, first response landed at cycle %0d, ID %0d injected at %0d, second request of ID 0 at %0d",
                             kind, opened, first_landing, groups, held_injected[0], held_injected[1]));
      if (opened != groups)
        mar_log::error($sformatf("%0d %s groups opened, expected %0d", opened, kind, groups));
      if (first_landing < 0 || held_injected[0] < 0 || held_injected[1] < 0)
        mar_log::error($sformatf("%s: a landing or a held request was not seen", kind));
      else if (held_injected[0] <= first_landing || held_injected[1] <= first_landing)
        mar_log::error($sformatf("%s: a request beyond the %0d open groups injected at cycle %0d or %0d, before the first response landed at %0d",
                                 kind, groups, held_injected[0], held_injected[1], first_landing));
    end
  endtask

  // Start groups toward one destination back to back, reads and writes, and check that each group
  // takes the other PATH from the group of its direction before it, while groups toward another
  // destination in between count apart
  task path_split();
    int requester = 0;
    int target = nodes - 1;
    int other = env.node(env.mesh_x - 1, 0);
    int pairs = 0;
    int split = 0;
    int checked = 0;
    int last_path[2] = '{-1, -1};
    mar_axi_txn first;
    mar_axi_txn second;
    mar_packet_t toward[$];
    for (int round = 0; round < 12; round++) begin
      bit first_write = round % 3 == 1;
      bit second_write = round % 3 != 0;
      mar_probe::clear_head_log();
      mar_probe::head_log_on = 1;
      first = make(first_write, 8'h20, mar_ref_model::tile_address(target, 40'h11_0000 + 40'(round) * 40'h100), 0, 4);
      second = make(second_write, 8'h21, mar_ref_model::tile_address(target, 40'h11_8000 + 40'(round) * 40'h100), 0, 4);
      env.managers[requester].submit(first);
      env.managers[requester].submit(second);
      if (round % 2 == 1) env.managers[requester].submit(make(0, 8'h22, mar_ref_model::tile_address(other, 40'h12_0000), 0, 4));
      wait_done(first);
      wait_done(second);
      env.mesh_cycles(100);
      mar_probe::head_log_on = 0;

      // Take the PATH of the two request heads toward the destination from their router fields
      toward.delete();
      foreach (mar_probe::injected_heads[requester][index])
        if (mar_probe::injected_heads[requester][index].dst_x == target % env.mesh_x &&
            mar_probe::injected_heads[requester][index].dst_y == target / env.mesh_x)
          toward.push_back(mar_probe::injected_heads[requester][index]);
      if (toward.size() != 2) begin
        mar_log::error($sformatf("round %0d: %0d request heads toward tile %0d, expected 2", round, toward.size(), target));
        continue;
      end
      pairs++;
      foreach (toward[index]) begin
        int write = toward[index].kind == `MAR_PKT_WR_REQ;
        if (last_path[write] >= 0) begin
          checked++;
          if (toward[index].path != last_path[write]) split++;
          else
            mar_log::error($sformatf("round %0d: %s group of ID 0x%0h took PATH %0d, as the %s group before it",
                                     round, write ? "write" : "read", toward[index].axi_id, toward[index].path,
                                     write ? "write" : "read"));
        end
        last_path[write] = toward[index].path;
      end
    end
    env.progress($sformatf("%0d of %0d groups took the other PATH from the group of their direction before them",
                           split, checked));
    if (pairs == 0) mar_log::error("no pair of groups was seen, so the case was not reached");
  endtask

  // Answer cycles of the target, counted from the B handshake on the mesh side of its m_axi
  // crossing and from the cycle a DECERR request head is on its ejection link. The DECERR figure
  // holds only while the head is taken from the ejection buffer in the cycle after it arrives.
  localparam int memory_b_answer_delay = 1;
  localparam int decerr_answer_delay = 2;

  // One write response of a target lane, with the cycle it was answered and the cycle it left
  typedef struct {
    longint answered;
    longint left;
    int lane;
    bit generated;
    int requester;
    int id;
    int round;
  } lane_answer_t;

  // Mix a DECERR answer into a target lane that holds memory Bs of other IDs, and check that the
  // lane keeps the order in which the answers were recorded
  task lane_order_decerr_and_memory_b();
    int target = env.node(1, 1);
    int rounds = 32;
    int own_ids = 7;
    int decerr_id = 8'h10;
    int offset;
    int arrival_delay = -1;
    int arrivals;
    int waited;
    int applied;
    longint arrived_cycle;
    longint release_cycle;
    bit arrived;
    mar_axi_txn writes[$];
    mar_axi_txn unmapped;
    env.managers[target].max_writes = 32;
    mar_probe::lane_events[target].delete();
    mar_probe::lane_log_on = 1;

    // Keep one request lane of the target's node full of write data on one ID. The own writes and
    // the unmapped write then take the other lane, so their responses share one response lane,
    // and the write requests take every other flit of the injection link from the responses. No
    // other tile sends to the target and the own writes are taken before the DECERR request
    // arrives, so its head is taken from the ejection buffer in the cycle after it arrives.
    env.progress($sformatf("tile %0d writes to tile %0d on one ID, and no other tile sends to it", target,
                           env.node(2, 2)));
    feeding = 1;
    start_feed(target, 1, mar_ref_model::tile_address(env.node(2, 2), 40'h7_0000), 8'h20, 1, 15);
    env.mesh_cycles(300);

    env.progress($sformatf("%0d rounds: %0d own writes with held Bs, released around the arrival of an unmapped write of ID 0x%0h",
                           rounds, own_ids, decerr_id));
    for (int round = 0; round < rounds; round++) begin
      // Hold the Bs of the own writes, one per ID, until all are applied and due. Seven writes
      // leave room for the DECERR even when every write takes the same lane.
      env.memories[target].hold_b = 1;
      applied = env.memories[target].write_bursts;
      writes.delete();
      for (int id = 1; id <= own_ids; id++) begin
        writes.push_back(make(1, 8'(id), mar_ref_model::tile_address(target, 40'h8_0000 + 40'(round * 8 + id) * 40'h40),
                              0, 4));
        env.managers[target].submit(writes[$]);
      end
      waited = 0;
      while (env.memories[target].write_bursts < applied + own_ids && waited < 5000) begin
        env.mesh_cycles(1);
        waited++;
      end
      if (waited >= 5000) mar_log::error($sformatf("round %0d: the memory applied %0d of %0d writes in 5000 cycles", round,
                                                   env.memories[target].write_bursts - applied, own_ids));
      env.mesh_cycles(env.memories[target].latency + 4);

      // Release the Bs from 20 to 5 cycles before the DECERR request arrives, because a released B
      // crosses into the mesh clock before the target takes it. The release is timed from the AW
      // handshake with the arrival delay of the round before, and the first round only measures it.
      offset = round % 16 - 20;
      if (arrival_delay < 0) offset = 0;
      arrivals = count_lane_events(target, MAR_LANE_DECODE_ERROR);
      unmapped = make(1, 8'(decerr_id), 40'h20_0000_0000 + 40'(round * 64), 0, 4);
      env.managers[target].submit(unmapped);
      arrived = 0;
      release_cycle = -1;
      waited = 0;
      while (env.memories[target].hold_b && waited < 5000) begin
        env.mesh_cycles(1);
        waited++;
        if (!arrived && count_lane_events(target, MAR_LANE_DECODE_ERROR) > arrivals) begin
          arrived = 1;
          arrived_cycle = mar_probe::mesh_cycle;
          if (offset >= 0) release_cycle = arrived_cycle + offset;
        end
        if (!arrived && offset < 0 && release_cycle < 0 && unmapped.issued)
          release_cycle = unmapped.issue_cycle + arrival_delay + offset;
        if (release_cycle >= 0 && mar_probe::mesh_cycle >= release_cycle) env.memories[target].hold_b = 0;
      end
      if (env.memories[target].hold_b) begin
        mar_log::error($sformatf("round %0d: the DECERR request did not reach the target in 5000 cycles", round));
        env.memories[target].hold_b = 0;
      end
      while (!arrived && waited < 5000) begin
        env.mesh_cycles(1);
        waited++;
        if (count_lane_events(target, MAR_LANE_DECODE_ERROR) > arrivals) begin
          arrived = 1;
          arrived_cycle = mar_probe::mesh_cycle;
        end
      end
      if (arrived && unmapped.issued) arrival_delay = int'(arrived_cycle - unmapped.issue_cycle);
      foreach (writes[index]) wait_done(writes[index]);
      wait_done(unmapped);
      if (unmapped.bresp != `MAR_RESP_DECERR)
        mar_log::error($sformatf("round %0d: the unmapped write returned %0d, expected DECERR", round, unmapped.bresp));
    end
    feeding = 0;
    drain();
    mar_probe::lane_log_on = 0;
    check_lane_order(target);
  endtask

  function int count_lane_events(int target, mar_lane_kind_e kind);
    int count = 0;
    foreach (mar_probe::lane_events[target][index])
      if (mar_probe::lane_events[target][index].kind == kind) count++;
    return count;
  endfunction

  // Pair the write responses a target sent with the answers behind them, and check each lane's order.
  // Every ID of the target has one write open at a time, so no answer waits behind an older write
  // of its ID.
  function void check_lane_order(int target);
    longint memory_bs[int][$];
    longint decerr_heads[int][$];
    lane_answer_t answers[$];
    lane_answer_t answer;
    int order_errors = 0;
    int reached = 0;
    int generated = 0;
    int per_lane[2] = '{0, 0};
    int most_together = 0;
    longint waited_most = 0;

    // Pair each write response with its answer, in order per requester and AXI ID
    foreach (mar_probe::lane_events[target][index]) begin
      mar_lane_event_t entry = mar_probe::lane_events[target][index];
      int key = entry.requester * 256 + entry.id;
      case (entry.kind)
        MAR_LANE_MEMORY_B: memory_bs[key].push_back(entry.cycle + memory_b_answer_delay);
        MAR_LANE_DECODE_ERROR: decerr_heads[key].push_back(entry.cycle + decerr_answer_delay);
        default: begin
          answer.left = entry.cycle;
          answer.lane = entry.lane;
          answer.requester = entry.requester;
          answer.id = entry.id;
          answer.generated = entry.resp == `MAR_RESP_DECERR;
          if (answer.generated) begin
            if (!decerr_heads.exists(key) || decerr_heads[key].size() == 0) begin
              mar_log::error($sformatf("tile %0d sent a DECERR to tile %0d ID 0x%0h with no decode-error write received",
                                       target, entry.requester, entry.id));
              continue;
            end
            answer.answered = decerr_heads[key].pop_front();
            answer.round = generated;
            generated++;
          end else begin
            if (!memory_bs.exists(key) || memory_bs[key].size() == 0) begin
              mar_log::error($sformatf("tile %0d sent a write response to tile %0d ID 0x%0h with no memory B taken",
                                       target, entry.requester, entry.id));
              continue;
            end
            answer.answered = memory_bs[key].pop_front();
            answer.round = -1;
          end
          if (answer.left - answer.answered > waited_most) waited_most = answer.left - answer.answered;
          per_lane[answer.lane]++;
          answers.push_back(answer);
        end
      endcase
    end
    foreach (memory_bs[key])
      if (memory_bs[key].size() != 0)
        mar_log::error($sformatf("tile %0d: %0d memory Bs of tile %0d ID 0x%0h never left as write responses", target,
                                 memory_bs[key].size(), key / 256, key % 256));
    foreach (decerr_heads[key])
      if (decerr_heads[key].size() != 0)
        mar_log::error($sformatf("tile %0d: %0d decode-error writes of tile %0d ID 0x%0h never answered", target,
                                 decerr_heads[key].size(), key / 256, key % 256));

    // Within a lane, answers leave in the cycle order of their answers, and a memory B before a
    // DECERR answered in the same cycle
    foreach (answers[first]) begin
      foreach (answers[second]) begin
        lane_answer_t earlier = answers[first];
        lane_answer_t later = answers[second];
        string earlier_kind = earlier.generated ? "DECERR" : "memory B";
        string later_kind = later.generated ? "DECERR" : "memory B";
        if (earlier.lane != later.lane || later.left <= earlier.left) continue;
        if (later.answered < earlier.answered ||
            (later.answered == earlier.answered && !later.generated && earlier.generated)) begin
          order_errors++;
          mar_log::error($sformatf("tile %0d lane %0d: the %s of ID 0x%0h answered in cycle %0d left in cycle %0d, before the %s of ID 0x%0h answered in cycle %0d, which left in cycle %0d",
                                   target, earlier.lane, earlier_kind, earlier.id, earlier.answered, earlier.left,
                                   later_kind, later.id, later.answered, later.left));
        end
      end
    end

    // Count the DECERRs that were queued in their lane with two or more memory Bs at one time
    foreach (answers[index]) begin
      lane_answer_t decerr = answers[index];
      int most = 0;
      int ahead = 0;
      int behind = 0;
      string order = "";
      if (!decerr.generated) continue;
      foreach (answers[moment]) begin
        longint time_point = answers[moment].answered;
        int together = 0;
        if (answers[moment].lane != decerr.lane || time_point < decerr.answered || time_point >= decerr.left) continue;
        foreach (answers[other])
          if (!answers[other].generated && answers[other].lane == decerr.lane &&
              answers[other].answered <= time_point && time_point < answers[other].left)
            together++;
        if (together > most) most = together;
      end
      if (most >= 2) reached++;
      if (most > most_together) most_together = most;

      // Show the lane's answers and departures around the DECERR, in cycles from its answer
      foreach (answers[other])
        if (!answers[other].generated && answers[other].lane == decerr.lane &&
            answers[other].left > decerr.answered - 100 && answers[other].answered < decerr.left + 100) begin
          order = {order, $sformatf(" %0d-%0d", answers[other].answered - decerr.answered,
                                    answers[other].left - decerr.answered)};
          if (answers[other].answered <= decerr.answered) ahead++;
          else behind++;
        end
      env.progress($sformatf("round %0d: DECERR on lane %0d left %0d cycles after its answer, %0d memory Bs of the lane answered at or before it and %0d after, at most %0d queued with it, memory Bs answered and sent at%s",
                             decerr.round, decerr.lane, decerr.left - decerr.answered, ahead, behind, most, order));
    end

    env.progress($sformatf("tile %0d sent %0d write responses on lane 0 and %0d on lane 1, %0d of them DECERR",
                           target, per_lane[0], per_lane[1], generated));
    env.progress($sformatf("an answer waited at most %0d cycles in the target, and at most %0d memory Bs were queued with a DECERR",
                           waited_most, most_together));
    env.progress($sformatf("%0d of %0d DECERRs were queued in their lane with two or more memory Bs of other IDs, %0d answers out of order",
                           reached, generated, order_errors));
    if (generated == 0) mar_log::error("no DECERR left the target, so the case was not reached");
    else if (reached == 0)
      mar_log::error("no DECERR was in one lane with two memory Bs of other IDs at once, so the case was not reached");
  endfunction

  // Hold one read at a target's memory past 2,048 TIME units and check the TIME of its response
  task slow_memory_read_stamp();
    int requester = env.node(0, 0);
    int target = env.node(env.mesh_x - 1, env.mesh_y - 1);
    int held_id = 8'h5;
    int hold = 17500;
    int transaction_stamp = 0;
    int clamp_units = 2048;
    bit [39:0] held_address = mar_ref_model::tile_address(target, 40'h9_0000);
    mar_axi_txn held;
    mar_axi_txn behind;
    mar_axi_txn write;
    mar_axi_txn light[$];
    mar_stamp_record_t requests[$];
    mar_stamp_record_t responses[$];
    longint started;
    string rule = "its injection time";
    void'($value$plusargs("TXN_STAMP=%d", transaction_stamp));
    if (transaction_stamp) rule = "the request's TIME, clamped to 2,048 units old";
    env.progress($sformatf("TIME of a response is expected to be %s", rule));

    // Hold the read in the memory, with a second read of its ID behind it and a write of the ID beside it
    env.memories[target].hold_cycles[held_address] = hold;
    mar_probe::stamp_log.delete();
    mar_probe::stamp_log_on = 1;
    held = make(0, 8'(held_id), held_address, 0, 4);
    behind = make(0, 8'(held_id), mar_ref_model::tile_address(target, 40'h9_0100), 0, 4);
    write = make(1, 8'(held_id), mar_ref_model::tile_address(target, 40'h9_0200), 3, 4);
    env.progress($sformatf("tile %0d reads from tile %0d, whose memory holds the read for %0d tile cycles", requester,
                           target, hold));
    env.managers[requester].submit(held);
    env.managers[requester].submit(behind);
    env.managers[requester].submit(write);

    // Run light traffic from every tile while the read is held
    started = mar_probe::mesh_cycle;
    while (!held.done && mar_probe::mesh_cycle - started < hold + 20000) begin
      for (int tile = 0; tile < nodes; tile++) begin
        int dest = $urandom_range(nodes - 1);
        bit is_write = $urandom_range(1);
        mar_axi_txn txn = make(is_write, 8'($urandom_range(3)),
                               mar_ref_model::tile_address(dest, 40'hA_0000 + 40'(tile) * 40'h1000 +
                                                           40'($urandom_range(63)) * 40'h40), 3, 4);
        env.managers[tile].submit(txn);
        light.push_back(txn);
      end
      env.mesh_cycles(200);
    end
    wait_done(held, 1000);
    wait_done(behind);
    wait_done(write);
    foreach (light[index]) wait_done(light[index]);
    mar_probe::stamp_log_on = 0;
    if (behind.done && held.done && behind.done_cycle <= held.done_cycle)
      mar_log::error("the second read of the held ID completed before the held read");
    env.progress($sformatf("the held read completed after %0d cycles, the one behind it after %0d", held.done_cycle -
                           held.issue_cycle, behind.done_cycle - behind.issue_cycle));

    // Find the two read requests of the held ID at the target and their responses at the requester
    foreach (mar_probe::stamp_log[index]) begin
      mar_stamp_record_t record = mar_probe::stamp_log[index];
      if (!record.packet.header || record.packet.axi_id != held_id) continue;
      if (record.node == target && record.packet.kind == `MAR_PKT_RD_REQ &&
          env.node(record.packet.src_x, record.packet.src_y) == requester)
        requests.push_back(record);
      if (record.node == requester && record.packet.kind == `MAR_PKT_RD_RSP &&
          env.node(record.packet.src_x, record.packet.src_y) == target)
        responses.push_back(record);
    end
    if (requests.size() != 2 || responses.size() != 2) begin
      mar_log::error($sformatf("found %0d read requests and %0d responses of ID 0x%0h with a header, expected 2 each",
                               requests.size(), responses.size(), held_id));
      return;
    end

    // Compare the ejected TIME with the rule, and report its age
    $display("| read | request injected | response injected | ejected | TIME | expected | age, units | age, cycles |");
    foreach (responses[index]) begin
      longint unit = longint'(1) << MAR_TIME_UNIT_W;
      longint injected_units = responses[index].injected >> MAR_TIME_UNIT_W;
      longint request_units = requests[index].injected >> MAR_TIME_UNIT_W;
      longint ejected_units = responses[index].ejected >> MAR_TIME_UNIT_W;
      longint expected_time = injected_units;
      bit [`MAR_TIME_W-1:0] expected;
      bit [`MAR_TIME_W-1:0] stamp = responses[index].packet.stamp;
      bit [`MAR_TIME_W-1:0] age = `MAR_TIME_W'(ejected_units) - stamp;
      if (transaction_stamp)
        expected_time = injected_units - (injected_units - request_units > clamp_units ? clamp_units :
                                                                                        injected_units - request_units);
      expected = `MAR_TIME_W'(expected_time);
      $display("| %4s | %16d | %17d | %7d | %4d | %8d | %10d | %11d |", index == 0 ? "held" : "next",
               requests[index].injected, responses[index].injected, responses[index].ejected, stamp,
               expected, age, longint'(age) * unit);
      if (responses[index].injected - requests[index].injected < longint'(clamp_units) * unit)
        mar_log::error($sformatf("the %s read's response entered the network %0d cycles after its request, not over %0d, so the case was not reached",
                                 index == 0 ? "held" : "next", responses[index].injected - requests[index].injected,
                                 longint'(clamp_units) * unit));
      if (stamp != expected)
        mar_log::error($sformatf("the %s read's response left with TIME %0d, expected %0d", index == 0 ? "held" : "next",
                                 stamp, expected));
    end
    env.progress($sformatf("the longest network time so far is %0d cycles, limit %0d", mar_probe::network_time_most,
                           MAR_NETWORK_TIME_LIMIT));
    env.memories[target].hold_cycles.delete();
  endtask

endclass

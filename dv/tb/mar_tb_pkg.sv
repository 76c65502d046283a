// Testbench classes

`include "mar_defs.vh"

package mar_tb_pkg;

  // Count errors from classes and bound checkers
  class mar_log;
    static int errors = 0;
    static int printed = 0;
    static int print_limit = 40;
    static string first_error = "";

    static function void error(string message);
      errors++;
      if (first_error == "") first_error = message;
      if (printed < print_limit) begin
        $display("[%0t] ERROR %s", $time, message);
        printed++;
      end

      // End the test at its first error when asked, as a mutant run needs only the verdict
      if ($test$plusargs("STOP_ON_ERROR")) begin
        string label = "test";
        void'($value$plusargs("LABEL=%s", label));
        $display("FAIL %s: stopped at the first error: %s", label, message);
        $finish;
      end
    endfunction

    static function void info(string message);
      $display("[%0t] %s", $time, message);
    endfunction
  endclass

  // Name one read packet by its requester, AXI ID and burst
  typedef struct {
    int serial;
    int pieces;
  } mar_burst_info_t;

  typedef struct {
    int serial;
    int pieces;
    bit last;
    bit [7:0] packet_number;
  } mar_read_packet_t;

  // One request injected or response landed at the requester, for a test that follows a group
  typedef struct {
    longint cycle;
    bit response;
    bit path;
    bit lane;
    bit [7:0] packet_number;
  } mar_group_event_t;

  // Count hits of the cover points, reported in a fixed order
  class mar_cover;
    static longint hits[string];
    static string names[$];

    static function void define(string name);
      if (hits.exists(name)) return;
      hits[name] = 0;
      names.push_back(name);
    endfunction

    static function void hit(string name, longint count = 1);
      if (!hits.exists(name)) define(name);
      hits[name] += count;
    endfunction

    static function longint count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction

    // Print one line per point for the coverage merge
    static function void report();
      foreach (names[index]) $display("COVER %s %0d", names[index], hits[names[index]]);
    endfunction
  endclass

  // Share mesh size and probe counts with the bound checkers
  class mar_probe;
    static int mesh_x = 3;
    static int mesh_y = 3;
    static longint mesh_cycle = 0;
    static bit checkers_on = 1;

    // Count responses the target took from its memory in the cycle before isolation, with their RESP
    static int b_before_isolation[64];
    static bit [1:0] b_before_isolation_resp[64];
    static int r_before_isolation[64];
    static bit [1:0] r_before_isolation_resp[64];

    // Count earlier R beats of a read matched in that cycle, with their RESP
    static int r_beat_at_isolation[64];
    static bit [1:0] r_beat_at_isolation_resp[64];

    // Count flits per node, router port and class
    static longint out_flits[64][5][2];
    static longint out_data_flits[64][5][2];
    static longint in_flits[64][5][2];
    static longint in_heads[64][5][2];
    static longint out_heads[64][5][2];

    // Note the injection cycle of each head, keyed by head bits above SET
    static longint inject_cycle[bit [127:0]];
    static int latency_samples[$];
    static int latency_hops[$];
    static int heads_checked = 0;

    // Report what each router still holds
    static int router_flits[64];
    static int router_credits[64];
    static int router_heads[64];

    // Track the last read response packet per ordering group
    static int last_packet[bit [31:0]];
    static int packets_overtaken = 0;

    // Count request packets in flight per ordering group, with the group's path and lane
    static int group_packets[bit [31:0]];
    static bit [1:0] group_route[bit [31:0]];

    // Follow read bursts from the AR handshake to their packets, per {tile, AXI ID}
    static mar_burst_info_t read_bursts[bit [15:0]][$];
    static int pieces_injected[bit [15:0]];
    static mar_read_packet_t read_packets[bit [15:0]][$];

    // Follow request packets per group {write, tile, AXI ID} until their responses land
    static int group_in_flight[bit [16:0]];
    static longint group_landed_cycle[bit [16:0]];
    static bit [1:0] group_landed_route[bit [16:0]];

    // Queue the requests that restart their group at its last handshake, and keep each group's route
    static bit group_restarts[bit [16:0]][$];
    static bit [1:0] group_issued_route[bit [16:0]];
    static longint group_flips_same_cycle = 0;

    // Log the heads of each group while a test asks for them
    static bit group_events_on = 0;
    static mar_group_event_t group_events[bit [16:0]][$];

    // Log the mesh cycle each B or RLAST beat enters the crossing toward the tile, under the same switch
    static longint crossing_entries[bit [16:0]][$];

    // Log the mesh cycle each request takes its outstanding entry, under the same switch
    static longint group_issues[bit [16:0]][$];

    // Track the credits of the injection link per node and VC
    static int injection_held[64][4];
    static int lane_stall_run[64][2];
    static int lane_stall_longest[64][2];
    static longint lane_stall_cycles[64][2];
    static longint other_lane_heads[64][2];
    static longint response_heads[64][2];

    // Count target flits sent while both response lanes could send
    static longint lane_turns = 0;

    // Count protocol checks on the AXI ports
    static longint axi_handshakes = 0;

    // Keep the request heads injected and the response heads ejected at each node while a test asks for them
    static bit head_log_on = 0;
    static bit [`MAR_H_USED_W-1:0] injected_heads[64][$];
    static bit [`MAR_H_USED_W-1:0] ejected_heads[64][$];

    static function void clear_head_log();
      foreach (injected_heads[node]) begin
        injected_heads[node].delete();
        ejected_heads[node].delete();
      end
    endfunction

    // Forget what a reset drops
    static function void forget_tile(int tile);
      bit [15:0] keys[$];
      bit [16:0] groups[$];
      foreach (read_bursts[key]) if (int'(key[15:8]) == tile) keys.push_back(key);
      foreach (read_packets[key]) if (int'(key[15:8]) == tile) keys.push_back(key);
      foreach (keys[index]) begin
        read_bursts.delete(keys[index]);
        pieces_injected.delete(keys[index]);
        read_packets.delete(keys[index]);
      end
      foreach (group_in_flight[key]) if (int'(key[15:8]) == tile) groups.push_back(key);
      foreach (group_restarts[key]) if (int'(key[15:8]) == tile) groups.push_back(key);
      foreach (groups[index]) begin
        group_in_flight.delete(groups[index]);
        group_restarts.delete(groups[index]);
      end
    endfunction

    static function void forget_all();
      read_bursts.delete();
      pieces_injected.delete();
      read_packets.delete();
      group_in_flight.delete();
      group_restarts.delete();
    endfunction

    static function void clear_counts();
      foreach (out_flits[node, port, class_index]) begin
        out_flits[node][port][class_index] = 0;
        out_data_flits[node][port][class_index] = 0;
        in_flits[node][port][class_index] = 0;
        in_heads[node][port][class_index] = 0;
        out_heads[node][port][class_index] = 0;
      end
    endfunction
  endclass

  `include "mar_perf.svh"
  `include "mar_axi_txn.svh"
  `include "mar_ref_model.svh"
  `include "mar_axi_manager.svh"
  `include "mar_axi_memory.svh"
  `include "mar_apb_driver.svh"
  `include "mar_env.svh"
  `include "mar_perf_report.svh"
  `include "mar_tests.svh"

endpackage

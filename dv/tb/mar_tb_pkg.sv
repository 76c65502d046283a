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
    endfunction

    static function void info(string message);
      $display("[%0t] %s", $time, message);
    endfunction
  endclass

  // Share mesh size and probe counts with the bound checkers
  class mar_probe;
    static int mesh_x = 3;
    static int mesh_y = 3;
    static longint mesh_cycle = 0;
    static bit checkers_on = 1;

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

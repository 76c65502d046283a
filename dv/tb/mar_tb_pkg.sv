// Testbench classes

`include "mar_defs.vh"

package mar_tb_pkg;

  // Count TIME in units of 2**MAR_TIME_UNIT_W mesh cycles. An age runs up to one unit less a cycle
  // ahead of the time spent, so it is exact only while a packet has been in the network for fewer
  // cycles than the range of TIME less that lead.
  localparam int MAR_TIME_UNIT_W = `MAR_TIME_SHIFT;
  localparam longint MAR_NETWORK_TIME_LIMIT = (longint'(1) << (`MAR_TIME_W + MAR_TIME_UNIT_W)) -
      ((longint'(1) << MAR_TIME_UNIT_W) - 1);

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

  // One packet as the link shows it, from the router fields and the header or reorder fields.
  // A read response without a head flit leaves the header-only fields unknown (-1).
  typedef struct {
    bit header;
    bit order_known;
    bit [`MAR_TYPE_W-1:0] kind;
    bit [`MAR_FLITS_W-1:0] flits;
    bit [`MAR_RESP_W-1:0] resp;
    bit [`MAR_TAG_W-1:0] tag;
    bit [`MAR_RID_W-1:0] rid;
    bit [`MAR_PKT_NUM_W-1:0] packet_number;
    int src_x;
    int src_y;
    int dst_x;
    int dst_y;
    bit [`MAR_MODE_W-1:0] mode;
    bit strict;
    bit path;
    bit prio;
    int lane;
    int axi_id;
    bit [`MAR_SET_W-1:0] set;
    bit [`MAR_TIME_W-1:0] stamp;
    bit [`MAR_ADDR_W-1:0] address;
    bit [`MAR_LEN_W-1:0] length;
    bit lock;
    bit [`MAR_CACHE_W-1:0] cache;
    bit [`MAR_PROT_W-1:0] prot;
    bit [`MAR_QOS_W-1:0] qos;
    bit [`MAR_REGION_W-1:0] region;
  } mar_packet_t;

  typedef struct {
    longint cycle;
    bit [`MAR_TIME_W-1:0] stamp;
    longint mesh_time;
  } mar_network_entry_t;

  // One packet ejected while a test logs TIME, with the mesh time (cycles since the mesh reset) of
  // its head on the injection link and of its identity on the ejection link
  typedef struct {
    int node;
    mar_packet_t packet;
    longint injected;
    longint ejected;
  } mar_stamp_record_t;

  // One B a target takes from its memory, decode-error write head it receives, or write response it sends.
  // The requester is a node, and the lane of a B is not known at the port.
  typedef enum int {
    MAR_LANE_MEMORY_B,
    MAR_LANE_DECODE_ERROR,
    MAR_LANE_RESPONSE
  } mar_lane_kind_e;

  typedef struct {
    longint cycle;
    mar_lane_kind_e kind;
    int lane;
    int id;
    int requester;
    bit [`MAR_RESP_W-1:0] resp;
  } mar_lane_event_t;

  // Name a packet across hops: the head flit without SET and TIME, joined to the
  // strobe field of the second flit when the head carries data
  typedef logic [`MAR_FLIT_W+`MAR_STRB_W-1:0] mar_identity_t;

  // Decode flits by the router fields in the strobe field of every head
  class mar_flit;

    static function bit header(logic [`MAR_FLIT_W-1:0] flit);
      return flit[`MAR_RT_HEADER];
    endfunction

    // Read the router fields, and the header when the data field holds one
    static function mar_packet_t decode(logic [`MAR_FLIT_W-1:0] flit);
      mar_packet_t packet;
      packet.header = flit[`MAR_RT_HEADER];
      packet.set = flit[`MAR_RT_SET];
      packet.dst_x = int'(flit[`MAR_RT_DST_X]);
      packet.dst_y = int'(flit[`MAR_RT_DST_Y]);
      packet.src_x = int'(flit[`MAR_RT_SRC_X]);
      packet.mode = flit[`MAR_RT_MODE];
      packet.strict = flit[`MAR_RT_STRICT];
      packet.path = flit[`MAR_RT_PATH];
      packet.prio = flit[`MAR_RT_PRIO];
      packet.stamp = flit[`MAR_RT_TIME];
      packet.src_y = -1;
      packet.lane = -1;
      packet.axi_id = -1;
      packet.order_known = 0;
      packet.kind = `MAR_PKT_RD_RSP;
      packet.flits = 0;
      packet.resp = 0;
      packet.tag = 0;
      packet.rid = 0;
      packet.packet_number = 0;
      packet.address = 0;
      packet.length = 0;
      packet.lock = 0;
      packet.cache = 0;
      packet.prot = 0;
      packet.qos = 0;
      packet.region = 0;
      if (!packet.header) return packet;
      add_order(packet, flit[`MAR_H_ORDER_W-1:0]);
      packet.src_y = int'(flit[`MAR_H_SRC_Y]);
      packet.lane = int'(flit[`MAR_H_LANE]);
      packet.axi_id = int'(flit[`MAR_H_AXI_ID]);
      packet.address = flit[`MAR_H_ADDR];
      packet.length = flit[`MAR_H_LEN];
      packet.lock = flit[`MAR_H_LOCK];
      packet.cache = flit[`MAR_H_CACHE];
      packet.prot = flit[`MAR_H_PROT];
      packet.qos = flit[`MAR_H_QOS];
      packet.region = flit[`MAR_H_REGION];
      return packet;
    endfunction

    // Take the reorder fields, from a header or from the strobe field of a second flit
    static function void add_order(ref mar_packet_t packet, input logic [`MAR_H_ORDER_W-1:0] order);
      packet.order_known = 1;
      packet.flits = order[`MAR_H_FLITS];
      packet.resp = order[`MAR_H_RESP];
      packet.tag = order[`MAR_H_TAG];
      packet.rid = order[`MAR_H_RID];
      packet.kind = order[`MAR_H_TYPE];
      packet.packet_number = order[`MAR_H_PKT_NUM];
    endfunction

    // Clear SET, which every hop rewrites, and TIME, which the source router writes
    static function logic [`MAR_FLIT_W-1:0] key(logic [`MAR_FLIT_W-1:0] flit);
      logic [`MAR_FLIT_W-1:0] result = flit;
      result[`MAR_RT_SET] = '0;
      result[`MAR_RT_TIME] = '0;
      return result;
    endfunction

    // Clear SET only, for heads that have left their source router
    static function logic [`MAR_FLIT_W-1:0] key_with_time(logic [`MAR_FLIT_W-1:0] flit);
      logic [`MAR_FLIT_W-1:0] result = flit;
      result[`MAR_RT_SET] = '0;
      return result;
    endfunction

    static function bit response(mar_packet_t packet);
      return packet.kind inside {`MAR_PKT_RD_RSP, `MAR_PKT_WR_RSP};
    endfunction

    // Count the data flits that follow a head flit that carries a header
    static function int data_after_header(mar_packet_t packet);
      case (packet.kind)
        `MAR_PKT_WR_REQ: return int'(packet.flits);
        `MAR_PKT_RD_RSP: return packet.resp inside {`MAR_RESP_SLVERR, `MAR_RESP_DECERR} ? 0 : int'(packet.flits);
        default: return 0;
      endcase
    endfunction

    // Give the requester and the group of a packet, as {write, requester node, RID}
    static function int requester(mar_packet_t packet, int mesh_x);
      return response(packet) ? packet.dst_y * mesh_x + packet.dst_x : packet.src_y * mesh_x + packet.src_x;
    endfunction

    static function bit [`MAR_NODE_W+`MAR_RID_W:0] group(mar_packet_t packet, int mesh_x);
      bit write = packet.kind inside {`MAR_PKT_WR_REQ, `MAR_PKT_WR_RSP};
      return {write, `MAR_NODE_W'(requester(packet, mesh_x)), packet.rid};
    endfunction

    static function string describe(mar_packet_t packet);
      string order = packet.order_known ?
          $sformatf("type %0d flits %0d resp %0d rid %0d tag 0x%0h pkt %0d", packet.kind, packet.flits, packet.resp,
                    packet.rid, packet.tag, packet.packet_number) : "reorder fields not yet seen";
      string rest = packet.header ? $sformatf(" lane %0d id 0x%0h addr 0x%010h", packet.lane, packet.axi_id,
                                              packet.address) : " no header";
      return $sformatf("src (%0d,%0s) dst (%0d,%0d) mode %0d strict %0d path %0d prio %0d time 0x%0h, %s%s",
                       packet.src_x, packet.src_y < 0 ? "?" : $sformatf("%0d", packet.src_y), packet.dst_x,
                       packet.dst_y, packet.mode, packet.strict, packet.path, packet.prio, packet.stamp, order, rest);
    endfunction
  endclass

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
    static longint out_tails[64][5][2];

    // Note the injection cycle of each single-flit head, keyed by the head without SET and TIME
    static longint inject_cycle[bit [`MAR_FLIT_W-1:0]];
    static int latency_samples[$];
    static int latency_hops[$];
    static int heads_checked = 0;

    // Report what each router still holds
    static int router_flits[64];
    static int router_credits[64];
    static int router_heads[64];

    // Track the last read response packet per ordering group {write, requester, RID}
    static int last_packet[bit [`MAR_NODE_W+`MAR_RID_W:0]];
    static int packets_overtaken = 0;

    // Count request packets in flight per ordering group {write, requester, RID}, with the group's path and lane
    static int group_packets[bit [`MAR_NODE_W+`MAR_RID_W:0]];
    static bit [1:0] group_route[bit [`MAR_NODE_W+`MAR_RID_W:0]];

    // Follow each packet from its head on the injection link to its tail on the ejection link
    static mar_network_entry_t network_entries[mar_identity_t][$];
    static longint network_time_most = 0;
    static longint packets_timed = 0;

    // Log TIME of every ejected packet while a test asks for it
    static bit stamp_log_on = 0;
    static mar_stamp_record_t stamp_log[$];

    // Log the write answers of each node's target while a test asks for them
    static bit lane_log_on = 0;
    static mar_lane_event_t lane_events[64][$];

    // Count headless read responses on the ejection links by the cycles between their first two flits
    static longint headless_second_next[2];
    static longint headless_second_gap[2];
    static longint headless_ejected[2];

    // Count the ejection VCs that hold the first flit of a headless packet, and note resets that a test times
    static int half_ejected[64];
    static longint headless_arrivals[64];
    static longint tile_reset_cycle[64];

    // Count response packets ejected by data flits, per ejection VC lane: index 0 error, 1 to 8 flits
    static longint responses_by_flits[2][`MAR_PKT_FLITS+1];

    // Keep the AXI ID of each group's requests, to name the headless responses of the group
    static int group_axi_id[bit [`MAR_NODE_W+`MAR_RID_W:0]];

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
    static mar_packet_t injected_heads[64][$];
    static mar_packet_t ejected_heads[64][$];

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

    // Join the two ends of every mesh link, named as in mar_link_fault, with each flit as
    // {VC, HEAD, TAIL, payload}
    static logic [`MAR_VC_W+2+`MAR_FLIT_W-1:0] link_sent_flits[256][$];
    static logic [`MAR_VC_W+2+`MAR_FLIT_W-1:0] link_accepted_flits[256][$];
    static longint link_sent[256][`MAR_NUM_VC];
    static longint link_accepted[256][`MAR_NUM_VC];
    static longint link_freed[256][`MAR_NUM_VC];
    static longint link_added[256][`MAR_NUM_VC];
    static longint link_flits_matched = 0;

    static function void clear_link(int link);
      link_sent_flits[link].delete();
      link_accepted_flits[link].delete();
      for (int vc = 0; vc < `MAR_NUM_VC; vc++) begin
        link_sent[link][vc] = 0;
        link_accepted[link][vc] = 0;
        link_freed[link][vc] = 0;
        link_added[link][vc] = 0;
      end
    endfunction

    static function void clear_counts();
      foreach (out_flits[node, port, class_index]) begin
        out_flits[node][port][class_index] = 0;
        out_data_flits[node][port][class_index] = 0;
        in_flits[node][port][class_index] = 0;
        in_heads[node][port][class_index] = 0;
        out_heads[node][port][class_index] = 0;
        out_tails[node][port][class_index] = 0;
      end
    endfunction
  endclass

  // Follow the packets on the VCs of one link, and give each one's fields once they are known:
  // at the head flit when it holds a header, at the second flit otherwise
  class mar_assembler;
    bit waiting[`MAR_NUM_VC];
    mar_packet_t held[`MAR_NUM_VC];
    logic [`MAR_FLIT_W-1:0] first[`MAR_NUM_VC];
    longint first_cycle[`MAR_NUM_VC];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (waiting[vc]) waiting[vc] = 0;
    endfunction

    // Return 1 in the cycle a packet's fields become known, with its head flit and the cycle of that head
    function bit take(int vc, bit head, logic [`MAR_FLIT_W-1:0] flit, output mar_packet_t packet,
                      output logic [`MAR_FLIT_W-1:0] head_flit, output longint head_cycle,
                      output mar_identity_t identity);
      head_flit = flit;
      head_cycle = mar_probe::mesh_cycle;
      identity = {`MAR_STRB_W'(0), mar_flit::key(flit)};
      if (head) begin
        packet = mar_flit::decode(flit);
        waiting[vc] = !packet.header;
        if (packet.header) return 1;
        held[vc] = packet;
        first[vc] = flit;
        first_cycle[vc] = mar_probe::mesh_cycle;
        return 0;
      end
      if (!waiting[vc]) return 0;
      waiting[vc] = 0;
      packet = held[vc];
      mar_flit::add_order(packet, flit[`MAR_F_STRB]);
      head_flit = first[vc];
      head_cycle = first_cycle[vc];
      identity = {flit[`MAR_F_STRB], mar_flit::key(first[vc])};
      return 1;
    endfunction
  endclass

  `include "mar_link_fault.svh"
  `include "mar_perf.svh"
  `include "mar_axi_txn.svh"
  `include "mar_ref_model.svh"
  `include "mar_axi_manager.svh"
  `include "mar_axi_memory.svh"
  `include "mar_apb_driver.svh"
  `include "mar_env.svh"
  `include "mar_perf_report.svh"
  `include "mar_tests.svh"
  `include "mar_tests_axi_rules.svh"
  `include "mar_tests_links.svh"

endpackage

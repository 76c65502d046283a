// Router performance counts

// Stamps of one read, in mesh cycles, from the s_axi AR to the last R beat
class mar_trip;
  typedef enum int {
    AR_ACCEPTED,
    REQUEST_INJECTED,
    REQUEST_EJECTED,
    TARGET_ACCEPTED,
    MEMORY_AR,
    MEMORY_LAST,
    RESPONSE_DONE,
    RESPONSE_RELEASED,
    RESPONSE_INJECTED,
    RESPONSE_EJECTED,
    R_LAST,
    STAMPS
  } stamp_e;

  longint stamp[STAMPS];
  bit [39:0] address;
  bit split = 0;

  function new(bit [39:0] address);
    this.address = address;
    foreach (stamp[index]) stamp[index] = -1;
    stamp[AR_ACCEPTED] = mar_probe::mesh_cycle;
  endfunction

  function void mark(stamp_e which);
    if (stamp[which] < 0) stamp[which] = mar_probe::mesh_cycle;
  endfunction

  function bit complete();
    foreach (stamp[index]) if (stamp[index] < 0) return 0;
    return !split;
  endfunction
endclass

class mar_perf;

  // Count loose heads with two admissible outputs, and those off PATH's axis or on the Y axis
  static longint two_way[64];
  static longint off_path[64];
  static longint took_y[64];

  // Split the same counts by the output each head took
  static longint two_way_out[64][5];
  static longint off_path_out[64][5];

  // Count flit waits beyond the three-cycle hop, per router output and class
  static longint wait_cycles[64][5][2];
  static longint waited_flits[64][5][2];
  static longint eject_full_cycles[64][2];

  // Time write packets from the injection link to the ejection link
  static longint head_injected[bit [`MAR_FLIT_W-1:0]];
  static longint tail_injected[bit [`MAR_FLIT_W-1:0]];
  static int tail_cycles[$];
  static int packet_cycles[$];
  static int packet_hops[$];

  // Count reorder-buffer slots reserved by read requests on the injection link
  static longint read_flits_issued[64];

  // Hold each reorder buffer's own count of slots held, from the interface probe
  static int rob_used[64];
  static bit rob_sampled = 0;
  static bit alloc_sampled = 0;

  // Count write path stalls per node, in mesh cycles
  typedef enum int {
    AW_ADMITTED,
    AW_WAIT,
    AW_TABLE_FULL,
    AW_SAME_ID,
    AW_NO_GROUP,
    AW_SPLIT_BUSY,
    W_WAIT,
    W_NO_PIECE,
    W_BUFFER_FULL,
    W_RECORDS_FULL,
    PKT_WAIT,
    PKT_LINK_BUSY,
    PKT_REGULATOR,
    PKT_LINK_HELD,
    DATA_GAP,
    DATA_EMPTY,
    PORT_NO_CREDIT,
    PORT_RESPONSE,
    TABLE_SUM,
    WRITE_COUNTS
  } write_count_e;
  static longint write_count[64][WRITE_COUNTS];

  // Count allocation losses per router, in input or head cycles
  typedef enum int {
    INPUT_READY,
    INPUT_MISSED,
    STRICT_WAIT,
    STRICT_OTHER_FREE,
    ALLOC_COUNTS
  } alloc_count_e;
  static longint alloc_count[64][ALLOC_COUNTS];

  // Count write heads per source tile, AXI ID and request lane, and the lane changes of each ID
  static longint write_heads[64][256][2];
  static longint lane_changes[64][256];
  static int last_lane[64][256];

  // Follow reads per tile and AXI ID from s_axi, then by {requester, TAG} through the mesh
  static bit trips_on = 0;
  static bit trips_kept = 0;
  static mar_trip read_order[64][256][$];
  static mar_trip read_by_tag[bit [31:0]];
  static mar_trip memory_order[64][bit [13:0]][$];
  static mar_trip memory_return[64][bit [13:0]][$];
  static mar_trip target_slot[64][16];
  static mar_trip finished[64][$];
  static longint trips_unmatched = 0;
  static longint trips_split = 0;

  // Clear what a measurement window reads, but keep packets already timed
  static function void clear();
    foreach (finished[node]) finished[node].delete();
    trips_unmatched = 0;
    trips_split = 0;
    foreach (two_way_out[node, port]) begin
      two_way_out[node][port] = 0;
      off_path_out[node][port] = 0;
    end
    foreach (two_way[node]) begin
      two_way[node] = 0;
      off_path[node] = 0;
      took_y[node] = 0;
      eject_full_cycles[node][0] = 0;
      eject_full_cycles[node][1] = 0;
    end
    foreach (write_count[node, index]) write_count[node][index] = 0;
    foreach (alloc_count[node, index]) alloc_count[node][index] = 0;
    foreach (wait_cycles[node, port, class_index]) begin
      wait_cycles[node][port][class_index] = 0;
      waited_flits[node][port][class_index] = 0;
    end
    tail_cycles.delete();
    packet_cycles.delete();
    packet_hops.delete();
  endfunction

  // Compute Chiu's minimal odd-even set, or the single XY step
  static function bit [4:0] admissible(int mode, int cur_x, int cur_y, int src_x, int dst_x, int dst_y);
    int step_x = dst_x - cur_x;
    int step_y = dst_y - cur_y;
    bit [4:0] vertical = step_y > 0 ? 5'b00010 : 5'b01000;
    bit [4:0] result = '0;
    if (step_x == 0 && step_y == 0) return 5'b00001;
    if (mode == 0) return step_x > 0 ? 5'b00100 : step_x < 0 ? 5'b10000 : vertical;
    if (step_x == 0) return vertical;
    if (step_x > 0) begin
      if (step_y == 0) return 5'b00100;
      if (cur_x % 2 == 1 || cur_x == src_x) result |= vertical;
      if (dst_x % 2 == 1 || step_x != 1) result |= 5'b00100;
      return result;
    end
    result = 5'b10000;
    if (step_y != 0 && cur_x % 2 == 0) result |= vertical;
    return result;
  endfunction

  // Count a loose head's choice where two outputs were admissible
  static function void note_choice(int node, int cur_x, int cur_y, int port, mar_packet_t head);
    bit [4:0] allowed;
    bit vertical = port == `MAR_PORT_NORTH || port == `MAR_PORT_SOUTH;
    if (head.strict) return;
    allowed = admissible(int'(head.mode), cur_x, cur_y, head.src_x, head.dst_x, head.dst_y);
    if ($countones(allowed) != 2) return;
    two_way[node]++;
    two_way_out[node][port]++;
    if (vertical != (head.path == 1'b0)) begin
      off_path[node]++;
      off_path_out[node][port]++;
    end
    if (vertical) took_y[node]++;
  endfunction

  static function bit [31:0] trip_key(int node, bit [`MAR_TAG_W-1:0] tag);
    return {12'(node), 8'(0), tag};
  endfunction

  static function int coordinate_node(bit [2:0] x, bit [2:0] y);
    return int'(y) * mar_probe::mesh_x + int'(x);
  endfunction

  // Open a trip at the s_axi AR handshake
  static function void note_read_accepted(int tile, bit [7:0] id, bit [39:0] address);
    mar_trip trip;
    if (!trips_on) return;
    trip = new(address);
    read_order[tile][id].push_back(trip);
  endfunction

  // Match a read request head on the injection link with the oldest AR of its ID not yet sent.
  // A burst split into several packets keeps the stamps of its first packet and is left out.
  static function void note_read_injected(int node, mar_packet_t head);
    bit [7:0] id = 8'(head.axi_id);
    mar_trip previous = null;
    if (!trips_on) return;
    foreach (read_order[node][id][index]) begin
      mar_trip trip = read_order[node][id][index];
      if (trip.stamp[mar_trip::REQUEST_INJECTED] >= 0) begin
        previous = trip;
        continue;
      end
      if (trip.address != head.address) break;
      trip.mark(mar_trip::REQUEST_INJECTED);
      read_by_tag[trip_key(node, head.tag)] = trip;
      return;
    end

    // Mark a later packet of a split burst, or count a head with no AR
    if (previous != null) previous.split = 1;
    else trips_unmatched++;
  endfunction

  // Stamp a read by its head at a point in the mesh; the requester is the source of a
  // request head and the destination of a response head
  static function mar_trip trip_of(int requester, bit [`MAR_TAG_W-1:0] tag);
    bit [31:0] key = trip_key(requester, tag);
    if (!trips_on || !read_by_tag.exists(key)) return null;
    return read_by_tag[key];
  endfunction

  static function void note_read_head(mar_packet_t head, mar_trip::stamp_e which);
    int requester = mar_flit::requester(head, mar_probe::mesh_x);
    mar_trip trip = trip_of(requester, head.tag);
    if (trip == null) return;
    trip.mark(which);
    if (which == mar_trip::RESPONSE_EJECTED) read_by_tag.delete(trip_key(requester, head.tag));
  endfunction

  // Take a read into a target read table slot, and queue it for the memory port. The requester is
  // the node field of the m_axi ID.
  static function void note_target_accepted(int target, int slot, bit [`MAR_TAG_W-1:0] tag, bit [13:0] memory_id,
                                            bit memory);
    mar_trip trip = trip_of(int'(memory_id[13:8]), tag);
    target_slot[target][slot] = trip;
    if (trip == null) return;
    trip.mark(mar_trip::TARGET_ACCEPTED);
    if (memory) memory_order[target][memory_id].push_back(trip);
    else begin
      trip.mark(mar_trip::MEMORY_AR);
      trip.mark(mar_trip::MEMORY_LAST);
      trip.mark(mar_trip::RESPONSE_DONE);
    end
  endfunction

  static function void note_target_slot(int target, int slot, mar_trip::stamp_e which);
    if (target_slot[target][slot] != null) target_slot[target][slot].mark(which);
  endfunction

  // Follow a read across the memory port, in AXI order per ID
  static function void note_memory_ar(int target, bit [13:0] memory_id);
    mar_trip trip;
    if (!trips_on || !memory_order[target].exists(memory_id) || memory_order[target][memory_id].size() == 0) return;
    trip = memory_order[target][memory_id].pop_front();
    trip.mark(mar_trip::MEMORY_AR);
    memory_return[target][memory_id].push_back(trip);
  endfunction

  static function void note_memory_last(int target, bit [13:0] memory_id);
    mar_trip trip;
    if (!trips_on || !memory_return[target].exists(memory_id) || memory_return[target][memory_id].size() == 0) return;
    trip = memory_return[target][memory_id].pop_front();
    trip.mark(mar_trip::MEMORY_LAST);
  endfunction

  // Close a trip at the last R beat on s_axi, the oldest read of its ID
  static function void note_read_last(int tile, bit [7:0] id);
    mar_trip trip;
    if (!trips_on || read_order[tile][id].size() == 0) return;
    trip = read_order[tile][id].pop_front();
    trip.mark(mar_trip::R_LAST);
    if (!trips_kept) return;
    if (trip.split) trips_split++;
    else if (trip.complete()) finished[tile].push_back(trip);
    else trips_unmatched++;
  endfunction

  static function void note_tail(longint tail, longint packet, int hops);
    tail_cycles.push_back(int'(tail));
    packet_cycles.push_back(int'(packet));
    packet_hops.push_back(hops);
  endfunction

endclass

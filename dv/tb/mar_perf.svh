// Router performance counts

class mar_perf;

  // Count loose heads with two admissible outputs, and those off PATH's axis or on the Y axis
  static longint two_way[64];
  static longint off_path[64];
  static longint took_y[64];

  // Count flit waits beyond the three-cycle hop, per router output and class
  static longint wait_cycles[64][5][2];
  static longint waited_flits[64][5][2];
  static longint eject_full_cycles[64][2];

  // Time write packets from the injection link to the ejection link
  static longint head_injected[bit [127:0]];
  static longint tail_injected[bit [127:0]];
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

  // Clear what a measurement window reads, but keep packets already timed
  static function void clear();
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
  static function void note_choice(int node, int cur_x, int cur_y, int port, bit [`MAR_FLIT_W-1:0] head);
    bit [4:0] allowed;
    bit vertical = port == `MAR_PORT_NORTH || port == `MAR_PORT_SOUTH;
    if (head[`MAR_H_STRICT]) return;
    allowed = admissible(int'(head[`MAR_H_MODE]), cur_x, cur_y, int'(head[`MAR_H_SRC_X]), int'(head[`MAR_H_DST_X]),
                         int'(head[`MAR_H_DST_Y]));
    if ($countones(allowed) != 2) return;
    two_way[node]++;
    if (vertical != (head[`MAR_H_PATH] == 1'b0)) off_path[node]++;
    if (vertical) took_y[node]++;
  endfunction

  static function void note_tail(longint tail, longint packet, int hops);
    tail_cycles.push_back(int'(tail));
    packet_cycles.push_back(int'(packet));
    packet_hops.push_back(hops);
  endfunction

endclass

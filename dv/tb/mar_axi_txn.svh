// AXI transaction

typedef enum int {
  WRITE_PENDING,
  WRITE_APPLIED,
  WRITE_MAYBE,
  WRITE_DROPPED
} mar_write_state_e;

class mar_axi_txn;
  static int next_serial = 0;

  int serial;
  bit write;
  int tile;
  bit [7:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst = `MAR_BURST_INCR;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [3:0] region;

  // Hold write data per beat and the responses as seen
  bit [127:0] wdata[$];
  bit [15:0] wstrb[$];
  bit [127:0] rdata[$];
  bit [1:0] rresp[$];
  bit [1:0] bresp;
  int w_beats_taken;

  // Record the model's view
  int dest = -1;
  bit [1:0] expected_resp;
  bit resp_loose;
  time issue_time;
  time done_time;
  longint issue_cycle;
  longint done_cycle;
  longint issue_tile_cycle;
  longint done_tile_cycle;
  bit group_restart;
  bit group_restart_same_cycle;
  bit presented;
  bit issued;
  bit done;
  bit abandoned;
  bit exclusive_fails;
  mar_write_state_e write_state = WRITE_PENDING;

  function new();
    serial = next_serial++;
  endfunction

  function int beats();
    return int'(len) + 1;
  endfunction

  function int bytes_per_beat();
    return 1 << size;
  endfunction

  // Compute a beat address by the AXI burst rules
  function bit [39:0] beat_address(int beat);
    bit [39:0] aligned;
    bit [39:0] total;
    bit [39:0] boundary;
    bit [39:0] address;
    aligned = addr & ~(40'(bytes_per_beat()) - 1);
    if (burst == `MAR_BURST_FIXED) return addr;
    if (beat == 0) return addr;
    address = aligned + 40'(beat) * 40'(bytes_per_beat());
    if (burst == `MAR_BURST_WRAP) begin
      total = 40'(bytes_per_beat()) * 40'(beats());
      boundary = (addr / total) * total;
      if (address >= boundary + total) address = address - total;
    end
    return address;
  endfunction

  // Find the active byte lanes of a beat
  function void beat_lanes(int beat, output int lower, output int upper);
    bit [39:0] address;
    address = beat_address(beat);
    lower = int'(address % 16);
    upper = int'(((address & ~(40'(bytes_per_beat()) - 1)) % 16)) + bytes_per_beat() - 1;
  endfunction

  // Map a lane of a beat to its byte address
  function bit [39:0] lane_address(int beat, int lane);
    return (beat_address(beat) & ~40'hF) + 40'(lane);
  endfunction

  // Find the lowest and highest byte touched
  function void byte_range(output bit [39:0] lowest, output bit [39:0] highest);
    int lower;
    int upper;
    lowest = '1;
    highest = 0;
    for (int beat = 0; beat < beats(); beat++) begin
      beat_lanes(beat, lower, upper);
      if (lane_address(beat, lower) < lowest) lowest = lane_address(beat, lower);
      if (lane_address(beat, upper) > highest) highest = lane_address(beat, upper);
    end
  endfunction

  // Fill random data, with strobes at a density in percent
  function void fill_write(int seed, int strobe_density = 100);
    int lower;
    int upper;
    bit [127:0] data;
    bit [15:0] strobe;
    wdata.delete();
    wstrb.delete();
    for (int beat = 0; beat < beats(); beat++) begin
      beat_lanes(beat, lower, upper);
      for (int word = 0; word < 4; word++) data[word*32+:32] = $urandom();
      strobe = 0;
      for (int lane = lower; lane <= upper; lane++)
        if (strobe_density >= 100 || int'($urandom_range(99)) < strobe_density) strobe[lane] = 1'b1;
      wdata.push_back(data);
      wstrb.push_back(strobe);
    end
  endfunction

  // Count packets by the splitting rules
  function int packets();
    bit [39:0] lowest;
    bit [39:0] highest;
    bit [39:0] total;
    if (burst == `MAR_BURST_FIXED) return (beats() + 7) / 8;
    if (burst == `MAR_BURST_WRAP) begin
      total = 40'(bytes_per_beat()) * 40'(beats());
      return addr % total == 0 ? 1 : 2;
    end
    byte_range(lowest, highest);
    return int'(highest >> 8) - int'(lowest >> 8) + 1;
  endfunction

  // Number the packet that carries a beat. INCR pieces follow the 256-byte windows, a WRAP
  // burst that starts off its boundary splits where it wraps, and FIXED takes eight beats a packet.
  static function int packet_of_beat(bit [39:0] start, bit [2:0] beat_size, bit [7:0] length,
                                     bit [1:0] kind, int beat);
    bit [39:0] bytes = 40'(1) << beat_size;
    bit [39:0] total = bytes * (40'(length) + 1);
    if (kind == `MAR_BURST_FIXED) return beat / 8;
    if (kind == `MAR_BURST_WRAP) begin
      if (start % total == 0) return 0;
      return start + 40'(beat) * bytes >= (start / total) * total + total ? 1 : 0;
    end
    if (beat == 0) return 0;
    return int'((((start & ~(bytes - 1)) + 40'(beat) * bytes) >> 8) - (start >> 8));
  endfunction

  function int packet_of(int beat);
    return packet_of_beat(addr, size, len, burst, beat);
  endfunction

  // Find a strobe low inside the active lanes of a beat
  function bit sparse();
    int lower;
    int upper;
    foreach (wstrb[beat]) begin
      beat_lanes(beat, lower, upper);
      for (int lane = lower; lane <= upper; lane++) if (!wstrb[beat][lane]) return 1;
    end
    return 0;
  endfunction

  function bit narrow_unaligned();
    return size < 4 && addr % 16 != 0;
  endfunction

  function string describe();
    return $sformatf("%s tile %0d id 0x%0h addr 0x%010h len %0d size %0d burst %0d lock %0d",
                     write ? "write" : "read", tile, id, addr, len, size, burst, lock);
  endfunction
endclass

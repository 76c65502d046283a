// Fabric reference model

class mar_write_record;
  int serial;
  int tile;
  bit [7:0] id;
  time issue;
  time done;
  mar_write_state_e state;
endclass

typedef struct {
  int record;
  longint sequence_number;
  bit [7:0] value;
} mar_byte_write_t;

typedef struct {
  bit [39:0] lowest;
  bit [39:0] highest;
} mar_range_t;

typedef struct {
  time start;
  time finish;
} mar_window_t;

typedef struct {
  mar_axi_txn txn;
  bit [39:0] addr;
  bit [7:0] len;
  bit [1:0] burst;
} mar_piece_t;

class mar_ref_model;
  int mesh_x;
  int mesh_y;
  int nodes;

  // Keep applied and pending copies of the registers
  bit [31:0] applied[64][bit [11:0]];
  bit [31:0] pending[64][bit [11:0]];
  bit change_pending[64];

  // Keep write histories per byte, keyed by {tile, address}
  mar_write_record records[int];
  mar_byte_write_t history[bit [47:0]][$];
  longint sequence_counter = 0;

  // Keep error ranges and isolation windows per tile. A memory with precise errors fails only
  // the beats that touch a range, in place of every beat of a 256-byte window that meets one.
  mar_range_t error_ranges[64][$];
  bit precise_errors[64];
  mar_window_t isolation[64][$];

  // Keep the m_axi pieces each memory is owed, keyed by {tile, write, m_axi ID}
  mar_piece_t pieces_owed[bit [22:0]][$];
  longint pieces_checked = 0;

  // Requests accepted before this time may be lost to a mesh reset
  time mesh_reset_cutoff = 0;

  function new(int mesh_x, int mesh_y);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    nodes = mesh_x * mesh_y;
    for (int tile = 0; tile < nodes; tile++) reset_registers(tile);
  endfunction

  // Reset the registers of one tile

  function void reset_registers(int tile);
    int x = tile % mesh_x;
    int y = tile / mesh_x;
    applied[tile].delete();
    applied[tile][`MAR_REG_ID] = `MAR_ID_VALUE;
    applied[tile][`MAR_REG_NODE] = (y << 8) | x;
    applied[tile][`MAR_REG_CTRL] = 32'h32;
    applied[tile][`MAR_REG_THRESH] = 32'(`MAR_THRESH_RESET);
    applied[tile][`MAR_REG_TILE_BASE_LO] = 0;
    applied[tile][`MAR_REG_TILE_BASE_HI] = 0;
    applied[tile][`MAR_REG_TILE_SHIFT] = 28;
    applied[tile][`MAR_REG_ILV_BASE_LO] = 0;
    applied[tile][`MAR_REG_ILV_BASE_HI] = 32'h80;
    applied[tile][`MAR_REG_ILV_SHIFT] = 32;
    applied[tile][`MAR_REG_ILV_TILES] = 32'hA31E_0500;
    applied[tile][`MAR_REG_QOS_CTRL] = 8;
    applied[tile][`MAR_REG_RD_REGULATOR] = 32'h0040_4000;
    applied[tile][`MAR_REG_WR_REGULATOR] = 32'h0040_4000;
    applied[tile][`MAR_REG_ERR_STATUS] = 0;
    applied[tile][`MAR_REG_ERR_ADDR_LO] = 0;
    applied[tile][`MAR_REG_ERR_ADDR_HI] = 0;
    applied[tile][`MAR_REG_ERR_INFO] = 0;
    applied[tile][`MAR_REG_IRQ_ENABLE] = 0;
    for (int dir = 0; dir < 4; dir++) applied[tile][`MAR_REG_LINK_CNT_NORTH+12'(4*dir)] = 0;
    applied[tile][`MAR_REG_LINK_STATUS] = 0;
    applied[tile][`MAR_REG_LINK_CTRL] = 32'(`MAR_LINK_FAIL_RESET);
    applied[tile][`MAR_REG_LINK_INJECT] = 0;
    pending[tile] = applied[tile];
    change_pending[tile] = 0;
  endfunction

  static function bit is_held(bit [11:0] offset);
    return offset inside {`MAR_REG_CTRL, `MAR_REG_TILE_BASE_LO, `MAR_REG_TILE_BASE_HI,
                          `MAR_REG_TILE_SHIFT, `MAR_REG_ILV_BASE_LO, `MAR_REG_ILV_BASE_HI,
                          `MAR_REG_ILV_SHIFT, `MAR_REG_ILV_TILES};
  endfunction

  static function bit is_read_only(bit [11:0] offset);
    return offset inside {`MAR_REG_ID, `MAR_REG_NODE, `MAR_REG_STATUS, `MAR_REG_ERR_ADDR_LO,
                          `MAR_REG_ERR_ADDR_HI, `MAR_REG_ERR_INFO}
        || (offset >= `MAR_REG_INJ_FLITS_REQ && offset <= `MAR_REG_LINK_STATUS);
  endfunction

  static function bit is_mapped(bit [11:0] offset);
    return is_held(offset) || is_read_only(offset)
        || offset inside {`MAR_REG_THRESH, `MAR_REG_QOS_CTRL, `MAR_REG_RD_REGULATOR,
                          `MAR_REG_WR_REGULATOR, `MAR_REG_ERR_STATUS, `MAR_REG_IRQ_ENABLE,
                          `MAR_REG_CNT_CTRL, `MAR_REG_LINK_CTRL, `MAR_REG_LINK_INJECT};
  endfunction

  static function bit [31:0] writable_mask(bit [11:0] offset);
    case (offset)
      `MAR_REG_CTRL: return 32'h33;
      `MAR_REG_THRESH: return (32'd1 << `MAR_THRESH_W) - 1;
      `MAR_REG_TILE_BASE_HI, `MAR_REG_ILV_BASE_HI: return 32'hFF;
      `MAR_REG_TILE_SHIFT, `MAR_REG_ILV_SHIFT: return 32'h3F;
      `MAR_REG_ILV_TILES: return 32'hFF3F_3F3F;
      `MAR_REG_QOS_CTRL: return 32'hF;
      `MAR_REG_RD_REGULATOR, `MAR_REG_WR_REGULATOR: return 32'h0FFF_FF01;
      `MAR_REG_IRQ_ENABLE: return 32'h3;
      `MAR_REG_LINK_CTRL: return 32'hF;
      `MAR_REG_LINK_INJECT: return 32'h1FF1_FF37;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Say whether ARM reads 1 in an access the given number of cycles after the access that set it
  static function bit inject_arm_reads(int cycles_after);
    return cycles_after inside {1, 2};
  endfunction

  // Give the neighbor behind a mesh output and its input direction, or -1 at the mesh edge
  function int neighbor(int tile, int dir, output int input_dir);
    int x = tile % mesh_x;
    int y = tile / mesh_x;
    input_dir = (dir + 2) % 4;
    case (dir)
      `MAR_DIR_NORTH: return y + 1 < mesh_y ? tile + mesh_x : -1;
      `MAR_DIR_EAST: return x + 1 < mesh_x ? tile + 1 : -1;
      `MAR_DIR_SOUTH: return y > 0 ? tile - mesh_x : -1;
      default: return x > 0 ? tile - 1 : -1;
    endcase
  endfunction

  // Tell the code that covers a forward word bit: 0 data, 1 control
  static function int code_of(int bit_index);
    return (bit_index >= 256 && bit_index <= 303) ? 1 : 0;
  endfunction

  // Predict the neighbor's link counts after one armed injection on otherwise clean links.
  // One flip, or one in each code, is one corrected word. Two in one code are one uncorrectable
  // word, which the receiver answers with one replay request.
  function void predict_injection(int tile, bit [31:0] value);
    int input_dir;
    int other = neighbor(tile, int'(value[5:4]), input_dir);
    int bit_a = int'(value[16:8]);
    int bit_b = int'(value[28:20]);
    int flips[$];
    bit [11:0] count_offset;
    if (value[1]) flips.push_back(bit_a);
    if (value[2]) flips.push_back(bit_b);
    if (flips.size() == 2 && bit_a == bit_b) flips.delete();
    if (other < 0 || flips.size() == 0) return;
    count_offset = `MAR_REG_LINK_CNT_NORTH + 12'(4 * input_dir);
    if (flips.size() == 2 && code_of(bit_a) == code_of(bit_b)) begin
      if (applied[other][count_offset][31:16] != 16'hFFFF) applied[other][count_offset] += 32'h1_0000;
    end else begin
      if (applied[other][count_offset][15:0] != 16'hFFFF) applied[other][count_offset] += 32'h1;
    end
  endfunction

  // Apply one APB write and return the expected PSLVERR. Pass arm_reads_one for a write whose
  // access falls while ARM of LINK_INJECT still reads 1.
  function bit register_write(int tile, bit [11:0] offset, bit [31:0] data, bit [3:0] strobe,
                              bit arm_reads_one = 0);
    bit [31:0] lanes;
    bit [31:0] old_value;
    bit [31:0] new_value;
    for (int lane = 0; lane < 4; lane++) lanes[lane*8+:8] = {8{strobe[lane]}};
    if (!is_mapped(offset) || is_read_only(offset)) return 1;
    if (offset == `MAR_REG_CNT_CTRL) begin
      if (strobe[0] && data[0])
        for (int dir = 0; dir < 4; dir++) applied[tile][`MAR_REG_LINK_CNT_NORTH+12'(4*dir)] = 0;
      return 0;
    end
    if (offset == `MAR_REG_ERR_STATUS) begin
      if (strobe[0] && data[0]) begin
        applied[tile][`MAR_REG_ERR_STATUS] = 0;
      end
      return 0;
    end
    old_value = is_held(offset) ? pending[tile][offset] : applied[tile][offset];
    new_value = ((old_value & ~lanes) | (data & lanes)) & writable_mask(offset);

    // Refuse the values the map ignores
    if (offset == `MAR_REG_CTRL && new_value[1:0] == 2'd3) return 1;
    if ((offset == `MAR_REG_TILE_SHIFT || offset == `MAR_REG_ILV_SHIFT) && (data & lanes & ~writable_mask(offset)) != 0) return 1;
    if (offset == `MAR_REG_TILE_SHIFT && (new_value < 12 || new_value > 33)) return 1;
    if (offset == `MAR_REG_ILV_SHIFT && (new_value < 14 || new_value > 39)) return 1;
    if (offset == `MAR_REG_ILV_TILES && new_value[31:30] == 2'd3) return 1;
    if (offset == `MAR_REG_THRESH && new_value > 32'(`MAR_THRESH_MAX)) new_value = 32'(`MAR_THRESH_MAX);
    if (offset == `MAR_REG_LINK_CTRL && new_value[3:0] == 0) return 1;
    if (offset == `MAR_REG_LINK_INJECT) begin
      if (arm_reads_one || new_value[16:8] > 313 || new_value[28:20] > 313) return 1;
      if (new_value[0]) predict_injection(tile, new_value);
      new_value[0] = 0;
    end

    if (is_held(offset)) begin
      pending[tile][offset] = new_value;
      change_pending[tile] = 1;
    end else begin
      applied[tile][offset] = new_value;
    end
    return 0;
  endfunction

  // Predict a read, returning 0 when the value is live
  function bit register_expected(int tile, bit [11:0] offset, output bit [31:0] value,
                                 output bit expect_error);
    expect_error = !is_mapped(offset);
    value = 0;
    if (expect_error) return 1;
    if (offset == `MAR_REG_CNT_CTRL) return 1;
    if (offset == `MAR_REG_STATUS) return 0;
    if (offset >= `MAR_REG_ERR_STATUS && offset <= `MAR_REG_ERR_INFO) return 0;
    if (offset >= `MAR_REG_INJ_FLITS_REQ && offset <= `MAR_REG_EJ_PKTS_RSP) return 0;
    value = is_held(offset) ? pending[tile][offset] : applied[tile][offset];
    return 1;
  endfunction

  // Take the held values once the change has applied
  function void apply_pending(int tile);
    foreach (pending[tile][offset]) if (is_held(offset)) applied[tile][offset] = pending[tile][offset];
    change_pending[tile] = 0;
  endfunction

  function int mode(int tile);
    return int'(applied[tile][`MAR_REG_CTRL][1:0]);
  endfunction

  // Decode addresses

  // Check a tile index from ILV_TILES or an m_axi ID
  function int node_from_wide_index(int index);
    if (index >= nodes) return -2;
    return index;
  endfunction

  function int decode(int tile, bit [39:0] address);
    bit [31:0] control = applied[tile][`MAR_REG_CTRL];
    bit [39:0] ilv_base = {applied[tile][`MAR_REG_ILV_BASE_HI][7:0], applied[tile][`MAR_REG_ILV_BASE_LO]};
    bit [39:0] tile_base = {applied[tile][`MAR_REG_TILE_BASE_HI][7:0], applied[tile][`MAR_REG_TILE_BASE_LO]};
    int ilv_shift = int'(applied[tile][`MAR_REG_ILV_SHIFT][5:0]);
    int tile_shift = int'(applied[tile][`MAR_REG_TILE_SHIFT][5:0]);
    bit [31:0] ilv_tiles = applied[tile][`MAR_REG_ILV_TILES];
    int index;
    if (control[5] && (address >> ilv_shift) == (ilv_base >> ilv_shift)) begin
      case (ilv_tiles[31:30])
        2'd0: index = int'(ilv_tiles[5:0]);
        2'd1: index = address[12] ? int'(ilv_tiles[13:8]) : int'(ilv_tiles[5:0]);
        default: index = int'(ilv_tiles[8*address[13:12]+:6]);
      endcase
      return node_from_wide_index(index);
    end
    if (control[4] && (address >> (tile_shift + 6)) == (tile_base >> (tile_shift + 6))) begin
      index = int'((address >> tile_shift) & 40'h3F);
      if (index < nodes) return index;
    end
    return -1;
  endfunction

  // Place an offset in a tile's default aperture
  static function bit [39:0] tile_address(int tile, bit [39:0] offset);
    return (40'(tile) << 28) | (offset & 40'h0FFF_FFFF);
  endfunction

  function bit in_error_range(int tile, bit [39:0] address);
    foreach (error_ranges[tile][index])
      if (address >= error_ranges[tile][index].lowest && address <= error_ranges[tile][index].highest)
        return 1;
    return 0;
  endfunction

  function bit window_has_error(int tile, bit [39:0] address);
    bit [39:0] window = address & ~40'hFF;
    foreach (error_ranges[tile][index])
      if (error_ranges[tile][index].lowest <= window + 255 && error_ranges[tile][index].highest >= window)
        return 1;
    return 0;
  endfunction

  function bit overlaps_isolation(int tile, time start, time finish);
    foreach (isolation[tile][index])
      if (isolation[tile][index].start <= finish && (isolation[tile][index].finish == 0 ||
                                                     isolation[tile][index].finish >= start))
        return 1;
    return 0;
  endfunction

  function bit beat_has_error(int tile, mar_axi_txn txn, int beat);
    int lower;
    int upper;
    txn.beat_lanes(beat, lower, upper);
    for (int lane = lower; lane <= upper; lane++) if (in_error_range(tile, txn.lane_address(beat, lane))) return 1;
    return 0;
  endfunction

  // Find an error beat in the packet that carries a beat
  function bit packet_has_error(int tile, mar_axi_txn txn, int beat);
    int packet = txn.packet_of(beat);
    for (int other = 0; other < txn.beats(); other++)
      if (txn.packet_of(other) == packet && beat_has_error(tile, txn, other)) return 1;
    return 0;
  endfunction

  // Predict responses

  function bit [1:0] expected_beat_resp(mar_axi_txn txn, int beat);
    if (txn.dest < 0) return `MAR_RESP_DECERR;
    if (precise_errors[txn.dest] ? packet_has_error(txn.dest, txn, beat)
                                 : window_has_error(txn.dest, txn.beat_address(beat)))
      return `MAR_RESP_SLVERR;
    return txn.lock ? `MAR_RESP_EXOKAY : `MAR_RESP_OKAY;
  endfunction

  function bit [1:0] expected_write_resp(mar_axi_txn txn);
    bit [1:0] worst = txn.lock && !txn.exclusive_fails ? `MAR_RESP_EXOKAY : `MAR_RESP_OKAY;
    if (txn.dest < 0) return `MAR_RESP_DECERR;
    for (int beat = 0; beat < txn.beats(); beat++)
      if (expected_beat_resp(txn, beat) == `MAR_RESP_SLVERR) worst = `MAR_RESP_SLVERR;
    return worst;
  endfunction

  // Count the data flits of one packet of a burst: one per beat for FIXED, else one per 32-byte word touched
  function int packet_data_flits(mar_axi_txn txn, int packet);
    bit words[bit [39:0]];
    int count = 0;
    for (int beat = 0; beat < txn.beats(); beat++) begin
      if (txn.packet_of(beat) != packet) continue;
      count++;
      words[txn.beat_address(beat) >> 5] = 1;
    end
    return txn.burst == `MAR_BURST_FIXED ? count : words.size();
  endfunction

  // Find an error response among the beats of one packet of a read
  function bit packet_answers_error(mar_axi_txn txn, int packet);
    for (int beat = 0; beat < txn.beats(); beat++)
      if (txn.packet_of(beat) == packet && expected_beat_resp(txn, beat) inside {`MAR_RESP_SLVERR, `MAR_RESP_DECERR})
        return 1;
    return 0;
  endfunction

  // Add a finished transaction's packets to the link counters of its two nodes, in the order of the
  // counter registers from INJ_FLITS_REQ to EJ_PKTS_RSP. A read response of two or more data flits
  // has no head flit, and one of one data flit or with an error keeps it.
  function void predict_counters(mar_axi_txn txn, ref longint counts[64][8]);
    int target = txn.dest >= 0 ? txn.dest : txn.tile;
    int request_flits;
    int response_flits;
    int data_flits;
    for (int packet = 0; packet < txn.packets(); packet++) begin
      data_flits = packet_data_flits(txn, packet);
      if (txn.write) begin
        request_flits = 1 + (txn.dest < 0 ? 0 : data_flits);
        response_flits = 1;
      end else begin
        request_flits = 1;
        if (packet_answers_error(txn, packet)) response_flits = 1;
        else response_flits = data_flits == 1 ? 2 : data_flits;
      end
      counts[txn.tile][0] += request_flits;
      counts[txn.tile][4] += 1;
      counts[target][2] += request_flits;
      counts[target][6] += 1;
      counts[target][1] += response_flits;
      counts[target][5] += 1;
      counts[txn.tile][3] += response_flits;
      counts[txn.tile][7] += 1;
    end
  endfunction

  static function bit [7:0] initial_byte(int tile, bit [39:0] address);
    bit [63:0] hash;
    hash = {24'd0, address} * 64'h9E37_79B9_7F4A_7C15 + 64'(tile + 1) * 64'hBF58_476D_1CE4_E5B9;
    return hash[63:56] ^ hash[39:32];
  endfunction

  // Record writes

  function void write_issued(mar_axi_txn txn);
    mar_write_record record;
    mar_byte_write_t entry;
    int lower;
    int upper;
    bit [39:0] address;
    txn.dest = decode(txn.tile, txn.addr);
    txn.expected_resp = expected_write_resp(txn);
    if (txn.dest < 0) return;
    record = new();
    record.serial = txn.serial;
    record.tile = txn.tile;
    record.id = txn.id;
    record.issue = txn.issue_time;
    record.done = 0;
    record.state = txn.lock ? WRITE_MAYBE : WRITE_PENDING;
    records[txn.serial] = record;
    expect_pieces(txn);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      txn.beat_lanes(beat, lower, upper);
      for (int lane = lower; lane <= upper; lane++) begin
        if (!txn.wstrb[beat][lane]) continue;
        address = txn.lane_address(beat, lane);
        if (precise_errors[txn.dest] ? in_error_range(txn.dest, address) : window_has_error(txn.dest, address))
          continue;
        entry.record = txn.serial;
        entry.sequence_number = sequence_counter++;
        entry.value = txn.wdata[beat][lane*8+:8];
        history[{8'(txn.dest), address}].push_back(entry);
      end
    end
  endfunction

  function void read_issued(mar_axi_txn txn);
    txn.dest = decode(txn.tile, txn.addr);
    txn.expected_resp = txn.dest < 0 ? `MAR_RESP_DECERR : expected_beat_resp(txn, 0);
    if (txn.dest >= 0) expect_pieces(txn);
  endfunction

  // Check the pieces at m_axi

  function bit [22:0] piece_key(int tile, bit write, bit [13:0] id);
    return {8'(tile), write, id};
  endfunction

  // Queue the pieces of a burst for its memory, one for each packet
  function void expect_pieces(mar_axi_txn txn);
    mar_piece_t piece;
    bit [22:0] key = piece_key(txn.dest, txn.write, {6'(txn.tile), txn.id});
    int beat = 0;
    while (beat < txn.beats()) begin
      int first = beat;
      while (beat < txn.beats() && txn.packet_of(beat) == txn.packet_of(first)) beat++;
      piece.txn = txn;
      piece.addr = txn.beat_address(first);
      piece.len = 8'(beat - first - 1);
      piece.burst = txn.burst == `MAR_BURST_FIXED ? `MAR_BURST_FIXED : `MAR_BURST_INCR;
      pieces_owed[key].push_back(piece);
    end
  endfunction

  // A piece may go missing when its transaction was abandoned, or its target isolated before
  // the answer
  function bit piece_may_vanish(mar_piece_t piece);
    mar_axi_txn txn = piece.txn;
    return txn.abandoned || txn.issue_time < mesh_reset_cutoff ||
        overlaps_isolation(txn.dest, txn.issue_time, txn.done ? txn.done_time : $time);
  endfunction

  function string piece_text(bit [39:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst, bit lock,
                             bit [3:0] cache, bit [2:0] prot, bit [3:0] qos, bit [3:0] region);
    return $sformatf("0x%010h len %0d size %0d burst %0d lock %0d cache %0d prot %0d qos %0d region %0d", addr, len,
                     size, burst, lock, cache, prot, qos, region);
  endfunction

  // Match a request taken by a memory with the oldest piece owed for its ID. Older pieces that
  // may have vanished are passed over.
  function void piece_taken(int tile, bit write, bit [13:0] id, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                            bit [1:0] burst, bit lock, bit [3:0] cache, bit [2:0] prot, bit [3:0] qos,
                            bit [3:0] region);
    bit [22:0] key = piece_key(tile, write, id);
    string seen = piece_text(addr, len, size, burst, lock, cache, prot, qos, region);
    pieces_checked++;
    if (!pieces_owed.exists(key) || pieces_owed[key].size() == 0) begin
      mar_log::error($sformatf("tile %0d m_axi %s ID 0x%04h %s: no request of that ID owes a piece here", tile,
                               write ? "AW" : "AR", id, seen));
      return;
    end
    foreach (pieces_owed[key][index]) begin
      mar_piece_t piece = pieces_owed[key][index];
      mar_axi_txn txn = piece.txn;
      string expected = piece_text(piece.addr, piece.len, txn.size, piece.burst, txn.lock, txn.cache, txn.prot,
                                   txn.qos, txn.region);
      if (expected == seen) begin
        for (int skipped = 0; skipped <= index; skipped++) void'(pieces_owed[key].pop_front());
        return;
      end
      if (!piece_may_vanish(piece)) begin
        mar_log::error($sformatf("tile %0d m_axi %s ID 0x%04h: %s, expected the next piece of %s: %s", tile,
                                 write ? "AW" : "AR", id, seen, txn.describe(), expected));
        for (int skipped = 0; skipped <= index; skipped++) void'(pieces_owed[key].pop_front());
        return;
      end
    end
    mar_log::error($sformatf("tile %0d m_axi %s ID 0x%04h %s matches no piece owed", tile, write ? "AW" : "AR", id,
                             seen));
  endfunction

  // Report pieces of answered transactions that never reached their memory
  function void check_pieces_done();
    int reported = 0;
    foreach (pieces_owed[key])
      foreach (pieces_owed[key][index]) begin
        mar_piece_t piece = pieces_owed[key][index];
        if (piece_may_vanish(piece) || piece.txn.dest < 0) continue;
        if (reported++ < 8)
          mar_log::error($sformatf("%s: the piece at 0x%010h len %0d never reached tile %0d", piece.txn.describe(),
                                   piece.addr, piece.len, piece.txn.dest));
      end
  endfunction

  function void write_done(mar_axi_txn txn, bit loose);
    if (!records.exists(txn.serial)) return;
    records[txn.serial].done = txn.done_time;
    if (txn.abandoned || (loose && txn.bresp == `MAR_RESP_SLVERR)) records[txn.serial].state = WRITE_MAYBE;
    else if (txn.lock && txn.bresp == `MAR_RESP_OKAY) records[txn.serial].state = WRITE_DROPPED;
    else records[txn.serial].state = WRITE_APPLIED;
  endfunction

  // Mark a write that will never be answered
  function void write_abandoned(mar_axi_txn txn);
    if (!records.exists(txn.serial)) return;
    records[txn.serial].state = WRITE_MAYBE;
    records[txn.serial].done = 0;
  endfunction

  // Decide whether a later write surely replaced an earlier one by a time
  function bit replaced_before(mar_byte_write_t earlier, mar_byte_write_t later, time cutoff);
    mar_write_record first = records[earlier.record];
    mar_write_record second = records[later.record];
    if (second.state != WRITE_APPLIED || second.done == 0 || second.done >= cutoff) return 0;
    if (first.done != 0 && first.done < second.issue) return 1;
    if (first.tile == second.tile && first.id == second.id &&
        earlier.sequence_number < later.sequence_number)
      return 1;
    return 0;
  endfunction

  // List the values a byte may hold during a read
  function void possible_values(int tile, bit [39:0] address, time start, time finish,
                                ref bit [7:0] values[$]);
    bit [47:0] key = {8'(tile), address};
    bit initial_live = 1;
    bit live;
    values.delete();
    if (history.exists(key)) begin
      foreach (history[key][index]) begin
        mar_write_record record = records[history[key][index].record];
        if (record.state == WRITE_APPLIED && record.done != 0 && record.done < start) initial_live = 0;
        if (record.issue >= finish) continue;
        if (record.state == WRITE_DROPPED) continue;
        live = 1;
        foreach (history[key][other])
          if (other != index && replaced_before(history[key][index], history[key][other], start))
            live = 0;
        if (live) values.push_back(history[key][index].value);
      end
    end
    if (initial_live) values.push_back(initial_byte(tile, address));
  endfunction

  // Check a completed read

  function void check_read(mar_axi_txn txn, bit loose);
    int lower;
    int upper;
    bit [39:0] address;
    bit [7:0] values[$];
    bit [7:0] seen;
    bit [1:0] expected;
    bit found;
    int reported = 0;
    for (int beat = 0; beat < txn.beats(); beat++) begin
      expected = expected_beat_resp(txn, beat);
      if (txn.rresp[beat] != expected && !(loose && txn.rresp[beat] == `MAR_RESP_SLVERR)) begin
        mar_log::error($sformatf("%s: beat %0d RRESP %0d, expected %0d", txn.describe(), beat,
                                 txn.rresp[beat], expected));
        return;
      end
      txn.beat_lanes(beat, lower, upper);
      for (int lane = lower; lane <= upper; lane++) begin
        seen = txn.rdata[beat][lane*8+:8];
        if (txn.rresp[beat][1]) begin
          if (seen != 0 && reported++ < 4)
            mar_log::error($sformatf("%s: beat %0d lane %0d carries 0x%02h with an error response",
                                     txn.describe(), beat, lane, seen));
          continue;
        end
        address = txn.lane_address(beat, lane);
        possible_values(txn.dest, address, txn.issue_time, txn.done_time, values);
        found = 0;
        foreach (values[index]) if (values[index] == seen) found = 1;
        if (!found && reported++ < 4)
          mar_log::error($sformatf("%s: beat %0d byte 0x%010h read 0x%02h, allowed %p",
                                   txn.describe(), beat, address, seen, values));
      end
    end
  endfunction

  function void check_write(mar_axi_txn txn, bit loose);
    if (txn.bresp == txn.expected_resp) return;
    if (loose && txn.bresp == `MAR_RESP_SLVERR) return;
    if (txn.lock && txn.bresp == `MAR_RESP_OKAY && txn.expected_resp == `MAR_RESP_EXOKAY && loose) return;
    mar_log::error($sformatf("%s: BRESP %0d, expected %0d", txn.describe(), txn.bresp,
                             txn.expected_resp));
  endfunction
endclass

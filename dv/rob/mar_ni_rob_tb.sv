// Reorder buffer testbench

`timescale 1ns / 1ps
`include "mar_defs.vh"

module mar_ni_rob_tb;

  localparam int SLOTS = `MAR_ROB_SLOTS;
  localparam int WATCHDOG_CYCLES = 400000;

  // Beat the AXI port must show, in issue order per ID
  typedef struct {
    logic [127:0] data;
    logic [15:0] lanes;
    logic [1:0] resp;
    bit last;
    bit packet_end;
    int entry;
  } beat_t;

  // Packet as the network returns it
  class Packet;
    int id;
    int rid;
    int entry;
    int slot;
    int flits;
    int beats;
    int pkt_num;
    bit write;
    logic [1:0] resp;
    logic [255:0] word[8];
    int sent;
    int hold;
    int gap;
    int lane;
    bit parked;
    bit head_bit[$];
    bit tail_bit[$];
    logic [`MAR_FLIT_W-1:0] flit[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tile_isolated = 1'b0;
  logic s_flit_valid = 1'b0;
  logic s_flit_lane = 1'b0;
  logic s_flit_head = 1'b0;
  logic s_flit_tail = 1'b0;
  logic [`MAR_FLIT_W-1:0] s_flit_data = '0;
  logic s_credit_valid;
  logic s_credit_lane;
  logic [`MAR_AXI_ID_W-1:0] s_axi_bid;
  logic [`MAR_RESP_W-1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b1;
  logic [`MAR_AXI_ID_W-1:0] s_axi_rid;
  logic [`MAR_AXI_DATA_W-1:0] s_axi_rdata;
  logic [`MAR_RESP_W-1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b1;
  logic rd_issue_valid = 1'b0;
  logic [`MAR_FLITS_W-1:0] rd_issue_slots = '0;
  logic [`MAR_RID_W-1:0] rd_issue_rid = '0;
  logic [`MAR_AXI_ID_W-1:0] rd_issue_id = '0;
  logic [`MAR_OST_W-1:0] rd_issue_entry = '0;
  logic [7:0] rd_issue_addr = '0;
  logic [`MAR_LEN_W-1:0] rd_issue_len = '0;
  logic [`MAR_SIZE_W-1:0] rd_issue_size = '0;
  logic rd_issue_fixed = 1'b0;
  logic rd_issue_last = 1'b0;
  logic [`MAR_FLITS_W-1:0] rd_want_slots = '0;
  logic [`MAR_FLITS_W-1:0] rob_slot_run;
  logic rob_handle_ready;
  logic [`MAR_ROB_SLOT_W-1:0] rob_next_handle;
  logic rsp_land_valid;
  logic rsp_land_write;
  logic [`MAR_OST_W-1:0] rsp_land_entry;
  logic [`MAR_RESP_W-1:0] rsp_land_resp;
  logic rd_release_valid;
  logic [`MAR_OST_W-1:0] rd_release_entry;
  logic s_b_valid = 1'b0;
  logic [`MAR_AXI_ID_W-1:0] s_b_id = '0;
  logic [`MAR_RESP_W-1:0] s_b_resp = '0;
  logic s_b_ready;

  mar_ni_rob dut (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .s_flit_valid(s_flit_valid),
      .s_flit_lane(s_flit_lane),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(s_credit_valid),
      .s_credit_lane(s_credit_lane),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_slots(rd_issue_slots),
      .rd_issue_rid(rd_issue_rid),
      .rd_issue_id(rd_issue_id),
      .rd_issue_entry(rd_issue_entry),
      .rd_issue_addr(rd_issue_addr),
      .rd_issue_len(rd_issue_len),
      .rd_issue_size(rd_issue_size),
      .rd_issue_fixed(rd_issue_fixed),
      .rd_issue_last(rd_issue_last),
      .rd_want_slots(rd_want_slots),
      .rob_slot_run(rob_slot_run),
      .rob_handle_ready(rob_handle_ready),
      .rob_next_handle(rob_next_handle),
      .rsp_land_valid(rsp_land_valid),
      .rsp_land_write(rsp_land_write),
      .rsp_land_entry(rsp_land_entry),
      .rsp_land_resp(rsp_land_resp),
      .rd_release_valid(rd_release_valid),
      .rd_release_entry(rd_release_entry),
      .s_b_valid(s_b_valid),
      .s_b_id(s_b_id),
      .s_b_resp(s_b_resp),
      .s_b_ready(s_b_ready)
  );

  always #1.176 clk = ~clk;

  // Scoreboard state
  beat_t expected[256][$];
  Packet pool[$];
  Packet lane_packet[2];
  int credits[2];
  int landings_expected[string];
  int releases_expected[32];
  int releases_seen[32];
  int open_id;
  int errors;
  int test_errors;
  int passed;
  int failed;
  longint cycle;
  int beats_seen;
  longint last_beat_cycle;
  bit in_order_delivery;
  bit reverse_delivery;
  bit network_paused;
  int hold_max;
  int rready_percent;
  int next_entry;
  bit decode_error_reads;
  int park_id;
  longint offer_cycle;
  longint issue_cycle;
  bit one_lane;
  int lane_mode;
  int last_lane;
  int gap_max;
  int exokay_percent;
  int lane_of_next;
  int gap_fixed;
  longint land_cycles[$];
  logic [1:0] land_codes[$];
  longint beat_cycles[$];
  longint pop_cycles[$];

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  function automatic void report_error(string text);
    errors++;
    test_errors++;
    if (test_errors <= 10) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  // Address of beat n of a burst, by the AXI rules
  function automatic longint beat_address(longint start, int size, int len, int burst, int n);
    longint bytes = 1 << size;
    longint aligned = (start / bytes) * bytes;
    longint total = bytes * (len + 1);
    longint lower;
    longint address;
    if (burst == 0) return start;
    if (n == 0) return start;
    address = aligned + n * bytes;
    if (burst == 2) begin
      lower = (start / total) * total;
      if (address >= lower + total) address = address - total;
    end
    return address;
  endfunction

  // Byte lanes of one beat on the 16-byte bus
  function automatic logic [15:0] beat_lanes(longint start, int size, int n, longint address);
    longint bytes = 1 << size;
    int low;
    int high;
    logic [15:0] lanes = '0;
    if (n == 0) begin
      low  = int'(start % 16);
      high = int'(((start / bytes) * bytes + bytes - 1) % 16);
    end else begin
      low  = int'(address % 16);
      high = low + int'(bytes) - 1;
    end
    for (int k = low; k <= high; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  // Issue one AXI read as packets and queue its expected beats
  task automatic issue_read(int id, longint start, int size, int len, int burst, int error_piece);
    longint address[$];
    logic [15:0] lanes[$];
    int piece_first[$];
    int entry = next_entry;
    next_entry = (next_entry + 1) % 32;
    for (int n = 0; n <= len; n++) begin
      address.push_back(beat_address(start, size, len, burst, n));
      lanes.push_back(beat_lanes(start, size, n, address[n]));
    end

    // Cut pieces at window changes, wrap points and eight FIXED beats
    piece_first.push_back(0);
    for (int n = 1; n <= len; n++) begin
      int first = piece_first[$];
      bit cut;
      if (burst == 0) cut = (n - first) == 8;
      else cut = (address[n] / 256 != address[n-1] / 256) || (address[n] < address[n-1]);
      if (cut) piece_first.push_back(n);
    end

    for (int p = 0; p < piece_first.size(); p++) begin
      int first = piece_first[p];
      int stop = (p + 1 < piece_first.size()) ? piece_first[p+1] : len + 1;
      Packet packet = new();
      longint word_address[$];
      int flit_of_beat[$];

      // Count words by the one flit rule
      for (int n = first; n < stop; n++) begin
        longint word = address[n] / 32;
        if (burst == 0) begin
          word_address.push_back(word);
          flit_of_beat.push_back(n - first);
        end else begin
          if (word_address.size() == 0 || word_address[$] != word) word_address.push_back(word);
          flit_of_beat.push_back(word_address.size() - 1);
        end
      end

      packet.id = id;
      packet.rid = id % `MAR_REMAP_ENTRIES;
      packet.entry = entry;
      packet.flits = word_address.size();
      packet.beats = stop - first;
      packet.write = 0;
      packet.resp = (p == error_piece) ? ((($urandom % 2) == 0) ? 2'b10 : 2'b11) : 2'b00;
      if (packet.resp == 2'b00 && int'($urandom % 100) < exokay_percent) packet.resp = 2'b01;
      if (decode_error_reads) packet.resp = 2'b11;
      packet.pkt_num = int'($urandom % 64);
      packet.parked = id == park_id;
      packet.sent   = 0;
      packet.hold   = (hold_max > 0) ? int'($urandom % hold_max) : 0;
      packet.gap    = (gap_max > 0) ? int'($urandom % (gap_max + 1)) : gap_fixed;
      packet.lane   = lane_of_next;
      for (int f = 0; f < 8; f++) begin
        packet.word[f] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
      end

      // Wait for slots and a handle, then reserve them; a decode error reserves no slot
      begin
        int slots = decode_error_reads ? 0 : packet.flits;
        rd_want_slots = slots[`MAR_FLITS_W-1:0];
        offer_cycle   = cycle;
        while (rob_slot_run < slots || !rob_handle_ready) @(negedge clk);
        issue_cycle = cycle;
        packet.slot = rob_next_handle;
        rd_issue_valid = 1'b1;
        rd_issue_slots = slots[`MAR_FLITS_W-1:0];
      end
      rd_issue_rid = packet.rid[`MAR_RID_W-1:0];
      rd_issue_id = id[`MAR_AXI_ID_W-1:0];
      rd_issue_entry = entry[`MAR_OST_W-1:0];
      rd_issue_addr = address[first][7:0];
      rd_issue_len = (stop - first - 1);
      rd_issue_size = size[`MAR_SIZE_W-1:0];
      rd_issue_fixed = burst == 0;
      rd_issue_last = p == piece_first.size() - 1;
      @(negedge clk);
      rd_issue_valid = 1'b0;
      rd_want_slots  = '0;

      // Expected beats
      for (int n = first; n < stop; n++) begin
        beat_t beat;
        logic [255:0] word = packet.word[flit_of_beat[n-first]];
        beat.data  = address[n][4] ? word[255:128] : word[127:0];
        beat.lanes = lanes[n];
        beat.resp  = packet.resp;
        if (packet.resp[1]) beat.data = '0;
        beat.last = n == len;
        beat.packet_end = n == stop - 1;
        beat.entry = entry;
        expected[id].push_back(beat);
      end
      releases_expected[entry]++;
      landings_expected[$sformatf("r%0d_%0d", entry, packet.resp)]++;

      build_flits(packet);
      if (reverse_delivery) pool.push_front(packet);
      else pool.push_back(packet);
    end
  endtask

  // Router fields with random routing content and the given header bit
  function automatic logic [`MAR_STRB_W-1:0] router_fields(bit header);
    logic [`MAR_FLIT_W-1:0] flit = '0;
    flit[`MAR_F_STRB] = $urandom;
    flit[`MAR_RT_HEADER] = header;
    return flit[`MAR_F_STRB];
  endfunction

  // Reorder fields, as at the bottom of a header
  function automatic logic [`MAR_H_ORDER_W-1:0] reorder_fields(Packet packet);
    logic [`MAR_DATA_W-1:0] header = '0;
    header[`MAR_H_FLITS] = packet.flits[`MAR_FLITS_W-1:0];
    header[`MAR_H_RESP] = packet.resp;
    header[`MAR_H_TAG] = {packet.slot[`MAR_ROB_SLOT_W-1:0], packet.entry[`MAR_OST_W-1:0]};
    header[`MAR_H_RID] = packet.rid[`MAR_RID_W-1:0];
    header[`MAR_H_TYPE] = packet.write ? `MAR_PKT_WR_RSP : `MAR_PKT_RD_RSP;
    header[`MAR_H_PKT_NUM] = packet.pkt_num[`MAR_PKT_NUM_W-1:0];
    return header[`MAR_H_ORDER_W-1:0];
  endfunction

  // Form the flits of a response in the packet format
  // A read of two or more data flits has no head flit and its reorder fields ride in the
  // strobe field of its second flit. Other responses keep a head flit with a header.
  function automatic void build_flits(Packet packet);
    logic [`MAR_FLIT_W-1:0] flit;
    packet.flit.delete();
    packet.head_bit.delete();
    packet.tail_bit.delete();
    if (packet.write || packet.resp[1] || packet.flits < 2) begin
      flit = '0;
      flit[`MAR_H_ORDER_W-1:0] = reorder_fields(packet);
      flit[`MAR_H_SRC_Y] = $urandom;
      flit[`MAR_H_LANE] = $urandom;
      flit[`MAR_H_AXI_ID] = packet.id[`MAR_AXI_ID_W-1:0];
      flit[`MAR_F_STRB] = router_fields(1'b1);
      packet.flit.push_back(flit);
      packet.head_bit.push_back(1'b1);
      packet.tail_bit.push_back(packet.write || packet.resp[1] || packet.flits == 0);
      if (!(packet.write || packet.resp[1]) && packet.flits == 1) begin
        flit = '0;
        flit[`MAR_F_DATA] = packet.word[0];
        packet.flit.push_back(flit);
        packet.head_bit.push_back(1'b0);
        packet.tail_bit.push_back(1'b1);
      end
    end else begin
      for (int f = 0; f < packet.flits; f++) begin
        flit = '0;
        flit[`MAR_F_DATA] = packet.word[f];
        if (f == 0) flit[`MAR_F_STRB] = router_fields(1'b0);
        if (f == 1) flit[`MAR_F_STRB] = reorder_fields(packet);
        packet.flit.push_back(flit);
        packet.head_bit.push_back(f == 0);
        packet.tail_bit.push_back(f == packet.flits - 1);
      end
    end
  endfunction

  // Return a write response for an entry
  task automatic issue_write_response(int entry, logic [1:0] resp);
    Packet packet = new();
    packet.write = 1;
    packet.entry = entry;
    packet.resp  = resp;
    packet.flits = 0;
    packet.id    = int'($urandom % 256);
    packet.rid   = int'($urandom % `MAR_REMAP_ENTRIES);
    packet.slot  = int'($urandom % SLOTS);
    packet.sent  = 0;
    packet.hold  = 0;
    packet.gap   = 0;
    packet.lane  = lane_of_next;
    build_flits(packet);
    landings_expected[$sformatf("w%0d_%0d", entry, resp)]++;
    pool.push_back(packet);
  endtask

  // Network: deliver pooled packets in random order, flits of the two lanes interleaved
  // Lane mode 0 picks a lane at random each cycle, 1 alternates lanes flit by flit and 2
  // finishes each packet before it turns to the other lane.
  always @(negedge clk) begin
    int candidates[$];
    int lane;
    Packet packet;
    s_flit_valid = 1'b0;
    candidates.delete();
    if (rst_n && !network_paused) begin
      for (int l = 0; l < (one_lane ? 1 : 2); l++) begin
        int unparked[$];
        unparked.delete();
        foreach (pool[i])
        if (!pool[i].parked && (pool[i].lane < 0 || pool[i].lane == l)) unparked.push_back(i);
        if (lane_packet[l] == null && unparked.size() > 0) begin
          int pick;
          pick = in_order_delivery ? unparked[0] : unparked[$urandom%unparked.size()];
          if (pool[pick].hold > 0) begin
            pool[pick].hold--;
          end else begin
            lane_packet[l] = pool[pick];
            pool.delete(pick);
          end
        end

        // Hold back the second flit for the packet's gap
        if (lane_packet[l] != null && lane_packet[l].sent == 1 && lane_packet[l].gap > 0) begin
          lane_packet[l].gap--;
        end else if (lane_packet[l] != null && credits[l] > 0) begin
          candidates.push_back(l);
        end
      end
      if (candidates.size() > 0) begin
        if (candidates.size() == 1) lane = candidates[0];
        else if (lane_mode == 1) lane = 1 - last_lane;
        else if (lane_mode == 2)
          lane = (lane_packet[last_lane].sent > 0) ? last_lane : 1 - last_lane;
        else lane = candidates[$urandom%candidates.size()];
        packet = lane_packet[lane];
        s_flit_valid = 1'b1;
        s_flit_lane = lane[0];
        s_flit_head = packet.head_bit[packet.sent];
        s_flit_tail = packet.tail_bit[packet.sent];
        s_flit_data = packet.flit[packet.sent];
        credits[lane]--;
        packet.sent++;
        last_lane = lane;
        if (s_flit_tail) lane_packet[lane] = null;
      end
    end
  end

  // Slots in use must grow by exactly what each issue reserves
  int used_expected;
  always @(posedge clk) begin
    int freed;
    freed = int'(dut.u_alloc.return_valid[0]) + int'(dut.u_alloc.return_valid[1]);
    if (!rst_n) begin
      used_expected <= 0;
    end else begin
      if (slots_used() != used_expected)
        report_error($sformatf("%0d slots in use, %0d reserved", slots_used(), used_expected));
      used_expected <= used_expected - freed + (rd_issue_valid ? (decode_error_reads ? 0 : int'(rd_issue_slots)) : 0);
      if (rd_issue_valid && decode_error_reads && rd_issue_slots != 0)
        report_error("decode error read reserved slots");
    end
  end

  function automatic int slots_used();
    return int'(dut.u_alloc.used);
  endfunction

  function automatic bit rob_empty();
    return dut.u_alloc.used == 0 && dut.u_alloc.handle_busy_reg == '0;
  endfunction

  // Take credits back
  always @(posedge clk) begin
    if (rst_n && s_credit_valid) begin
      credits[s_credit_lane]++;
      if (credits[s_credit_lane] > `MAR_VC_DEPTH)
        report_error("credit returned beyond the buffer depth");
    end
  end

  // R port: compare every beat with the model
  always @(negedge clk) begin
    s_axi_rready = ($urandom % 100) < rready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && s_axi_rvalid && tile_isolated) report_error("R valid while the tile is isolated");
    if (rst_n && s_axi_rvalid && s_axi_rready) begin
      beat_seen(int'(s_axi_rid), s_axi_rdata, s_axi_rresp, s_axi_rlast, rd_release_valid,
                rd_release_entry);
    end else if (rst_n && rd_release_valid && !tile_isolated) begin
      report_error("release reported without an R beat");
    end
    if (rst_n && rd_release_valid) releases_seen[rd_release_entry]++;
  end

  function automatic void beat_seen(int id, logic [127:0] data, logic [1:0] resp, logic last,
                                    logic release_valid, logic [4:0] release_entry);
    beat_t beat;
    beats_seen++;
    last_beat_cycle = cycle;
    if (open_id >= 0 && open_id != id)
      report_error($sformatf("ID %0d interleaved inside a packet of ID %0d", id, open_id));
    if (expected[id].size() == 0) begin
      report_error($sformatf("unexpected R beat for ID %0d", id));
      return;
    end
    beat = expected[id].pop_front();
    for (int k = 0; k < 16; k++) begin
      if (beat.lanes[k] && data[8*k+:8] !== beat.data[8*k+:8]) begin
        report_error($sformatf(
                     "ID %0d lane %0d data %h, expected %h", id, k, data[8*k+:8], beat.data[8*k+:8]
                     ));
        break;
      end
    end
    if (resp !== beat.resp)
      report_error($sformatf("ID %0d RRESP %0d, expected %0d", id, resp, beat.resp));
    if (last !== beat.last)
      report_error($sformatf("ID %0d RLAST %0b, expected %0b", id, last, beat.last));
    if (release_valid !== beat.packet_end)
      report_error($sformatf(
                   "ID %0d release %0b at packet end %0b", id, release_valid, beat.packet_end));
    if (release_valid && release_entry != beat.entry[4:0])
      report_error("release names the wrong entry");
    open_id = beat.packet_end ? -1 : id;
  endfunction

  // Landing reports
  always @(posedge clk) begin
    if (rst_n && rsp_land_valid && rsp_land_write) begin
      land_cycles.push_back(cycle);
      land_codes.push_back(rsp_land_resp);
    end
    if (rst_n && s_axi_rvalid && s_axi_rready) beat_cycles.push_back(cycle);
    if (rst_n && s_credit_valid) pop_cycles.push_back(cycle);
    if (rst_n && rsp_land_valid) begin
      string key;
      if (rsp_land_write) key = $sformatf("w%0d_%0d", rsp_land_entry, rsp_land_resp);
      else key = $sformatf("r%0d_%0d", rsp_land_entry, rsp_land_resp);
      if (!landings_expected.exists(key) || landings_expected[key] == 0)
        report_error({"unexpected landing ", key});
      else landings_expected[key]--;
    end
  end

  // B passes through
  always @(posedge clk) begin
    if (rst_n && s_b_valid && !tile_isolated) begin
      if (!s_axi_bvalid || s_axi_bid !== s_b_id || s_axi_bresp !== s_b_resp)
        report_error("B not passed through");
    end
    if (rst_n && tile_isolated && s_axi_bvalid) report_error("B valid while the tile is isolated");
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    credits[0] = `MAR_VC_DEPTH;
    credits[1] = `MAR_VC_DEPTH;
    lane_packet[0] = null;
    lane_packet[1] = null;
    last_lane = 0;
    pool.delete();
    for (int i = 0; i < 256; i++) expected[i].delete();
    landings_expected.delete();
    for (int i = 0; i < 32; i++) begin
      releases_expected[i] = 0;
      releases_seen[i] = 0;
    end
    open_id = -1;
    next_entry = 0;
    beats_seen = 0;
    park_id = -1;
    decode_error_reads = 0;
    land_cycles.delete();
    land_codes.delete();
    beat_cycles.delete();
    pop_cycles.delete();
  endtask

  // Check that a run of events took one cycle each
  function automatic void check_consecutive(string what, longint cycles[$], int count);
    if (cycles.size() != count) begin
      report_error($sformatf("%0d %s seen, expected %0d", cycles.size(), what, count));
      return;
    end
    for (int i = 1; i < cycles.size(); i++) begin
      if (cycles[i] != cycles[i-1] + 1) begin
        report_error($sformatf(
                     "%s %0d came %0d cycles after the one before", what, i, cycles[i] - cycles[i-1]
                     ));
        return;
      end
    end
  endfunction

  // Two write responses of one split write on one lane, landing in consecutive cycles
  task automatic write_responses_back_to_back(logic [1:0] first, logic [1:0] second);
    one_lane = 1;
    in_order_delivery = 1;
    network_paused = 1;
    issue_write_response(21, first);
    issue_write_response(21, second);
    repeat (2) @(negedge clk);
    network_paused = 0;
    drain(2000);
    one_lane = 0;
    in_order_delivery = 0;
    check_consecutive("write landing", land_cycles, 2);
    if (land_codes.size() == 2 && (land_codes[0] !== first || land_codes[1] !== second))
      report_error($sformatf(
                   "write landings carried %0d then %0d, sent %0d then %0d",
                   land_codes[0],
                   land_codes[1],
                   first,
                   second
                   ));
  endtask

  // Wait for every expected beat, landing and release
  task automatic drain(int limit);
    int waited = 0;
    bit busy = 1;
    while (busy && waited < limit) begin
      @(negedge clk);
      waited++;
      busy = pool.size() > 0 || lane_packet[0] != null || lane_packet[1] != null;
      for (int i = 0; i < 256; i++) if (expected[i].size() > 0) busy = 1;
    end
    repeat (8) @(negedge clk);

    // Retirement walks one packet per cycle behind the oldest hole
    while (!rob_empty() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (busy) report_error("traffic did not drain");
    foreach (landings_expected[key])
      if (landings_expected[key] != 0) report_error({"missing landing ", key});
    for (int i = 0; i < 32; i++) begin
      if (releases_seen[i] != releases_expected[i])
        report_error($sformatf(
                     "entry %0d released %0d packets, expected %0d",
                     i,
                     releases_seen[i],
                     releases_expected[i]
                     ));
    end
    if (!rob_empty()) report_error($sformatf("%0d slots still in use after drain", slots_used()));
  endtask

  // Drop every expectation and wait for an isolated tile's responses to be discarded
  task automatic drain_isolated(int limit);
    int waited = 0;
    for (int i = 0; i < 256; i++) expected[i].delete();
    for (int i = 0; i < 32; i++) releases_expected[i] = -1;
    while ((pool.size() > 0 || lane_packet[0] != null || lane_packet[1] != null || !rob_empty()) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    if (!rob_empty()) report_error($sformatf("%0d slots still in use after isolation", slots_used()));
  endtask

  task automatic start_test(string name);
    $display("RUN  %s", name);
    test_errors = 0;
    reset_dut();
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, test_errors);
    end
  endtask

  // Random legal read burst
  task automatic random_read(int id_count, int error_percent);
    int id = int'($urandom % id_count) * 17 % 256;
    int burst = int'($urandom % 3);
    int size = int'($urandom % 5);
    int len;
    longint start;
    int error_piece = (int'($urandom % 100) < error_percent) ? int'($urandom % 4) : -1;
    if (burst == 2) begin
      len   = (1 << (1 + $urandom % 4)) - 1;
      start = (longint'($urandom) & 64'hFFF) & ~((64'd1 << size) - 1);
    end else begin
      len   = (burst == 0) ? int'($urandom % 16) : int'($urandom % 40);
      start = longint'($urandom) & 64'hFFF;
      if (burst == 0) start = start & ~((64'd1 << size) - 1);
      if ((start & 64'hFFF) + ((len + 1) << size) > 4096) start = 4096 - ((len + 1) << size);
      if (burst == 0 && start < 0) start = 0;
    end
    if (start < 0) start = 0;
    issue_read(id, 64'h10_0000_0000 + start, size, len, burst, error_piece);
  endtask

  // Read of one, two or eight data flits, or an error response, with write responses mixed in
  task automatic mixed_read(int id_count);
    int id = int'($urandom % id_count) * 5 % 256;
    longint base = 64'hA0_0000_0000 + (longint'($urandom % 64) << 8);
    case ($urandom % 5)
      0: issue_read(id, base + 32 * ($urandom % 8), 4, 1, 1, -1);
      1: issue_read(id, base + 64 * ($urandom % 4), 4, 3, 1, -1);
      2: issue_read(id, base, 4, 15, 1, -1);
      3: issue_read(id, base + 64 * ($urandom % 4), 3, 7, 1, -1);
      default: issue_read(id, base + 32 * ($urandom % 4), 4, 1 + 2 * ($urandom % 3), 1, 0);
    endcase
    if ($urandom % 6 == 0)
      issue_write_response(int'($urandom % 32), ($urandom % 4 == 0) ? 2'b10 : 2'b00);
  endtask

  // Deliver a stream of headless reads on alternating lanes and check one pop per cycle
  // An older read of each ID is held back until the stream has been taken, so nothing is
  // released and no read-out competes for the banks meanwhile.
  task automatic headless_stream(int count, int len, int mode);
    int flits = count * (len + 1);
    int waited = 0;
    longint stream[$];
    network_paused = 1;
    in_order_delivery = 1;
    lane_mode = mode;
    lane_of_next = 0;
    issue_read(1, 64'hB2_0000_0000, 4, 1, 1, -1);
    lane_of_next = 1;
    issue_read(2, 64'hB2_0000_0100, 4, 1, 1, -1);
    foreach (pool[i]) pool[i].parked = 1;
    for (int t = 0; t < count; t++) begin
      lane_of_next = 0;
      issue_read(1, 64'hB0_0000_0000 + 256 * t, 4, len, 1, -1);
      lane_of_next = 1;
      issue_read(2, 64'hB1_0000_0000 + 256 * t, 4, len, 1, -1);
    end
    lane_of_next = -1;
    pop_cycles.delete();
    network_paused = 0;
    while (pop_cycles.size() < flits && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    stream = pop_cycles;
    if (stream.size() > 0)
      $display("  %0d flits taken in %0d cycles", stream.size(), stream[$] - stream[0] + 1);
    check_consecutive("flit pop", stream, flits);
    foreach (pool[i]) pool[i].parked = 0;
    drain(4000);
    in_order_delivery = 0;
    lane_mode = 0;
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    rready_percent = 100;
    hold_max = 0;
    in_order_delivery = 0;
    reverse_delivery = 0;
    one_lane = 0;
    lane_mode = 0;
    gap_max = 0;
    gap_fixed = 0;
    exokay_percent = 0;
    lane_of_next = -1;

    // Random sizes, random arrival order, several IDs
    start_test("random_order");
    for (int t = 0; t < 300; t++) random_read(6, 0);
    drain(40000);
    end_test("random_order");

    // Release order per ID with many IDs and delayed packets
    start_test("release_order_per_id");
    hold_max = 40;
    for (int t = 0; t < 300; t++) random_read(16, 0);
    drain(40000);
    hold_max = 0;
    end_test("release_order_per_id");

    // A split burst whose last packet lands first
    start_test("split_last_first");
    reverse_delivery = 1;
    in_order_delivery = 1;
    network_paused = 1;
    issue_read(3, 64'h20_0000_0000, 4, 63, 1, -1);
    issue_read(3, 64'h20_0000_0400 + 48, 2, 200, 1, -1);
    issue_read(5, 64'h20_0000_0804, 3, 100, 1, -1);
    network_paused = 0;
    drain(20000);
    reverse_delivery  = 0;
    in_order_delivery = 0;
    end_test("split_last_first");

    // Error packets give zero data with their RRESP
    start_test("error_packets");
    for (int t = 0; t < 150; t++) random_read(4, 50);
    issue_read(9, 64'h30_0000_0000, 4, 47, 1, 1);
    drain(40000);
    end_test("error_packets");

    // Narrow, unaligned, FIXED and WRAP reads
    start_test("narrow_fixed_wrap");
    issue_read(1, 64'h40_0000_0003, 0, 37, 1, -1);
    issue_read(1, 64'h40_0000_0105, 2, 20, 1, -1);
    issue_read(2, 64'h40_0000_0208, 3, 11, 0, -1);
    issue_read(2, 64'h40_0000_0334, 2, 15, 2, -1);
    issue_read(4, 64'h40_0000_03F0, 4, 15, 2, -1);
    issue_read(4, 64'h40_0000_0441, 1, 7, 0, -1);
    drain(20000);
    end_test("narrow_fixed_wrap");

    // R backpressure with write responses mixed in
    start_test("r_backpressure");
    rready_percent = 30;
    for (int t = 0; t < 200; t++) begin
      random_read(5, 10);
      if (t % 3 == 0) issue_write_response(t % 32, (t % 7 == 0) ? 2'b10 : 2'b00);
    end
    drain(80000);
    rready_percent = 100;
    end_test("r_backpressure");

    // Back-to-back 32-byte reads at full rate
    start_test("stream_32_byte");
    in_order_delivery = 1;
    begin
      longint first_cycle;
      first_cycle = cycle;
      for (int t = 0; t < 200; t++) issue_read(t % 4, 64'h50_0000_0000 + 32 * t, 4, 1, 1, -1);
      drain(20000);
      $display("  32-byte reads: %0d beats in %0d cycles", beats_seen,
               last_beat_cycle - first_cycle);
      if (last_beat_cycle - first_cycle > 2 * 200 + 40)
        report_error("32-byte reads did not stream at one packet per two cycles");
    end
    end_test("stream_32_byte");

    // Back-to-back 16-byte reads at full rate
    start_test("stream_16_byte");
    begin
      longint first_cycle;
      first_cycle = cycle;
      for (int t = 0; t < 200; t++) issue_read(t % 4, 64'h50_0000_0000 + 16 * t, 4, 0, 1, -1);
      drain(20000);
      $display("  16-byte reads: %0d beats in %0d cycles", beats_seen,
               last_beat_cycle - first_cycle);
      if (last_beat_cycle - first_cycle > 2 * 200 + 40)
        report_error("16-byte reads did not stream at one packet per two cycles");
    end
    in_order_delivery = 0;
    end_test("stream_16_byte");

    // A group whose responses are held keeps its slots, and another group streams around them.
    // The fast group must return one 32-byte read (two R beats) every two cycles.
    start_test("slow_group_holds_slots");
    park_id = 7;
    for (int t = 0; t < 8; t++) issue_read(7, 64'h60_0000_0000 + 256 * t, 4, 15, 1, -1);
    in_order_delivery = 1;
    begin
      longint first_cycle;
      int held;
      first_cycle = cycle;
      for (int t = 0; t < 200; t++) issue_read(2, 64'h61_0000_0000 + 32 * t, 4, 1, 1, -1);
      while (expected[2].size() > 0 && cycle - first_cycle < 4000) @(negedge clk);
      held = slots_used();
      $display("  fast group: %0d beats in %0d cycles with %0d slots held by the slow group",
               beats_seen, last_beat_cycle - first_cycle, held);
      if (last_beat_cycle - first_cycle > 2 * 200 + 40)
        report_error("fast group did not return a 32-byte read every two cycles");
      if (held != 64) report_error($sformatf("slow group holds %0d slots, expected 64", held));
      if (expected[7].size() != 8 * 16)
        report_error("slow group released while its packets were held");
    end
    park_id = -1;
    foreach (pool[i]) pool[i].parked = 0;
    drain(20000);
    in_order_delivery = 0;
    end_test("slow_group_holds_slots");

    // Slots freed between the held slots of a slow group are reused by a longer read.
    // ID 1 takes every eighth slot with 32-byte reads, ID 2 the 224-byte runs between.
    // Once ID 2 has left on R, 112 slots are free, so a 256-byte read of ID 3 must
    // issue within 8 cycles and return before ID 1's tile answers 2000 cycles later.
    start_test("fragmented_free_slots");
    park_id = 1;
    in_order_delivery = 1;
    begin
      longint stall_start;
      longint wait_cycles;
      stall_start = cycle;
      network_paused = 1;
      for (int t = 0; t < 16; t++) begin
        issue_read(1, 64'h80_0000_0000 + 256 * t, 4, 1, 1, -1);
        issue_read(2, 64'h81_0000_0000 + 256 * t, 4, 13, 1, -1);
      end
      $display("  %0d slots held after 32 reads", slots_used());
      network_paused = 0;
      while (expected[2].size() > 0 && cycle - stall_start < 2000) @(negedge clk);
      if (expected[2].size() > 0) report_error("ID 2 did not return while ID 1 was held");
      next_entry = 1;
      fork
        begin
          while (cycle - stall_start < 2000) @(negedge clk);
          foreach (pool[i]) pool[i].parked = 0;
          park_id = -1;
        end
      join_none
      issue_read(3, 64'h82_0000_0000, 4, 15, 1, -1);
      wait_cycles = issue_cycle - offer_cycle;
      $display("  256-byte read of ID 3 waited %0d cycles", wait_cycles);
      if (wait_cycles > 8)
        report_error($sformatf("ID 3 waited %0d cycles for 8 of 112 free slots", wait_cycles));
      while (expected[3].size() > 0 && park_id == 1) @(negedge clk);
      if (expected[3].size() > 0) report_error("ID 3 did not return before ID 1's tile answered");
      wait (park_id == -1);
    end
    drain(20000);
    in_order_delivery = 0;
    end_test("fragmented_free_slots");

    // Decode error reads reserve no slot, even with every slot held, and keep group order
    start_test("decode_error_no_slots");
    park_id = 3;
    for (int t = 0; t < 16; t++) issue_read(3, 64'h70_0000_0000 + 256 * t, 4, 15, 1, -1);
    if (slots_used() != SLOTS)
      report_error($sformatf("%0d slots used, expected all", slots_used()));
    decode_error_reads = 1;
    park_id = -1;
    issue_read(5, 64'h71_0000_0000, 4, 255, 1, -1);
    issue_read(6, 64'h71_0000_0F00, 2, 9, 0, -1);
    decode_error_reads = 0;
    begin
      int waited;
      waited = 0;
      while ((expected[5].size() > 0 || expected[6].size() > 0) && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
    end
    if (expected[5].size() > 0 || expected[6].size() > 0)
      report_error("decode error reads did not return while every slot was held");
    foreach (pool[i]) pool[i].parked = 0;
    drain(20000);

    // Same group: an ordinary read, a decode error read, another ordinary read, landing in reverse
    reverse_delivery = 1;
    network_paused   = 1;
    issue_read(9, 64'h72_0000_0000, 4, 31, 1, -1);
    decode_error_reads = 1;
    issue_read(9, 64'h72_0000_0200, 4, 20, 1, -1);
    decode_error_reads = 0;
    issue_read(9, 64'h72_0000_0400, 4, 3, 1, -1);
    network_paused = 0;
    drain(20000);
    reverse_delivery = 0;
    end_test("decode_error_no_slots");

    // Two answers of one split write, the error first, land one per cycle with their codes
    start_test("write_slverr_then_okay_back_to_back");
    write_responses_back_to_back(2'b10, 2'b00);
    end_test("write_slverr_then_okay_back_to_back");

    start_test("write_okay_then_slverr_back_to_back");
    write_responses_back_to_back(2'b00, 2'b10);
    end_test("write_okay_then_slverr_back_to_back");

    // A split burst lands flit after flit on one lane, its first packet last, and leaves
    // as 32 R beats in 32 cycles
    start_test("burst_beats_back_to_back");
    one_lane = 1;
    reverse_delivery = 1;
    in_order_delivery = 1;
    network_paused = 1;
    issue_read(4, 64'h90_0000_0000, 4, 31, 1, -1);
    network_paused = 0;
    drain(4000);
    check_consecutive("flit pop", pop_cycles, 16);
    check_consecutive("R beat", beat_cycles, 32);
    one_lane = 0;
    reverse_delivery = 0;
    in_order_delivery = 0;
    end_test("burst_beats_back_to_back");

    // Isolation drops R and B but frees everything
    start_test("isolation_discard");
    for (int t = 0; t < 40; t++) random_read(4, 0);
    repeat (60) @(negedge clk);
    tile_isolated = 1'b1;
    s_b_valid = 1'b1;
    repeat (3) @(negedge clk);
    if (!s_b_ready) report_error("B not taken while isolated");
    s_b_valid = 1'b0;
    drain_isolated(20000);
    tile_isolated = 1'b0;
    end_test("isolation_discard");

    // One-, two- and eight-flit reads and error responses on both lanes, flit by flit
    start_test("headless_back_to_back");
    lane_mode = 1;
    exokay_percent = 15;
    for (int t = 0; t < 200; t++) mixed_read(8);
    drain(40000);
    lane_mode = 0;
    end_test("headless_back_to_back");

    // The same with the second flit of a packet held back, lanes picked at random
    start_test("headless_gaps");
    gap_max  = 8;
    hold_max = 10;
    for (int t = 0; t < 200; t++) mixed_read(8);
    drain(40000);
    gap_max  = 0;
    hold_max = 0;
    end_test("headless_gaps");

    // Whole packets alternate between the lanes, with R backpressure
    start_test("headless_packet_alternate");
    lane_mode = 2;
    gap_max = 2;
    rready_percent = 50;
    for (int t = 0; t < 200; t++) mixed_read(8);
    drain(40000);
    lane_mode = 0;
    gap_max = 0;
    rready_percent = 100;
    exokay_percent = 0;
    end_test("headless_packet_alternate");

    // Split bursts whose last packets land first, with two- and eight-flit pieces
    start_test("split_last_first_headless");
    reverse_delivery = 1;
    in_order_delivery = 1;
    network_paused = 1;
    lane_mode = 1;
    issue_read(3, 64'hC0_0000_00C0, 4, 23, 1, -1);
    issue_read(5, 64'hC0_0000_03E0, 4, 5, 1, -1);
    issue_read(7, 64'hC0_0000_05C0, 4, 11, 1, 1);
    issue_read(3, 64'hC0_0000_0840, 3, 47, 1, -1);
    network_paused = 0;
    drain(20000);
    reverse_delivery = 0;
    in_order_delivery = 0;
    lane_mode = 0;
    end_test("split_last_first_headless");

    // Every remapped ID holds packets at once, landing youngest first
    start_test("thirty_two_groups");
    network_paused = 1;
    reverse_delivery = 1;
    in_order_delivery = 1;
    lane_mode = 1;
    gap_max = 3;
    for (int id = 0; id < `MAR_REMAP_ENTRIES; id++)
    issue_read(id, 64'hD0_0000_0000 + 256 * id, 4, 3, 1, -1);
    for (int id = 0; id < `MAR_REMAP_ENTRIES; id++)
    issue_read(id, 64'hD0_0000_0040 + 256 * id, 4, 1, 1, 0);
    for (int id = 0; id < `MAR_REMAP_ENTRIES; id++)
    issue_read(id, 64'hD0_0000_0080 + 256 * id, 4, 1, 1, -1);
    begin
      int open_groups = 0;
      for (int g = 0; g < `MAR_REMAP_ENTRIES; g++) if (dut.u_order.count_reg[g] == 3) open_groups++;
      $display("  %0d groups hold three packets each, %0d slots in use", open_groups, slots_used());
      if (open_groups != `MAR_REMAP_ENTRIES)
        report_error($sformatf("%0d groups open, expected %0d", open_groups, `MAR_REMAP_ENTRIES));
    end
    network_paused = 0;
    drain(20000);
    reverse_delivery = 0;
    in_order_delivery = 0;
    lane_mode = 0;
    gap_max = 0;
    end_test("thirty_two_groups");

    // Back-to-back headless packets on alternating lanes are taken at one flit per cycle
    start_test("headless_rate");
    headless_stream(8, 3, 1);
    headless_stream(4, 15, 1);
    headless_stream(8, 3, 2);
    headless_stream(4, 15, 2);
    end_test("headless_rate");

    // Isolation while a headless packet waits for its second flit
    start_test("isolation_half_ejected");
    gap_fixed = 80;
    lane_of_next = 0;
    issue_read(6, 64'hE0_0000_0000, 4, 15, 1, -1);
    gap_fixed = 0;
    lane_of_next = 1;
    issue_read(8, 64'hE0_0000_0100, 4, 3, 1, -1);
    lane_of_next = -1;
    while (pop_cycles.size() < 3) @(negedge clk);
    tile_isolated = 1'b1;
    drain_isolated(4000);
    tile_isolated = 1'b0;
    for (int i = 0; i < 32; i++) begin
      releases_expected[i] = 0;
      releases_seen[i] = 0;
    end
    open_id = -1;
    for (int t = 0; t < 40; t++) mixed_read(4);
    drain(20000);
    end_test("isolation_half_ejected");

    // Mesh reset while both lanes hold a headless first flit, then traffic on both lanes
    start_test("reset_half_ejected");
    gap_fixed = 200;
    lane_of_next = 0;
    issue_read(6, 64'hF0_0000_0000, 4, 15, 1, -1);
    lane_of_next = 1;
    issue_read(9, 64'hF0_0000_0100, 4, 15, 1, -1);
    gap_fixed = 0;
    lane_of_next = -1;
    while (pop_cycles.size() < 2) @(negedge clk);
    repeat (2) @(negedge clk);
    reset_dut();
    lane_mode = 1;
    for (int t = 0; t < 60; t++) mixed_read(4);
    drain(20000);
    lane_mode = 0;
    end_test("reset_half_ejected");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// AXI protocol checker for one port

module mar_axi_checker #(
    parameter int ID_W = 8,
    parameter bit MANAGER_PORT = 0
) (
    mar_axi_if port,
    input logic mesh_rst_n,
    input int tile
);
  import mar_tb_pkg::*;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } request_t;

  string name = MANAGER_PORT ? "m_axi" : "s_axi";
  bit armed = 0;

  // Reset of each side at this edge and the edge before. The design's port logic runs on the
  // tile domain's synchronized reset. The memory runs on the reset input, and the master on
  // the input until its synchronized reset ends.
  bit design_reset = 0;
  bit design_reset_before = 0;
  bit partner_reset = 0;
  bit partner_reset_before = 0;
  bit design_was_reset = 0;
  int input_low_edges = 0;

  // Sampled handshake state of the previous edge
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  logic r_waiting;
  logic b_waiting;
  request_t aw_payload;
  request_t ar_payload;
  logic [144:0] w_payload;
  logic [ID_W+130:0] r_payload;
  logic [ID_W+1:0] b_payload;

  typedef struct {
    int len;
    longint cycle;
    logic [39:0] addr;
    logic [2:0] size;
    logic [1:0] burst;
  } open_t;

  // Outstanding work per ID with its mesh cycle, and W bursts owed in AW order
  open_t reads_open[logic [ID_W-1:0]][$];
  int read_beat[logic [ID_W-1:0]];
  open_t writes_open[logic [ID_W-1:0]][$];
  int w_lengths[$];
  int w_beat = 0;
  bit aw_counted = 0;

  // W beats that s_axi may take, per accepted AW, and the read whose packet R is in
  int w_owed[$];
  bit r_in_packet = 0;
  logic [ID_W-1:0] r_packet_id;

  // Reset bookkeeping for the cover points
  bit mesh_was_low = 0;
  bit tile_was_low = 0;
  bit tile_reset_coming = 0;
  bit busy_at_mesh_reset = 0;
  bit busy_at_tile_reset = 0;
  bit tile_reset_during_mesh = 0;
  bit mesh_reset_during_tile = 0;
  int mesh_after = 0;
  int tile_after = 0;
  longint mesh_reset_start = -1;
  longint mesh_reset_end = -1;
  bit mesh_dropped = 0;
  bit stale_r = 0;
  bit stale_b = 0;
  logic [ID_W-1:0] stale_rid;
  logic [ID_W-1:0] stale_bid;

  function automatic request_t aw_now();
    return '{port.awid, port.awaddr, port.awlen, port.awsize, port.awburst, port.awlock, port.awcache,
             port.awprot, port.awqos, port.awregion};
  endfunction

  function automatic request_t ar_now();
    return '{port.arid, port.araddr, port.arlen, port.arsize, port.arburst, port.arlock, port.arcache,
             port.arprot, port.arqos, port.arregion};
  endfunction

  function automatic int open_count();
    int count = 0;
    foreach (reads_open[id]) count += reads_open[id].size();
    foreach (writes_open[id]) count += writes_open[id].size();
    return count + (port.awvalid === 1'b1) + (port.arvalid === 1'b1);
  endfunction

  // Drop what a mesh reset leaves unanswered, and allow the beat held at the port
  function automatic void drop_before(longint cycle);
    open_t kept[$];
    bit dropped_reads[logic [ID_W-1:0]];
    bit dropped_writes[logic [ID_W-1:0]];
    foreach (reads_open[id]) begin
      kept.delete();
      foreach (reads_open[id][index])
        if (reads_open[id][index].cycle < cycle) dropped_reads[id] = 1;
        else kept.push_back(reads_open[id][index]);
      reads_open[id] = kept;
      if (dropped_reads.exists(id)) read_beat[id] = 0;
    end
    if (r_in_packet && dropped_reads.exists(r_packet_id)) r_in_packet = 0;
    foreach (writes_open[id]) begin
      kept.delete();
      foreach (writes_open[id][index])
        if (writes_open[id][index].cycle < cycle) dropped_writes[id] = 1;
        else kept.push_back(writes_open[id][index]);
      writes_open[id] = kept;
    end
    if (port.rvalid === 1'b1 && dropped_reads.exists(port.rid)) begin
      stale_r = 1;
      stale_rid = port.rid;
    end
    if (port.bvalid === 1'b1 && dropped_writes.exists(port.bid)) begin
      stale_b = 1;
      stale_bid = port.bid;
    end
  endfunction

  function automatic void fail(string message);
    mar_log::error($sformatf("tile %0d %s: %s", tile, name, message));
  endfunction

  function automatic void clear();
    reads_open.delete();
    read_beat.delete();
    writes_open.delete();
    w_lengths.delete();
    w_beat = 0;
    aw_counted = 0;
    w_owed.delete();
    r_in_packet = 0;
    stale_r = 0;
    stale_b = 0;
  endfunction

  // Check that a presented transfer stays presented and stable. A side may withdraw only in
  // its own reset, which clears its outputs one edge after it is sampled.
  task automatic check_holds();
    bit request_excused = MANAGER_PORT ? design_reset || design_reset_before
                                       : partner_reset || partner_reset_before;
    bit response_excused = MANAGER_PORT ? partner_reset || partner_reset_before
                                        : design_reset || design_reset_before;
    if (aw_waiting && !request_excused && (port.awvalid !== 1'b1 || aw_now() !== aw_payload))
      fail($sformatf("AW withdrawn or changed before AWREADY (valid %b)", port.awvalid));
    if (w_waiting && !request_excused && (port.wvalid !== 1'b1 || {port.wdata, port.wstrb, port.wlast} !== w_payload))
      fail($sformatf("W withdrawn or changed before WREADY (valid %b)", port.wvalid));
    if (ar_waiting && !request_excused && (port.arvalid !== 1'b1 || ar_now() !== ar_payload))
      fail($sformatf("AR withdrawn or changed before ARREADY (valid %b)", port.arvalid));
    if (r_waiting && !response_excused &&
        (port.rvalid !== 1'b1 || {port.rid, port.rdata, port.rresp, port.rlast} !== r_payload))
      fail($sformatf("R withdrawn or changed before RREADY (valid %b)", port.rvalid));
    if (b_waiting && !response_excused && (port.bvalid !== 1'b1 || {port.bid, port.bresp} !== b_payload))
      fail($sformatf("B withdrawn or changed before BREADY (valid %b)", port.bvalid));
  endtask

  // Sample what is presented and not yet taken
  task automatic sample_waiting();
    aw_waiting = port.awvalid === 1'b1 && port.awready !== 1'b1;
    w_waiting = port.wvalid === 1'b1 && port.wready !== 1'b1;
    ar_waiting = port.arvalid === 1'b1 && port.arready !== 1'b1;
    r_waiting = port.rvalid === 1'b1 && port.rready !== 1'b1;
    b_waiting = port.bvalid === 1'b1 && port.bready !== 1'b1;
    aw_payload = aw_now();
    ar_payload = ar_now();
    w_payload = {port.wdata, port.wstrb, port.wlast};
    r_payload = {port.rid, port.rdata, port.rresp, port.rlast};
    b_payload = {port.bid, port.bresp};
  endtask

  // Follow the handshakes of this edge
  task automatic follow_handshakes();
    // Forget the burst of an AW withdrawn before AWREADY, which the design may do in its own reset
    if (aw_counted && port.awvalid !== 1'b1) begin
      void'(w_lengths.pop_back());
      aw_counted = 0;
    end
    if (port.awvalid === 1'b1 && !aw_counted && MANAGER_PORT) begin
      w_lengths.push_back(int'(port.awlen));
      aw_counted = 1;
    end
    if (port.awvalid === 1'b1 && port.awready === 1'b1) begin
      open_t entry = '{int'(port.awlen), mar_probe::mesh_cycle, port.awaddr, port.awsize, port.awburst};
      mar_probe::axi_handshakes++;
      writes_open[port.awid].push_back(entry);
      aw_counted = 0;
      if (!MANAGER_PORT) w_owed.push_back(int'(port.awlen) + 1);
    end

    // Take no W beat on s_axi ahead of its AW, which may be accepted on the same edge
    if (!MANAGER_PORT && port.wvalid === 1'b1 && port.wready === 1'b1) begin
      if (w_owed.size() == 0) begin
        fail("W beat taken before its AW was accepted");
      end else begin
        w_owed[0]--;
        if (w_owed[0] == 0) void'(w_owed.pop_front());
      end
    end
    // The reset input clears the AW record, but the interface keeps presenting the W beats of
    // accepted bursts until its own synchronized reset, three tile cycles later
    if (port.wvalid === 1'b1 && MANAGER_PORT && w_lengths.size() == 0 &&
        !(tile_reset_coming || design_reset || design_reset_before))
      fail("W presented before its AW");
    if (port.wvalid === 1'b1 && port.wready === 1'b1) begin
      mar_probe::axi_handshakes++;
      if (MANAGER_PORT && w_lengths.size() > 0) begin
        if (port.wlast !== (w_beat == w_lengths[0]))
          fail($sformatf("WLAST %b on beat %0d of a burst of %0d", port.wlast, w_beat, w_lengths[0] + 1));
        w_beat++;
        if (port.wlast === 1'b1 || w_beat > w_lengths[0]) begin
          void'(w_lengths.pop_front());
          w_beat = 0;
        end
      end
    end
    if (port.arvalid === 1'b1 && port.arready === 1'b1) begin
      open_t entry = '{int'(port.arlen), mar_probe::mesh_cycle, port.araddr, port.arsize, port.arburst};
      mar_probe::axi_handshakes++;
      reads_open[port.arid].push_back(entry);
    end
    if (port.rvalid === 1'b1 && port.rready === 1'b1) begin
      mar_probe::axi_handshakes++;
      if (stale_r && port.rid == stale_rid) begin
        stale_r = 0;
      end else if (!reads_open.exists(port.rid) || reads_open[port.rid].size() == 0) begin
        fail($sformatf("R for ID 0x%0h with no read outstanding", port.rid));
      end else begin
        open_t read = reads_open[port.rid][0];
        if (!read_beat.exists(port.rid)) read_beat[port.rid] = 0;

        // Keep the beats of one packet together on s_axi
        if (!MANAGER_PORT) begin
          int beat = read_beat[port.rid];
          if (r_in_packet && port.rid != r_packet_id)
            fail($sformatf("R beat of ID 0x%0h between two beats of one packet of ID 0x%0h", port.rid, r_packet_id));
          r_packet_id = port.rid;
          r_in_packet = port.rlast !== 1'b1 && beat < read.len &&
              mar_axi_txn::packet_of_beat(read.addr, read.size, 8'(read.len), read.burst, beat + 1) ==
              mar_axi_txn::packet_of_beat(read.addr, read.size, 8'(read.len), read.burst, beat);
        end
        if (port.rlast !== (read_beat[port.rid] == reads_open[port.rid][0].len))
          fail($sformatf("RLAST %b on beat %0d of a burst of %0d for ID 0x%0h", port.rlast, read_beat[port.rid],
                         reads_open[port.rid][0].len + 1, port.rid));
        read_beat[port.rid]++;
        if (port.rlast === 1'b1 || read_beat[port.rid] > reads_open[port.rid][0].len) begin
          void'(reads_open[port.rid].pop_front());
          read_beat[port.rid] = 0;
        end
      end
    end
    if (port.bvalid === 1'b1 && port.bready === 1'b1) begin
      mar_probe::axi_handshakes++;
      if (stale_b && port.bid == stale_bid) stale_b = 0;
      else if (!writes_open.exists(port.bid) || writes_open[port.bid].size() == 0)
        fail($sformatf("B for ID 0x%0h with no write outstanding", port.bid));
      else void'(writes_open[port.bid].pop_front());
    end
  endtask

  // Count an access presented in the first cycle after a reset of one domain alone
  // The tile domain is in reset until its synchronized reset ends, three tile cycles after the
  // input is released.
  task automatic cover_resets();
    bit access = port.awvalid === 1'b1 || port.arvalid === 1'b1;
    if (mesh_rst_n === 1'b0) begin
      if (!mesh_was_low) begin
        busy_at_mesh_reset = open_count() > 0;
        tile_reset_during_mesh = 0;
      end
      if (port.rst_n !== 1'b1) tile_reset_during_mesh = 1;
      mesh_was_low = 1;
      mesh_after = 0;
    end else if (mesh_was_low) begin
      mesh_after++;
      if (access && busy_at_mesh_reset && !tile_reset_during_mesh && !MANAGER_PORT) begin
        mar_cover::hit("reset_mesh_alone_first_cycle_access");
        mesh_was_low = 0;
      end
      if (mesh_after >= 2) mesh_was_low = 0;
    end
    // A pulse shorter than the synchronizer can end before the synchronized reset begins, so
    // the reset lasts from the input until the synchronized reset has been seen
    if (port.rst_n !== 1'b1) tile_reset_coming = 1;
    if (port.domain_rst_n !== 1'b1) tile_reset_coming = 0;
    if (port.rst_n !== 1'b1 || port.domain_rst_n !== 1'b1 || tile_reset_coming) begin
      if (!tile_was_low) begin
        busy_at_tile_reset = open_count() > 0;
        mesh_reset_during_tile = 0;
      end
      if (mesh_rst_n !== 1'b1) mesh_reset_during_tile = 1;
      tile_was_low = 1;
      tile_after = 0;
    end else if (tile_was_low) begin
      tile_after++;
      if (access && busy_at_tile_reset && !mesh_reset_during_tile && !MANAGER_PORT) begin
        mar_cover::hit("reset_tile_alone_first_cycle_access");
        tile_was_low = 0;
      end
      if (tile_after >= 2) tile_was_low = 0;
    end
  endtask

  always @(posedge port.clk) begin
    cover_resets();
    design_reset_before = design_reset;
    partner_reset_before = partner_reset;
    design_reset = port.domain_rst_n !== 1'b1;
    partner_reset = port.rst_n !== 1'b1 || (!MANAGER_PORT && design_reset);
    input_low_edges = port.rst_n !== 1'b1 ? input_low_edges + 1 : 0;
    if (design_reset && input_low_edges > 3) design_was_reset = 1;

    // Hold each side to its transfers until its own reset, which the reset input reaches
    // the design three tile cycles later
    if (armed) check_holds();
    if (port.rst_n !== 1'b1) begin

      // The reset input abandons the transactions of both sides
      clear();
      armed = 1;
      mesh_reset_start = -1;

      // Take nothing the design presents before the input has filled its synchronizer, as
      // the design and the synchronizer start from random state
      if (design_was_reset) sample_waiting();
      else {aw_waiting, w_waiting, ar_waiting, r_waiting, b_waiting} = '0;
    end else if (armed) begin

      // Let responses already in the tile half leave for 12 mesh cycles, then expect none for older requests
      if (!MANAGER_PORT) begin
        if (mesh_rst_n !== 1'b1 && mesh_reset_start < 0) begin
          mesh_reset_start = mar_probe::mesh_cycle;
          mesh_reset_end = -1;
          mesh_dropped = 0;
        end
        if (mesh_rst_n === 1'b1 && mesh_reset_start >= 0 && mesh_reset_end < 0) mesh_reset_end = mar_probe::mesh_cycle;
        if (mesh_reset_start >= 0 && mar_probe::mesh_cycle >= mesh_reset_start + 12 &&
            (!mesh_dropped || mesh_reset_end >= 0)) begin
          drop_before(mesh_reset_end >= 0 ? mesh_reset_end : mar_probe::mesh_cycle);
          mesh_dropped = 1;
          if (mesh_reset_end >= 0) mesh_reset_start = -1;
        end
      end

      follow_handshakes();
      sample_waiting();
    end
  end

endmodule

// AXI memory model for one tile m_axi port

typedef struct {
  bit [13:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  longint ready_cycle;
  int beat;
  longint serial;
  bit [1:0] worst;
  bit mixed;
} mar_mem_request_t;

typedef struct {
  bit [127:0] data;
  bit [15:0] strobe;
  bit last;
} mar_mem_beat_t;

typedef struct {
  bit [13:0] id;
  bit [1:0] resp;
  longint due_cycle;
} mar_mem_response_t;

class mar_axi_memory;
  virtual mar_axi_if #(.ID_W(14)) vif;
  int tile;
  mar_ref_model model;
  bit [7:0] mem[bit [39:0]];

  // Set latency, backpressure and ordering freedom
  int latency = 40;
  int awready_percent = 100;
  int wready_percent = 100;
  int arready_percent = 100;
  int rvalid_percent = 100;
  int bvalid_percent = 100;
  bit interleave = 1;
  bit reorder_b = 1;
  bit hold_awready = 0;
  bit check_map = 1;

  // Hold Bs until b_gather of them are due, then send them back to back
  int b_gather = 0;
  int b_gather_wait = 400;
  int b_release = 0;

  // Present a B only in a cycle that also presents an R beat
  bit b_with_r = 0;

  // Present no B while hold_b is set
  bit hold_b = 0;

  // Answer a request that starts at a listed address after its own latency, in tile cycles
  int hold_cycles[bit [39:0]];

  // Check the target's memory limits and that RREADY and BREADY stay high
  bit check_target = 0;
  int reads_at_memory = 0;
  int writes_at_memory = 0;
  int most_reads = 0;
  int most_writes = 0;
  longint rready_low_cycles = 0;
  longint bready_low_cycles = 0;

  // Count read pieces whose beats mix OKAY and SLVERR, which only precise errors give
  int mixed_read_pieces = 0;

  longint cycle = 0;
  longint request_serial = 0;
  mar_mem_request_t aw_queue[$];
  mar_mem_beat_t w_beats[$];
  mar_mem_request_t reads[$];
  mar_mem_response_t b_queue[$];
  mar_mem_request_t monitor[bit [13:0]];
  int read_bursts = 0;
  int write_bursts = 0;

  // Count Bs and last R beats taken by the target, per m_axi ID
  int b_taken[bit [13:0]];
  int rlast_taken[bit [13:0]];

  int aw_accepted = 0;
  int w_bursts_done = 0;
  int w_bursts_started = 0;
  bit w_in_burst = 0;
  int w_burst_beats = 0;
  int presented_read = -1;
  int presented_b = 0;
  bit b_presenting = 0;
  bit reset_coming = 0;

  function new(int tile, virtual mar_axi_if #(.ID_W(14)) vif, mar_ref_model model);
    if ($test$plusargs("NO_INTERLEAVE")) interleave = 0;
    if ($test$plusargs("NO_B_REORDER")) reorder_b = 0;
    this.tile = tile;
    this.vif = vif;
    this.model = model;
  endfunction

  function bit [7:0] read_byte(bit [39:0] address);
    if (mem.exists(address)) return mem[address];
    return mar_ref_model::initial_byte(tile, address);
  endfunction

  function void clear_state();
    aw_queue.delete();
    w_beats.delete();
    reads.delete();
    b_queue.delete();
    monitor.delete();
    presented_read = -1;
    aw_accepted = 0;
    w_bursts_started = 0;
    w_in_burst = 0;
    w_burst_beats = 0;
    b_release = 0;
    reads_at_memory = 0;
    writes_at_memory = 0;
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && w_beats.size() == 0 && reads.size() == 0 && b_queue.size() == 0;
  endfunction

  task run();
    fork
      main_loop();
    join_none
  endtask

  // Build a manager-side view of one request for the burst rules
  function mar_axi_txn as_txn(mar_mem_request_t request);
    mar_axi_txn txn = new();
    txn.addr = request.addr;
    txn.len = request.len;
    txn.size = request.size;
    txn.burst = request.burst;
    txn.lock = request.lock;
    return txn;
  endfunction

  // Check that a piece stays in one 256-byte window and maps here
  function void check_request(mar_mem_request_t request, bit write);
    mar_axi_txn txn = as_txn(request);
    bit [39:0] lowest;
    bit [39:0] highest;
    int source;
    txn.byte_range(lowest, highest);
    if (request.burst == `MAR_BURST_WRAP || request.burst == 2'b11 ||
        (request.burst == `MAR_BURST_FIXED && request.len > 7))
      mar_log::error($sformatf("tile %0d m_axi %s 0x%010h: burst %0d len %0d is not a packet piece", tile,
                               write ? "AW" : "AR", request.addr, request.burst, request.len));
    if ((lowest >> 8) != (highest >> 8))
      mar_log::error($sformatf("tile %0d m_axi %s 0x%010h len %0d size %0d crosses a 256-byte window",
                               tile, write ? "AW" : "AR", request.addr, request.len, request.size));
    source = model.node_from_wide_index(int'(request.id[13:8]));
    if (source < 0) begin
      mar_log::error($sformatf("tile %0d m_axi ID 0x%0h names no node", tile, request.id));
    end else if (check_map && model.decode(source, request.addr) != tile) begin
      mar_log::error($sformatf("tile %0d m_axi %s 0x%010h from node %0d belongs to tile %0d", tile,
                               write ? "AW" : "AR", request.addr, source,
                               model.decode(source, request.addr)));
    end
  endfunction

  function bit monitor_match(mar_mem_request_t entry, mar_mem_request_t request);
    return entry.addr == request.addr && entry.len == request.len && entry.size == request.size;
  endfunction

  // Clear other IDs' reservations that a write touches
  function void monitor_snoop(mar_mem_request_t request);
    mar_axi_txn txn = as_txn(request);
    mar_axi_txn reserved;
    bit [39:0] lowest;
    bit [39:0] highest;
    bit [39:0] reserved_lowest;
    bit [39:0] reserved_highest;
    bit [13:0] ids[$];
    txn.byte_range(lowest, highest);
    foreach (monitor[id]) begin
      reserved = as_txn(monitor[id]);
      reserved.byte_range(reserved_lowest, reserved_highest);
      if (id != request.id && reserved_lowest <= highest && reserved_highest >= lowest) ids.push_back(id);
    end
    foreach (ids[index]) monitor.delete(ids[index]);
  endfunction

  function void apply_write(mar_mem_request_t request);
    mar_axi_txn txn = as_txn(request);
    mar_mem_response_t response;
    mar_mem_beat_t beat_data;
    bit [39:0] address;
    bit perform = 1;
    int lower;
    int upper;
    response.id = request.id;
    response.resp = `MAR_RESP_OKAY;
    if (request.lock) begin
      if (monitor.exists(request.id) && monitor_match(monitor[request.id], request)) begin
        response.resp = `MAR_RESP_EXOKAY;
        monitor.delete(request.id);
      end else begin
        perform = 0;
      end
    end
    if (perform) monitor_snoop(request);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      beat_data = w_beats.pop_front();
      if (beat_data.last != (beat == txn.beats() - 1))
        mar_log::error($sformatf("tile %0d m_axi WLAST %0d on beat %0d of %0d", tile, beat_data.last,
                                 beat, txn.beats()));
      txn.beat_lanes(beat, lower, upper);
      for (int lane = 0; lane < 16; lane++) begin
        if (!beat_data.strobe[lane]) continue;
        if (lane < lower || lane > upper) begin
          mar_log::error($sformatf("tile %0d m_axi strobe on lane %0d outside beat %0d of 0x%010h",
                                   tile, lane, beat, request.addr));
          continue;
        end
        address = txn.lane_address(beat, lane);
        if (model.in_error_range(tile, address)) begin
          response.resp = `MAR_RESP_SLVERR;
          continue;
        end
        if (perform) mem[address] = beat_data.data[lane*8+:8];
      end
      if (model.precise_errors[tile] ? model.beat_has_error(tile, txn, beat)
                                     : model.window_has_error(tile, txn.beat_address(beat)))
        response.resp = `MAR_RESP_SLVERR;
    end
    response.due_cycle = cycle + (hold_cycles.exists(request.addr) ? hold_cycles[request.addr] : latency);
    b_queue.push_back(response);
    write_bursts++;
  endfunction

  // Pick the next read to send a beat from, oldest of its ID only
  function int pick_read();
    int eligible[$];
    bit [13:0] seen_ids[$];
    foreach (reads[index]) begin
      bit older_same_id = 0;
      foreach (seen_ids[other]) if (seen_ids[other] == reads[index].id) older_same_id = 1;
      seen_ids.push_back(reads[index].id);
      if (older_same_id || reads[index].ready_cycle > cycle) continue;
      eligible.push_back(index);
      if (!interleave) break;
    end
    if (eligible.size() == 0) return -1;
    if (!interleave) return eligible[0];

    // Stay on a burst already started half the time to vary the interleave
    foreach (eligible[index]) if (reads[eligible[index]].beat > 0 && $urandom_range(1)) return eligible[index];
    return eligible[$urandom_range(eligible.size() - 1)];
  endfunction

  // Pick the oldest due B of a random ID
  function int pick_response();
    int eligible[$];
    bit [13:0] seen_ids[$];
    foreach (b_queue[index]) begin
      bit older_same_id = 0;
      foreach (seen_ids[other]) if (seen_ids[other] == b_queue[index].id) older_same_id = 1;
      seen_ids.push_back(b_queue[index].id);
      if (older_same_id || b_queue[index].due_cycle > cycle) continue;
      eligible.push_back(index);
      if (!reorder_b) break;
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size() - 1)];
  endfunction

  // Apply the gather and R-pairing holds to a B that is due
  function bit b_allowed(int index);
    int due = 0;
    bit waited = cycle - b_queue[index].due_cycle >= b_gather_wait;
    if (b_with_r && presented_read < 0 && !waited) return 0;
    if (b_gather < 2 || b_release > 0 || waited) return 1;
    foreach (b_queue[other]) if (b_queue[other].due_cycle <= cycle) due++;
    if (due < b_gather) return 0;
    b_release = b_gather;
    return 1;
  endfunction

  task present_b_step();
    if (!b_presenting && !hold_b && int'($urandom_range(99)) < bvalid_percent) begin
      presented_b = pick_response();
      if (presented_b >= 0 && (b_gather > 1 || b_with_r) && !b_allowed(presented_b)) presented_b = -1;
      if (presented_b >= 0) begin
        vif.bid <= b_queue[presented_b].id;
        vif.bresp <= b_queue[presented_b].resp;
        vif.bvalid <= 1'b1;
        b_presenting = 1;
        if (b_release > 0) b_release--;
      end
    end
  endtask

  task present_read_step();
    if (presented_read < 0 && int'($urandom_range(99)) < rvalid_percent) begin
      int index = pick_read();
      if (index >= 0) present_beat(index);
    end
  endtask

  // Count the target's reads and writes at the memory against the specification's limits
  function void check_limits();
    if (reads_at_memory > most_reads) most_reads = reads_at_memory;
    if (writes_at_memory > most_writes) most_writes = writes_at_memory;
    if (!check_target) return;
    if (reads_at_memory > 4)
      mar_log::error($sformatf("tile %0d m_axi: %0d read packets outstanding at the memory, limit 4", tile,
                               reads_at_memory));
    if (writes_at_memory > 16)
      mar_log::error($sformatf("tile %0d m_axi: %0d writes outstanding at the memory, limit 16", tile,
                               writes_at_memory));
    if (vif.rvalid === 1'b1 && vif.rready !== 1'b1) rready_low_cycles++;
    if (vif.bvalid === 1'b1 && vif.bready !== 1'b1) bready_low_cycles++;
  endfunction

  task present_beat(int index);
    mar_axi_txn txn = as_txn(reads[index]);
    bit [127:0] data;
    bit [1:0] resp;
    int lower;
    int upper;
    int beat = reads[index].beat;
    for (int word = 0; word < 4; word++) data[word*32+:32] = $urandom();
    txn.beat_lanes(beat, lower, upper);
    resp = reads[index].lock ? `MAR_RESP_EXOKAY : `MAR_RESP_OKAY;

    // Send the stored bytes with a precise error, so that the target must clear them
    if (model.precise_errors[tile]) begin
      for (int lane = lower; lane <= upper; lane++) data[lane*8+:8] = read_byte(txn.lane_address(beat, lane));
      if (model.beat_has_error(tile, txn, beat)) resp = `MAR_RESP_SLVERR;
    end else if (model.window_has_error(tile, txn.beat_address(beat))) begin
      resp = `MAR_RESP_SLVERR;
      data = 0;
    end else begin
      for (int lane = lower; lane <= upper; lane++) data[lane*8+:8] = read_byte(txn.lane_address(beat, lane));
    end
    if (beat > 0 && resp != reads[index].worst) reads[index].mixed = 1;
    if (resp > reads[index].worst) reads[index].worst = resp;
    vif.rid <= reads[index].id;
    vif.rdata <= data;
    vif.rresp <= resp;
    vif.rlast <= (beat == txn.beats() - 1);
    vif.rvalid <= 1'b1;
    presented_read = index;
  endtask

  task main_loop();
    mar_mem_request_t request;
    mar_mem_beat_t beat_data;
    b_presenting = 0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;

      // Stay in reset from the input until the tile domain's synchronized reset ends, as a
      // memory sharing the input must. Leaving at the input's release would let a pulse shorter
      // than the synchronizer open the memory while the port logic has yet to reset.
      if (vif.rst_n !== 1'b1) reset_coming = 1;
      else if (vif.domain_rst_n === 1'b0) reset_coming = 0;
      if (vif.rst_n !== 1'b1 || vif.domain_rst_n !== 1'b1 || reset_coming) begin
        clear_state();
        b_presenting = 0;
        vif.awready <= 1'b0;
        vif.wready <= 1'b0;
        vif.arready <= 1'b0;
        vif.bvalid <= 1'b0;
        vif.rvalid <= 1'b0;
        continue;
      end

      // Take requests and data
      if (vif.awvalid && vif.awready) begin
        request.id = vif.awid;
        request.addr = vif.awaddr;
        request.len = vif.awlen;
        request.size = vif.awsize;
        request.burst = vif.awburst;
        request.lock = vif.awlock;
        request.beat = 0;
        request.serial = request_serial++;
        check_request(request, 1);
        model.piece_taken(tile, 1, vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock,
                          vif.awcache, vif.awprot, vif.awqos, vif.awregion);
        aw_queue.push_back(request);
        aw_accepted++;
        writes_at_memory++;
      end

      // Check that W follows a presented or accepted AW
      if (vif.wvalid && !w_in_burst) begin
        w_in_burst = 1;
        w_bursts_started++;
        if (w_bursts_started > aw_accepted + (vif.awvalid && !vif.awready ? 1 : 0))
          mar_log::error($sformatf("tile %0d m_axi: W burst presented before its AW", tile));
      end
      if (vif.wvalid && vif.wready && vif.wlast) begin
        w_in_burst = 0;
        w_bursts_done++;
      end
      if (vif.wvalid && vif.wready) w_burst_beats = vif.wlast ? 0 : w_burst_beats + 1;
      if (vif.wvalid && vif.wready) begin
        beat_data.data = vif.wdata;
        beat_data.strobe = vif.wstrb;
        beat_data.last = vif.wlast;
        w_beats.push_back(beat_data);
      end
      if (vif.arvalid && vif.arready) begin
        request.id = vif.arid;
        request.addr = vif.araddr;
        request.len = vif.arlen;
        request.size = vif.arsize;
        request.burst = vif.arburst;
        request.lock = vif.arlock;
        request.beat = 0;
        request.ready_cycle = cycle + (hold_cycles.exists(vif.araddr) ? hold_cycles[vif.araddr] : latency);
        request.serial = request_serial++;
        request.worst = `MAR_RESP_OKAY;
        request.mixed = 0;
        check_request(request, 0);
        model.piece_taken(tile, 0, vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock,
                          vif.arcache, vif.arprot, vif.arqos, vif.arregion);
        if (request.lock) monitor[request.id] = request;
        reads.push_back(request);
        read_bursts++;
        reads_at_memory++;
      end
      if (b_presenting && vif.bvalid && vif.bready && presented_read >= 0 && vif.rvalid && vif.rready)
        mar_cover::hit("cc_target_r_and_b_same_edge");

      // Retire the responses taken on this edge
      if (b_presenting && vif.bvalid && vif.bready) begin
        b_taken[b_queue[presented_b].id]++;
        b_queue.delete(presented_b);
        writes_at_memory--;
        b_presenting = 0;
        vif.bvalid <= 1'b0;
      end
      if (presented_read >= 0 && vif.rvalid && vif.rready) begin
        reads[presented_read].beat++;
        if (reads[presented_read].beat == int'(reads[presented_read].len) + 1) begin
          if (reads[presented_read].mixed) mixed_read_pieces++;
          rlast_taken[reads[presented_read].id]++;
          reads.delete(presented_read);
          reads_at_memory--;
        end
        presented_read = -1;
        vif.rvalid <= 1'b0;
      end

      // Check the limits once this edge's requests and responses are counted
      check_limits();

      // Apply writes whose data is complete
      while (aw_queue.size() > 0 && w_beats.size() >= int'(aw_queue[0].len) + 1) begin
        request = aw_queue.pop_front();
        apply_write(request);
      end

      // Present responses, the R beat first when a B must go with one
      if (b_with_r) begin
        present_read_step();
        present_b_step();
      end else begin
        present_b_step();
        present_read_step();
      end

      vif.awready <= !hold_awready && int'($urandom_range(99)) < awready_percent;
      vif.wready <= int'($urandom_range(99)) < wready_percent;
      vif.arready <= int'($urandom_range(99)) < arready_percent;
    end
  endtask
endclass

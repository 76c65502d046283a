// AXI manager driver for one tile s_axi port

class mar_axi_manager;
  virtual mar_axi_if #(.ID_W(8)) vif;
  int tile;
  mar_ref_model model;

  // Set backpressure and limits
  int rready_percent = 100;
  int bready_percent = 100;
  int early_w_percent = 25;
  int early_w_beats = 0;
  int valid_gap_percent = 0;
  int max_reads = 16;
  int max_writes = 16;

  // Queue work, W bursts in AW order, and issued transactions per ID
  mar_axi_txn aw_queue[$];
  mar_axi_txn w_queue[$];
  mar_axi_txn ar_queue[$];
  mar_axi_txn reads_by_id[bit [7:0]][$];
  mar_axi_txn writes_by_id[bit [7:0]][$];
  bit early_w[int];
  int reads_out = 0;
  int writes_out = 0;
  int reads_done = 0;
  int writes_done = 0;
  int read_beats = 0;
  longint write_beats = 0;
  // Set from the assertion of the tile reset input until its release. The loops also stay
  // idle until the synchronized tile reset ends, as a master sharing the input must.
  bit in_reset = 0;
  bit trace = 0;

  // Count tile cycles, and keep the last accepted transaction per ID and direction
  longint tile_cycle = 0;
  mar_axi_txn last_read[bit [7:0]];
  mar_axi_txn last_write[bit [7:0]];
  mar_axi_txn restart_checks[$];
  mar_axi_txn restart_previous[$];

  // Count handshakes for the rate tests
  longint aw_handshakes = 0;
  longint ar_handshakes = 0;

  // Allow the R beat and B held at the port when a mesh reset dropped their transactions
  bit stale_r = 0;
  bit stale_b = 0;
  bit [7:0] stale_rid;
  bit [7:0] stale_bid;
  int stale_taken = 0;

  function new(int tile, virtual mar_axi_if #(.ID_W(8)) vif, mar_ref_model model);
    int traced = -1;
    void'($value$plusargs("EARLY_W_PERCENT=%d", early_w_percent));
    void'($value$plusargs("TRACE_TILE=%d", traced));
    trace = traced == tile;
    this.tile = tile;
    this.vif = vif;
    this.model = model;
  endfunction

  function void submit(mar_axi_txn txn);
    txn.tile = tile;
    if (txn.write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
      early_w[txn.serial] = int'($urandom_range(99)) < early_w_percent;
    end else begin
      ar_queue.push_back(txn);
    end
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        reads_out == 0 && writes_out == 0;
  endfunction

  function int outstanding();
    return aw_queue.size() + ar_queue.size() + reads_out + writes_out;
  endfunction

  task run();
    fork
      count_cycles();
      aw_loop();
      w_loop();
      ar_loop();
      r_loop();
      b_loop();
    join_none
  endtask

  // Drop everything not yet answered, as a tile reset does
  function void drop_all();
    foreach (reads_by_id[id]) foreach (reads_by_id[id][index]) reads_by_id[id][index].abandoned = 1;
    foreach (writes_by_id[id])
      foreach (writes_by_id[id][index]) begin
        writes_by_id[id][index].abandoned = 1;
        model.write_abandoned(writes_by_id[id][index]);
      end
    reads_by_id.delete();
    writes_by_id.delete();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    reads_out = 0;
    writes_out = 0;
  endfunction

  // Forget transactions issued before a mesh reset, keep the port handshakes going
  function void abandon_issued(time cutoff = 0);
    mar_axi_txn kept[$];
    bit dropped_reads[bit [7:0]];
    bit dropped_writes[bit [7:0]];
    if (cutoff == 0) cutoff = $time;
    foreach (reads_by_id[id]) begin
      kept.delete();
      foreach (reads_by_id[id][index]) begin
        if (reads_by_id[id][index].issue_time < cutoff) begin
          dropped_reads[id] = 1;
          reads_by_id[id][index].abandoned = 1;
          reads_out--;
        end else begin
          kept.push_back(reads_by_id[id][index]);
        end
      end
      reads_by_id[id] = kept;
    end
    foreach (writes_by_id[id]) begin
      kept.delete();
      foreach (writes_by_id[id][index]) begin
        if (writes_by_id[id][index].issue_time < cutoff) begin
          dropped_writes[id] = 1;
          writes_by_id[id][index].abandoned = 1;
          model.write_abandoned(writes_by_id[id][index]);
          writes_out--;
        end else begin
          kept.push_back(writes_by_id[id][index]);
        end
      end
      writes_by_id[id] = kept;
    end
    stale_r = vif.rvalid === 1'b1 && dropped_reads.exists(vif.rid);
    stale_rid = vif.rid;
    stale_b = vif.bvalid === 1'b1 && dropped_writes.exists(vif.bid);
    stale_bid = vif.bid;
  endfunction

  // Cancel transactions not yet presented
  function void cancel_unissued();
    mar_axi_txn kept[$];
    aw_queue.delete();
    ar_queue.delete();
    foreach (w_queue[index]) if (w_queue[index].presented) kept.push_back(w_queue[index]);
    w_queue = kept;
  endfunction

  // Check accepted requests after every loop has seen the rising edge, then count the cycle
  task count_cycles();
    forever begin
      @(negedge vif.clk);
      while (restart_checks.size() > 0) check_restart(restart_checks.pop_front(), restart_previous.pop_front());
      tile_cycle++;
    end
  endtask

  // Queue a check of an accepted request against the one before it of the same ID and direction
  function void note_accepted(mar_axi_txn txn);
    mar_axi_txn previous;
    txn.issue_tile_cycle = tile_cycle;
    if (txn.write) begin
      if (last_write.exists(txn.id)) previous = last_write[txn.id];
      last_write[txn.id] = txn;
    end else begin
      if (last_read.exists(txn.id)) previous = last_read[txn.id];
      last_read[txn.id] = txn;
    end
    if (previous == null) return;
    restart_checks.push_back(txn);
    restart_previous.push_back(previous);
  endfunction

  // Flag a request accepted in the cycle of, or the cycle after, the handshake that emptied its group.
  // Responses of one ID return in order, so the previous transaction being done means the group is empty.
  function void check_restart(mar_axi_txn txn, mar_axi_txn previous);
    if (!previous.done || previous.abandoned || txn.dest < 0 || previous.dest != txn.dest) return;
    if (txn.issue_tile_cycle - previous.done_tile_cycle > 1) return;
    txn.group_restart = 1;
    txn.group_restart_same_cycle = txn.issue_tile_cycle == previous.done_tile_cycle;
    mar_probe::group_restarts[{txn.write, 8'(tile), txn.id}].push_back(txn.group_restart_same_cycle);
  endfunction

  function bit take_gap();
    return valid_gap_percent > 0 && int'($urandom_range(99)) < valid_gap_percent;
  endfunction

  task aw_loop();
    mar_axi_txn current;
    vif.awvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (current != null && vif.awvalid && vif.awready) begin
        current.issue_time = $time;
        current.issue_cycle = mar_probe::mesh_cycle;
        current.issued = 1;
        aw_handshakes++;
        model.write_issued(current);
        if (trace) mar_log::info($sformatf("AW %s", current.describe()));

        // Abandon a write taken after the reset input fell, which is never answered
        if (in_reset) begin
          current.abandoned = 1;
          model.write_abandoned(current);
        end else begin
          note_accepted(current);
          writes_by_id[current.id].push_back(current);
        end
        current = null;
        vif.awvalid <= 1'b0;
      end
      if (in_reset || vif.domain_rst_early_n !== 1'b1) begin
        current = null;
        vif.awvalid <= 1'b0;
        continue;
      end
      if (current == null && aw_queue.size() > 0 && writes_out < max_writes && !take_gap()) begin
        current = aw_queue.pop_front();
        current.presented = 1;
        writes_out++;
        vif.awid <= current.id;
        vif.awaddr <= current.addr;
        vif.awlen <= current.len;
        vif.awsize <= current.size;
        vif.awburst <= current.burst;
        vif.awlock <= current.lock;
        vif.awcache <= current.cache;
        vif.awprot <= current.prot;
        vif.awqos <= current.qos;
        vif.awregion <= current.region;
        vif.awvalid <= 1'b1;
      end
    end
  endtask

  task w_loop();
    mar_axi_txn current;
    int beat;
    bit presenting = 0;
    vif.wvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (presenting && vif.wvalid && vif.wready) begin
        presenting = 0;
        write_beats++;
        current.w_beats_taken++;
        beat++;
        if (beat == current.beats()) current = null;
        vif.wvalid <= 1'b0;
      end
      if (in_reset || vif.domain_rst_early_n !== 1'b1) begin
        current = null;
        presenting = 0;
        vif.wvalid <= 1'b0;
        continue;
      end
      if (current == null && w_queue.size() > 0 &&
          (w_queue[0].issued || w_queue[0].abandoned || early_w[w_queue[0].serial])) begin
        current = w_queue.pop_front();
        beat = 0;
      end
      // Offer at most early_w_beats beats ahead of the AW, if it is set
      if (current != null && !presenting && !take_gap() &&
          (early_w_beats == 0 || beat < early_w_beats || current.issued || current.abandoned)) begin
        vif.wdata <= current.wdata[beat];
        vif.wstrb <= current.wstrb[beat];
        vif.wlast <= (beat == current.beats() - 1);
        vif.wvalid <= 1'b1;
        presenting = 1;
      end
    end
  endtask

  task ar_loop();
    mar_axi_txn current;
    vif.arvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (current != null && vif.arvalid && vif.arready) begin
        current.issue_time = $time;
        current.issue_cycle = mar_probe::mesh_cycle;
        current.issued = 1;
        ar_handshakes++;
        model.read_issued(current);
        if (trace) mar_log::info($sformatf("AR %s", current.describe()));

        // Abandon a read taken after the reset input fell, which is never answered
        if (in_reset) begin
          current.abandoned = 1;
        end else begin
          mar_burst_info_t info;
          info.serial = current.serial;
          info.pieces = current.packets();
          mar_probe::read_bursts[{8'(tile), current.id}].push_back(info);
          note_accepted(current);
          reads_by_id[current.id].push_back(current);
        end
        current = null;
        vif.arvalid <= 1'b0;
      end
      if (in_reset || vif.domain_rst_early_n !== 1'b1) begin
        current = null;
        vif.arvalid <= 1'b0;
        continue;
      end
      if (current == null && ar_queue.size() > 0 && reads_out < max_reads && !take_gap()) begin
        current = ar_queue.pop_front();
        current.presented = 1;
        reads_out++;
        vif.arid <= current.id;
        vif.araddr <= current.addr;
        vif.arlen <= current.len;
        vif.arsize <= current.size;
        vif.arburst <= current.burst;
        vif.arlock <= current.lock;
        vif.arcache <= current.cache;
        vif.arprot <= current.prot;
        vif.arqos <= current.qos;
        vif.arregion <= current.region;
        vif.arvalid <= 1'b1;
      end
    end
  endtask

  static function string resp_name(string channel, bit [1:0] resp);
    case (resp)
      `MAR_RESP_OKAY: return {channel, "_okay"};
      `MAR_RESP_EXOKAY: return {channel, "_exokay"};
      `MAR_RESP_SLVERR: return {channel, "_slverr"};
      default: return {channel, "_decerr"};
    endcase
  endfunction

  // Count burst kinds and narrow bursts as they complete
  function void cover_done(mar_axi_txn txn);
    string direction = "read";
    bit okay;
    if (txn.write) direction = "write";
    case (txn.burst)
      `MAR_BURST_FIXED: mar_cover::hit({"burst_fixed_", direction});
      `MAR_BURST_WRAP: mar_cover::hit({"burst_wrap_", direction});
      default: mar_cover::hit({"burst_incr_", direction});
    endcase
    if (txn.packets() > 1) mar_cover::hit({"burst_split_", direction});
    okay = txn.write ? txn.bresp == `MAR_RESP_OKAY : txn.rresp.size() > 0 && txn.rresp[0] == `MAR_RESP_OKAY;
    if (okay && txn.dest >= 0 && txn.narrow_unaligned()) begin
      if (!txn.write) mar_cover::hit("cc_narrow_unaligned_read");
      else if (txn.sparse()) mar_cover::hit("cc_narrow_sparse_write");
    end
  endfunction

  function bit loose(mar_axi_txn txn);
    return txn.dest >= 0 && model.overlaps_isolation(txn.dest, txn.issue_time, txn.done_time);
  endfunction

  task r_loop();
    mar_axi_txn txn;
    vif.rready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rvalid && vif.rready && !in_reset) begin
        read_beats++;
        if (trace)
          mar_log::info($sformatf("tile %0d R id 0x%0h resp %0d last %0d data 0x%032h", tile, vif.rid,
                                  vif.rresp, vif.rlast, vif.rdata));
        mar_cover::hit(resp_name("rresp", vif.rresp));
        if (stale_r && vif.rid == stale_rid) begin
          stale_r = 0;
          stale_taken++;
        end else if (!reads_by_id.exists(vif.rid) || reads_by_id[vif.rid].size() == 0) begin
          mar_log::error($sformatf("tile %0d: R beat with ID 0x%0h and no read outstanding", tile,
                                   vif.rid));
        end else begin
          txn = reads_by_id[vif.rid][0];
          txn.rdata.push_back(vif.rdata);
          txn.rresp.push_back(vif.rresp);
          if (vif.rlast != (txn.rdata.size() == txn.beats()))
            mar_log::error($sformatf("%s: RLAST %0d on beat %0d of %0d", txn.describe(), vif.rlast,
                                     txn.rdata.size() - 1, txn.beats()));
          if (vif.rlast || txn.rdata.size() == txn.beats()) begin
            void'(reads_by_id[vif.rid].pop_front());
            txn.done_time = $time;
            txn.done_cycle = mar_probe::mesh_cycle;
            txn.done_tile_cycle = tile_cycle;
            txn.done = 1;
            reads_out--;
            reads_done++;
            cover_done(txn);
            if (txn.rdata.size() == txn.beats()) model.check_read(txn, loose(txn));
          end
        end
      end
      vif.rready <= !in_reset && int'($urandom_range(99)) < rready_percent;
    end
  endtask

  task b_loop();
    mar_axi_txn txn;
    vif.bready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready && !in_reset) begin
        if (trace) mar_log::info($sformatf("tile %0d B id 0x%0h resp %0d", tile, vif.bid, vif.bresp));
        mar_cover::hit(resp_name("bresp", vif.bresp));
        if (stale_b && vif.bid == stale_bid) begin
          stale_b = 0;
          stale_taken++;
        end else if (!writes_by_id.exists(vif.bid) || writes_by_id[vif.bid].size() == 0) begin
          mar_log::error($sformatf("tile %0d: B with ID 0x%0h and no write outstanding", tile,
                                   vif.bid));
        end else begin
          txn = writes_by_id[vif.bid].pop_front();
          txn.bresp = vif.bresp;
          txn.done_time = $time;
          txn.done_cycle = mar_probe::mesh_cycle;
          txn.done_tile_cycle = tile_cycle;
          txn.done = 1;
          writes_out--;
          writes_done++;
          cover_done(txn);
          model.write_done(txn, loose(txn));
          model.check_write(txn, loose(txn));
        end
      end
      vif.bready <= !in_reset && int'($urandom_range(99)) < bready_percent;
    end
  endtask
endclass

// Target read table and response buffer

`include "mar_defs.vh"

module mar_ni_tgt_rtab #(
    parameter ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,

    output wire [1:0] alloc_ready,
    input wire alloc_valid,
    input wire alloc_memory,
    input wire [`MAR_RESP_W-1:0] alloc_resp,
    input wire [`MAR_M_ID_W-1:0] alloc_id,
    // Only the router fields and the header bits a response carries are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MAR_FLIT_W-1:0] alloc_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [7:0] alloc_addr,
    input wire [`MAR_SIZE_W-1:0] alloc_size,
    input wire [`MAR_BURST_W-1:0] alloc_burst,

    input wire [`MAR_M_ID_W-1:0] m_axi_rid,
    input wire [`MAR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`MAR_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    output wire [1:0] m_flit_valid,
    output wire [1:0] m_flit_head,
    output wire [1:0] m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit0_data,
    output wire [`MAR_FLIT_W-1:0] m_flit1_data,
    input wire [1:0] m_flit_ready,

    output wire memory_busy
);

  localparam SLOT_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam COUNT_W = SLOT_W + 1;
  localparam INDEX_W = 3;
  localparam BANK_ROWS = 64;
  localparam ROW_W = 6;
  localparam HEAD_ROWS = 32;
  localparam HEAD_ROW_W = 5;
  localparam HALF_W = `MAR_AXI_DATA_W;
  localparam OUT_W = 2 + `MAR_FLIT_W;
  localparam [2:0] OUT_DEPTH = 3;
  localparam integer LANE_LIMIT = ENTRIES - 1;

  // A response header has no field above AXI_ID
  localparam HEADER_W = 44;
  localparam RECORD_W = `MAR_STRB_W + HEADER_W;

  // Every entry owns PKT_FLITS / 2 rows of each data bank and one row of the head file
  generate
    if ((ENTRIES < 2) || (ENTRIES * `MAR_PKT_FLITS / 2 > BANK_ROWS) || (ENTRIES > HEAD_ROWS)) begin : g_size_check
      mar_ni_tgt_rtab_unsupported_entries u_error ();
    end
  endgenerate

  // Entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] memory_reg;
  reg [ENTRIES-1:0] done_reg;
  reg [ENTRIES-1:0] sending_entry_reg;
  reg [`MAR_RESP_W-1:0] resp_reg[0:ENTRIES-1];
  reg [`MAR_M_ID_W-1:0] id_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] lane_reg;
  reg [`MAR_FLITS_W-1:0] flits_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] start_word_reg[0:ENTRIES-1];
  reg [`MAR_SIZE_W-1:0] size_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] fixed_reg;
  reg [7:0] beat_addr_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] beat_count_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] older_reg[0:ENTRIES-1];

  // Word being assembled per entry, since beats of other IDs can come between
  reg [`MAR_DATA_W-1:0] word_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] word_open_reg;

  // Registered R beat
  reg r_valid_reg;
  reg [`MAR_M_ID_W-1:0] r_id_reg;
  reg [`MAR_AXI_DATA_W-1:0] r_data_reg;
  reg [`MAR_RESP_W-1:0] r_resp_reg;
  reg r_last_reg;

  // Injection state per lane
  reg [1:0] sending_reg;
  reg [SLOT_W-1:0] send_slot_reg[0:1];
  reg [INDEX_W-1:0] send_index_reg[0:1];

  // Read in flight
  wire [1:0] pending;
  reg pending_bank_reg;
  reg pending_tail_reg;
  reg pending_first_reg;
  reg pending_second_reg;

  reg [SLOT_W-1:0] alloc_slot;
  reg [ENTRIES-1:0] alloc_match;
  reg [ENTRIES-1:0] hit;
  reg [SLOT_W-1:0] hit_slot;
  reg [7:0] hit_addr;
  reg [INDEX_W-1:0] hit_index;
  reg [7:0] aligned_addr;
  reg [7:0] next_addr;
  reg [7:0] burst_bytes;
  reg hit_fixed;
  wire [`MAR_AXI_STRB_W-1:0] hit_lanes;
  reg [COUNT_W-1:0] lane_count[0:1];
  wire [ENTRIES-1:0] entry_lane;
  reg [ENTRIES-1:0] free_vec;

  assign m_axi_rready = 1'b1;

  // Pick a free slot
  always @(*) begin : free_search
    integer i;

    alloc_slot = {SLOT_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        alloc_slot = i[SLOT_W-1:0];
      end
    end
  end

  // Leave one entry to each lane, so a stalled lane cannot hold the other
  genvar slot;
  assign entry_lane = lane_reg;

  always @(*) begin : lane_use
    integer i;

    lane_count[0] = {COUNT_W{1'b0}};
    lane_count[1] = {COUNT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (valid_reg[i]) begin
        lane_count[entry_lane[i]] = lane_count[entry_lane[i]] + 1'b1;
      end
    end
  end

  assign alloc_ready[0] = !(&valid_reg) && (lane_count[0] < LANE_LIMIT[COUNT_W-1:0]);
  assign alloc_ready[1] = !(&valid_reg) && (lane_count[1] < LANE_LIMIT[COUNT_W-1:0]);

  // Find older entries of the same ID
  always @(*) begin : older_search
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_match[i] = valid_reg[i] && !free_vec[i] && (id_reg[i] == alloc_id);
    end
  end

  // Match an R beat to the oldest transaction of its ID. A beat registered in the
  // cycle before isolation is still applied, so a read whose last beat it is completes.
  always @(*) begin : beat_match
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit[i] = r_valid_reg && valid_reg[i] && memory_reg[i] &&
          (id_reg[i] == r_id_reg) && ((older_reg[i] & memory_reg) == {ENTRIES{1'b0}});
    end
  end

  always @(*) begin : beat_select
    integer i;

    hit_slot  = {SLOT_W{1'b0}};
    hit_addr  = 8'd0;
    hit_index = {INDEX_W{1'b0}};
    hit_fixed = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (hit[i]) begin
        hit_slot  = i[SLOT_W-1:0];
        hit_addr  = beat_addr_reg[i];
        hit_index = fixed_reg[i] ? beat_count_reg[i] : (beat_addr_reg[i][7:5] - start_word_reg[i]);
        hit_fixed = fixed_reg[i];
      end
    end
  end

  // Step the beat address
  always @(*) begin : beat_step
    integer i;

    burst_bytes  = 8'd1;
    aligned_addr = hit_addr;
    next_addr    = hit_addr;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (hit[i]) begin
        burst_bytes = 8'd1 << size_reg[i];
        aligned_addr = hit_addr & ~((8'd1 << size_reg[i]) - 8'd1);
        next_addr = fixed_reg[i] ? hit_addr : (aligned_addr + burst_bytes);
      end
    end
  end

  // Keep only the active lanes of the beat
  assign hit_lanes = (~({`MAR_AXI_STRB_W{1'b1}} << burst_bytes[4:0]) << aligned_addr[3:0]) &
      ({`MAR_AXI_STRB_W{1'b1}} << hit_addr[3:0]);

  // Merge the beat into its word
  reg [`MAR_DATA_W-1:0] word_merged;
  wire word_write;
  wire hit_any;

  assign hit_any = |hit;

  always @(*) begin : beat_merge
    integer b;

    word_merged = word_open_reg[hit_slot] ? word_reg[hit_slot] : {`MAR_DATA_W{1'b0}};
    for (b = 0; b < `MAR_AXI_STRB_W; b = b + 1) begin
      if (hit_lanes[b]) begin
        if (hit_addr[4]) begin
          word_merged[HALF_W+8*b+:8] = r_data_reg[8*b+:8];
        end else begin
          word_merged[8*b+:8] = r_data_reg[8*b+:8];
        end
      end
    end
  end

  // Write a word once its last beat is in
  assign word_write = hit_any && (hit_fixed || r_last_reg || (next_addr[7:5] != hit_addr[7:5]));

  always @(posedge clk) begin
    if (hit_any && !word_write) begin
      word_reg[hit_slot] <= word_merged;
    end
  end

  // Register the R channel
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_resp_reg <= m_axi_rresp;
      r_last_reg <= m_axi_rlast;
    end
  end

  // Output queues per lane
  wire [1:0] out_push;
  // Room is counted ahead of each push, so the ready outputs are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_in[0:1];
  wire [OUT_W-1:0] out_data[0:1];
  wire [1:0] out_level[0:1];
  wire [1:0] out_room;

  // Release complete packets in ID order
  wire [ENTRIES-1:0] releasable;
  // Only the index of the winner is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRIES-1:0] release_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] release_slot;
  wire release_lane;
  wire release_take;
  wire [`MAR_FLITS_W-1:0] release_flits;

  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_release
      assign releasable[slot] = valid_reg[slot] && done_reg[slot] && !sending_entry_reg[slot] &&
          (older_reg[slot] == {ENTRIES{1'b0}}) && out_room[entry_lane[slot]] &&
          !sending_reg[entry_lane[slot]];
    end
  endgenerate

  mar_rr_arb #(
      .N(ENTRIES),
      .INDEX_W(SLOT_W)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(releasable),
      .advance(release_take),
      .grant(release_grant),
      .grant_index(release_slot)
  );

  assign release_take = |releasable;
  assign release_lane = entry_lane[release_slot];
  assign release_flits = resp_reg[release_slot][1] ? {`MAR_FLITS_W{1'b0}} : flits_reg[release_slot];

  // Keep the response heads in a register file, read as the entry is released
  wire [RECORD_W-1:0] stored_head;
  reg [`MAR_FLIT_W-1:0] release_head;
  reg head_pending_reg;
  reg head_send_reg;
  reg head_lane_reg;
  reg head_tail_reg;
  reg [`MAR_RESP_W-1:0] head_resp_reg;
  wire release_headless;

  mar_ram_tp #(
      .DEPTH (HEAD_ROWS),
      .WIDTH (RECORD_W),
      .ADDR_W(HEAD_ROW_W)
  ) u_heads (
      .clk(clk),
      .write(alloc_valid),
      .write_addr({{(HEAD_ROW_W - SLOT_W) {1'b0}}, alloc_slot}),
      .write_data({alloc_head[`MAR_F_STRB], alloc_head[HEADER_W-1:0]}),
      .read(release_take),
      .read_addr({{(HEAD_ROW_W - SLOT_W) {1'b0}}, release_slot}),
      .read_data(stored_head)
  );

  // Send a packet of two or more data flits without its head flit
  assign release_headless = release_flits[`MAR_FLITS_W-1:1] != {(`MAR_FLITS_W - 1) {1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_pending_reg <= 1'b0;
    end else begin
      head_pending_reg <= release_take;
    end
  end

  always @(posedge clk) begin
    if (release_take) begin
      head_send_reg <= !release_headless;
      head_lane_reg <= release_lane;
      head_tail_reg <= release_flits == {`MAR_FLITS_W{1'b0}};
      head_resp_reg <= resp_reg[release_slot];
    end
  end

  // Rebuild the head a cycle after the release
  always @(*) begin
    release_head = {`MAR_FLIT_W{1'b0}};
    release_head[`MAR_F_STRB] = stored_head[RECORD_W-1:HEADER_W];
    release_head[HEADER_W-1:0] = stored_head[HEADER_W-1:0];
    release_head[`MAR_RT_HEADER] = head_send_reg;
    release_head[`MAR_H_RESP] = head_resp_reg;
  end

  // Keep the router and reorder fields per lane for the first two data flits
  reg [`MAR_STRB_W-1:0] route_fields_reg[0:1];
  reg [`MAR_H_ORDER_W-1:0] order_fields_reg[0:1];

  always @(posedge clk) begin : fields_capture
    integer l;

    for (l = 0; l < 2; l = l + 1) begin
      if (head_pending_reg && (head_lane_reg == l[0])) begin
        route_fields_reg[l] <= release_head[`MAR_F_STRB];
        order_fields_reg[l] <= release_head[`MAR_H_ORDER_W-1:0];
      end
    end
  end

  // Read one data flit per cycle, never from the bank an R word is written to
  wire [1:0] read_request;
  wire read_pick;
  wire read_issue;
  wire [SLOT_W-1:0] read_slot;
  wire [INDEX_W-1:0] read_index;
  wire [`MAR_FLITS_W-1:0] read_last_index;
  wire read_tail;

  assign read_request[0] = sending_reg[0] && out_room[0] &&
      !(word_write && (hit_index[0] == send_index_reg[0][0]));
  assign read_request[1] = sending_reg[1] && out_room[1] &&
      !(word_write && (hit_index[0] == send_index_reg[1][0]));

  mar_ni_tgt_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .issue(read_issue),
      .lane(read_pick),
      .landing(pending)
  );

  assign read_slot = send_slot_reg[read_pick];
  assign read_index = send_index_reg[read_pick];
  assign read_last_index = flits_reg[read_slot] - 1'b1;
  assign read_tail = {1'b0, read_index} == read_last_index;

  // Two banks, even and odd flits of a packet
  wire [1:0] bank_enable;
  wire [1:0] bank_write;
  wire [ROW_W-1:0] bank_row[0:1];
  wire [`MAR_DATA_W-1:0] bank_data[0:1];
  wire [ROW_W-1:0] write_row;
  wire [ROW_W-1:0] read_row;

  assign write_row = ({{(ROW_W - SLOT_W) {1'b0}}, hit_slot} << (INDEX_W - 1)) |
      {{(ROW_W - INDEX_W + 1) {1'b0}}, hit_index[INDEX_W-1:1]};
  assign read_row = ({{(ROW_W - SLOT_W) {1'b0}}, read_slot} << (INDEX_W - 1)) |
      {{(ROW_W - INDEX_W + 1) {1'b0}}, read_index[INDEX_W-1:1]};

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign bank_write[bank] = word_write && (hit_index[0] == bank);
      assign bank_enable[bank] = bank_write[bank] || (read_issue && (read_index[0] == bank));
      assign bank_row[bank] = bank_write[bank] ? write_row : read_row;

      mar_ram_sp #(
          .DEPTH (BANK_ROWS),
          .WIDTH (`MAR_DATA_W),
          .ADDR_W(ROW_W)
      ) u_data (
          .clk(clk),
          .ce(bank_enable[bank]),
          .we(bank_write[bank]),
          .addr(bank_row[bank]),
          .wdata(word_merged),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  // Push heads and read data into the lane queues
  // The first data flit of a packet without a head flit carries the router fields and the
  // second the reorder fields. Later data flits carry a zero strobe field.
  wire [1:0] head_push;
  wire [`MAR_STRB_W-1:0] data_strobe[0:1];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_out
      assign head_push[lane] = head_pending_reg && head_send_reg && (head_lane_reg == lane);
      assign data_strobe[lane] = pending_first_reg ? route_fields_reg[lane] :
          (pending_second_reg ? order_fields_reg[lane] : {`MAR_STRB_W{1'b0}});
      assign out_room[lane] = {1'b0, out_level[lane]} + {2'b00, pending[lane]} +
          {2'b00, head_push[lane]} < OUT_DEPTH;
      assign out_push[lane] = pending[lane] || head_push[lane];
      assign out_in[lane] = pending[lane] ?
          {pending_first_reg, pending_tail_reg, data_strobe[lane], bank_data[pending_bank_reg]} :
          {1'b1, head_tail_reg, release_head};

      mar_fifo #(
          .WIDTH  (OUT_W),
          .DEPTH  (OUT_DEPTH),
          .COUNT_W(2)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(out_push[lane]),
          .s_ready(out_ready[lane]),
          .s_data(out_in[lane]),
          .m_valid(m_flit_valid[lane]),
          .m_ready(m_flit_ready[lane]),
          .m_data(out_data[lane]),
          .level(out_level[lane])
      );

      assign m_flit_head[lane] = out_data[lane][OUT_W-1];
      assign m_flit_tail[lane] = out_data[lane][OUT_W-2];
    end
  endgenerate

  assign m_flit0_data = out_data[0][`MAR_FLIT_W-1:0];
  assign m_flit1_data = out_data[1][`MAR_FLIT_W-1:0];

  // Step the lane cursors
  always @(posedge clk) begin : cursor_update
    integer l;

    if (!rst_n) begin
      sending_reg <= 2'b00;
      send_slot_reg[0] <= {SLOT_W{1'b0}};
      send_slot_reg[1] <= {SLOT_W{1'b0}};
      send_index_reg[0] <= {INDEX_W{1'b0}};
      send_index_reg[1] <= {INDEX_W{1'b0}};
      pending_bank_reg <= 1'b0;
      pending_tail_reg <= 1'b0;
      pending_first_reg <= 1'b0;
      pending_second_reg <= 1'b0;
    end else begin
      if (read_issue) begin
        pending_bank_reg <= read_index[0];
        pending_tail_reg <= read_tail;
        pending_first_reg <= (read_index == {INDEX_W{1'b0}}) && !read_tail;
        pending_second_reg <= read_index == {{(INDEX_W - 1) {1'b0}}, 1'b1};
      end
      for (l = 0; l < 2; l = l + 1) begin
        if (read_issue && (read_pick == l[0])) begin
          send_index_reg[l] <= send_index_reg[l] + 1'b1;
          if (read_tail) begin
            sending_reg[l] <= 1'b0;
          end
        end
        if (release_take && (release_lane == l[0]) && (release_flits != {`MAR_FLITS_W{1'b0}})) begin
          sending_reg[l] <= 1'b1;
          send_slot_reg[l] <= release_slot;
          send_index_reg[l] <= {INDEX_W{1'b0}};
        end
      end
    end
  end

  // Raise each entry's response
  // A read cut off by isolation keeps the most severe of SLVERR and its beat responses, so a
  // beat taken in the first cycle of isolation cannot leave it at OKAY or EXOKAY.
  reg [ENTRIES-1:0] cut;
  reg [`MAR_RESP_W-1:0] resp_next[0:ENTRIES-1];

  always @(*) begin : resp_merge
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      cut[i] = tile_isolated && valid_reg[i] && memory_reg[i] && !(hit[i] && r_last_reg);
      resp_next[i] = resp_reg[i];
      if (hit[i] && (r_resp_reg > resp_next[i])) begin
        resp_next[i] = r_resp_reg;
      end
      if (cut[i] && (resp_next[i] < `MAR_RESP_SLVERR)) begin
        resp_next[i] = `MAR_RESP_SLVERR;
      end
    end
  end

  // Free a slot after its last flit is read
  always @(*) begin : free_select
    integer i;

    free_vec = {ENTRIES{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if ((release_take && (release_flits == {`MAR_FLITS_W{1'b0}}) && release_slot == i[SLOT_W-1:0]) ||
          (read_issue && read_tail && read_slot == i[SLOT_W-1:0])) begin
        free_vec[i] = 1'b1;
      end
    end
  end

  // Update the entries
  always @(posedge clk) begin : entry_update
    integer i;
    integer j;

    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      memory_reg <= {ENTRIES{1'b0}};
      done_reg <= {ENTRIES{1'b0}};
      sending_entry_reg <= {ENTRIES{1'b0}};
      word_open_reg <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        older_reg[i] <= {ENTRIES{1'b0}};
        resp_reg[i] <= `MAR_RESP_OKAY;
        beat_count_reg[i] <= {INDEX_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (free_vec[j]) begin
            older_reg[i][j] <= 1'b0;
          end
        end

        if (release_take && release_slot == i[SLOT_W-1:0]) begin
          sending_entry_reg[i] <= 1'b1;
        end

        if (free_vec[i]) begin
          valid_reg[i] <= 1'b0;
          done_reg[i] <= 1'b0;
          sending_entry_reg[i] <= 1'b0;
        end

        // Answer transactions left at a reset memory with SLVERR. They still
        // leave in ID order through the older mask.
        if (cut[i]) begin
          memory_reg[i] <= 1'b0;
          done_reg[i]   <= 1'b1;
        end

        if (cut[i] || hit[i]) begin
          resp_reg[i] <= resp_next[i];
        end

        if (hit[i]) begin
          beat_count_reg[i] <= beat_count_reg[i] + 1'b1;
          word_open_reg[i]  <= !word_write;
          if (r_last_reg) begin
            memory_reg[i] <= 1'b0;
            done_reg[i]   <= 1'b1;
          end
        end

        if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
          valid_reg[i] <= 1'b1;
          memory_reg[i] <= alloc_memory;
          done_reg[i] <= !alloc_memory;
          sending_entry_reg[i] <= 1'b0;
          word_open_reg[i] <= 1'b0;
          resp_reg[i] <= alloc_memory ? `MAR_RESP_OKAY : alloc_resp;
          beat_count_reg[i] <= {INDEX_W{1'b0}};
          older_reg[i] <= alloc_match;
        end
      end
    end
  end

  // Capture burst fields and step beat addresses
  always @(posedge clk) begin : entry_capture
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
        id_reg[i] <= alloc_id;
        lane_reg[i] <= alloc_head[`MAR_H_LANE];
        flits_reg[i] <= alloc_head[`MAR_H_FLITS];
        start_word_reg[i] <= alloc_addr[7:5];
        size_reg[i] <= alloc_size;
        fixed_reg[i] <= alloc_burst == `MAR_BURST_FIXED;
        beat_addr_reg[i] <= alloc_addr;
      end else if (hit[i]) begin
        beat_addr_reg[i] <= next_addr;
      end
    end
  end

  assign memory_busy = |memory_reg;

endmodule

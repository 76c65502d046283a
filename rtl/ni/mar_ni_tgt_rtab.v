// Target read table and response buffer

`include "mar_defs.vh"

module mar_ni_tgt_rtab (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,

    output wire alloc_ready,
    input wire alloc_valid,
    input wire alloc_memory,
    input wire [`MAR_RESP_W-1:0] alloc_resp,
    input wire [`MAR_M_ID_W-1:0] alloc_id,
    input wire [`MAR_H_USED_W-1:0] alloc_head,
    input wire [7:0] alloc_addr,
    input wire [`MAR_LEN_W-1:0] alloc_len,
    input wire [`MAR_SIZE_W-1:0] alloc_size,
    input wire [`MAR_BURST_W-1:0] alloc_burst,

    input wire [`MAR_M_ID_W-1:0] m_axi_rid,
    input wire [`MAR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`MAR_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    output wire m_flit_valid,
    output wire m_flit_lane,
    output wire m_flit_head,
    output wire m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input wire m_flit_ready,

    output wire idle
);

  localparam ENTRIES = 4;
  localparam SLOT_W = 2;
  localparam INDEX_W = 3;
  localparam ROWS = ENTRIES * `MAR_PKT_FLITS;
  localparam ROW_W = SLOT_W + INDEX_W;
  localparam HALF_W = `MAR_AXI_DATA_W;

  // Entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] memory_reg;
  reg [ENTRIES-1:0] done_reg;
  reg [`MAR_RESP_W-1:0] resp_reg[0:ENTRIES-1];
  reg [`MAR_M_ID_W-1:0] id_reg[0:ENTRIES-1];
  reg [`MAR_H_USED_W-1:0] head_reg[0:ENTRIES-1];
  reg [7:0] start_reg[0:ENTRIES-1];
  reg [7:0] last_reg[0:ENTRIES-1];
  reg [`MAR_SIZE_W-1:0] size_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] fixed_reg;
  reg [7:0] beat_addr_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] beat_count_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] older_reg[0:ENTRIES-1];

  // Registered R beat
  reg r_valid_reg;
  reg [`MAR_M_ID_W-1:0] r_id_reg;
  reg [`MAR_AXI_DATA_W-1:0] r_data_reg;
  reg [`MAR_RESP_W-1:0] r_resp_reg;
  reg r_last_reg;

  // Packet data, split in halves to keep each array at 4 Kbit
  reg [HALF_W-1:0] low_reg[0:ROWS-1];
  reg [HALF_W-1:0] high_reg[0:ROWS-1];

  // Injection state
  reg sending_reg;
  reg [SLOT_W-1:0] send_slot_reg;
  reg [INDEX_W-1:0] send_index_reg;

  reg [SLOT_W-1:0] alloc_slot;
  reg [ENTRIES-1:0] alloc_match;
  reg [ENTRIES-1:0] hit;
  reg [SLOT_W-1:0] hit_slot;
  reg [7:0] hit_addr;
  reg [INDEX_W-1:0] hit_index;
  reg [7:0] aligned_addr;
  reg [7:0] next_addr;
  reg [7:0] burst_bytes;
  wire [`MAR_AXI_STRB_W-1:0] hit_lanes;
  reg [12:0] burst_end;
  wire [7:0] alloc_aligned;
  wire [ENTRIES-1:0] releasable;
  wire [ENTRIES-1:0] release_grant;
  reg [SLOT_W-1:0] release_slot;
  wire [SLOT_W-1:0] out_slot;
  wire [`MAR_FLITS_W-1:0] out_flits;
  wire out_error;
  wire [INDEX_W-1:0] out_last_index;
  wire head_take;
  wire data_take;
  reg [ENTRIES-1:0] free_vec;
  wire [ROW_W-1:0] out_row;
  reg [4:0] strobe_low;
  reg [4:0] strobe_high;
  wire [`MAR_STRB_W-1:0] out_strobe;
  reg [`MAR_H_USED_W-1:0] out_head;
  wire [2:0] out_word;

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

  assign alloc_ready = !(&valid_reg);

  // Find older entries of the same ID
  always @(*) begin : older_search
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_match[i] = valid_reg[i] && !free_vec[i] && (id_reg[i] == alloc_id);
    end
  end

  // Locate the last byte of the burst within its window
  assign alloc_aligned = alloc_addr & ~((8'd1 << alloc_size) - 8'd1);

  always @(*) begin
    burst_end = ({5'd0, alloc_len} + 13'd1) << alloc_size;
    burst_end = burst_end + {5'd0, alloc_aligned} - 13'd1;
  end

  // Match an R beat to the oldest transaction of its ID
  always @(*) begin : beat_match
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit[i] = r_valid_reg && !tile_isolated && valid_reg[i] && memory_reg[i] &&
          (id_reg[i] == r_id_reg) && ((older_reg[i] & memory_reg) == {ENTRIES{1'b0}});
    end
  end

  always @(*) begin : beat_select
    integer i;

    hit_slot  = {SLOT_W{1'b0}};
    hit_addr  = 8'd0;
    hit_index = {INDEX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (hit[i]) begin
        hit_slot  = i[SLOT_W-1:0];
        hit_addr  = beat_addr_reg[i];
        hit_index = fixed_reg[i] ? beat_count_reg[i] : (beat_addr_reg[i][7:5] - start_reg[i][7:5]);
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

  // Narrow beats of one word share a half, so the beat is written byte by
  // byte to avoid overwriting the lanes of the beat before it.
  always @(posedge clk) begin : beat_store
    integer b;

    for (b = 0; b < `MAR_AXI_STRB_W; b = b + 1) begin
      if ((|hit) && hit_lanes[b]) begin
        if (hit_addr[4]) begin
          high_reg[{hit_slot, hit_index}][8*b+:8] <= r_data_reg[8*b+:8];
        end else begin
          low_reg[{hit_slot, hit_index}][8*b+:8] <= r_data_reg[8*b+:8];
        end
      end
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

  // Release complete packets in ID order
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_release
      assign releasable[slot] = valid_reg[slot] && done_reg[slot] &&
          (older_reg[slot] == {ENTRIES{1'b0}}) && !(sending_reg && send_slot_reg == slot);
    end
  endgenerate

  mar_rr_arb #(
      .N(ENTRIES)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(releasable),
      .advance(head_take),
      .grant(release_grant)
  );

  always @(*) begin : release_select
    integer i;

    release_slot = {SLOT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (release_grant[i]) begin
        release_slot = i[SLOT_W-1:0];
      end
    end
  end

  // Build the outgoing flit
  assign out_slot = sending_reg ? send_slot_reg : release_slot;
  assign out_error = resp_reg[out_slot][1];
  assign out_flits = out_error ? {`MAR_FLITS_W{1'b0}} : head_reg[out_slot][`MAR_H_FLITS];
  assign out_last_index = out_flits[INDEX_W-1:0] - 1'b1;
  assign out_row = {send_slot_reg, send_index_reg};
  assign out_word = start_reg[send_slot_reg][7:5] + send_index_reg;

  always @(*) begin
    out_head = head_reg[out_slot];
    out_head[`MAR_H_RESP] = resp_reg[out_slot];
  end

  // Derive strobes from the burst shape
  always @(*) begin
    if (fixed_reg[send_slot_reg]) begin
      strobe_low = start_reg[send_slot_reg][4:0];
      strobe_high = (start_reg[send_slot_reg][4:0] & ~((5'd1 << size_reg[send_slot_reg]) - 5'd1)) +
          ((5'd1 << size_reg[send_slot_reg]) - 5'd1);
    end else begin
      strobe_low = (send_index_reg == {INDEX_W{1'b0}}) ? start_reg[send_slot_reg][4:0] : 5'd0;
      strobe_high = (out_word == last_reg[send_slot_reg][7:5]) ? last_reg[send_slot_reg][4:0] : 5'd31;
    end
  end

  assign out_strobe = ({`MAR_STRB_W{1'b1}} << strobe_low) & ({`MAR_STRB_W{1'b1}} >> (5'd31 - strobe_high));

  assign m_flit_valid = sending_reg || (|releasable);
  assign m_flit_lane = head_reg[out_slot][`MAR_H_LANE];
  assign m_flit_head = !sending_reg;
  assign m_flit_tail = sending_reg ? (send_index_reg == out_last_index) : (out_flits == {`MAR_FLITS_W{1'b0}});
  assign m_flit_data = sending_reg ? {out_strobe, high_reg[out_row], low_reg[out_row]} :
      {{(`MAR_FLIT_W - `MAR_H_USED_W) {1'b0}}, out_head};

  assign head_take = m_flit_valid && m_flit_ready && !sending_reg;
  assign data_take = m_flit_valid && m_flit_ready && sending_reg;

  // Free a slot after its tail
  always @(*) begin : free_select
    integer i;

    free_vec = {ENTRIES{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if ((head_take && m_flit_tail && release_slot == i[SLOT_W-1:0]) || (data_take && m_flit_tail && send_slot_reg == i[SLOT_W-1:0])) begin
        free_vec[i] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg <= 1'b0;
      send_slot_reg <= {SLOT_W{1'b0}};
      send_index_reg <= {INDEX_W{1'b0}};
    end else if (head_take && !m_flit_tail) begin
      sending_reg <= 1'b1;
      send_slot_reg <= release_slot;
      send_index_reg <= {INDEX_W{1'b0}};
    end else if (data_take) begin
      sending_reg <= !m_flit_tail;
      send_index_reg <= send_index_reg + 1'b1;
    end
  end

  // Update the entries
  always @(posedge clk) begin : entry_update
    integer i;
    integer j;

    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      memory_reg <= {ENTRIES{1'b0}};
      done_reg   <= {ENTRIES{1'b0}};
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

        if (free_vec[i]) begin
          valid_reg[i] <= 1'b0;
          done_reg[i]  <= 1'b0;
        end

        // Answer transactions left at a reset memory with SLVERR. They still
        // leave in ID order through the older mask.
        if (tile_isolated && valid_reg[i] && memory_reg[i]) begin
          memory_reg[i] <= 1'b0;
          done_reg[i]   <= 1'b1;
          resp_reg[i]   <= `MAR_RESP_SLVERR;
        end

        if (hit[i]) begin
          beat_count_reg[i] <= beat_count_reg[i] + 1'b1;
          if (r_resp_reg > resp_reg[i]) begin
            resp_reg[i] <= r_resp_reg;
          end
          if (r_last_reg) begin
            memory_reg[i] <= 1'b0;
            done_reg[i]   <= 1'b1;
          end
        end

        if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
          valid_reg[i] <= 1'b1;
          memory_reg[i] <= alloc_memory;
          done_reg[i] <= !alloc_memory;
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
        head_reg[i] <= alloc_head;
        start_reg[i] <= alloc_addr;
        last_reg[i] <= burst_end[7:0];
        size_reg[i] <= alloc_size;
        fixed_reg[i] <= alloc_burst == `MAR_BURST_FIXED;
        beat_addr_reg[i] <= alloc_addr;
      end else if (hit[i]) begin
        beat_addr_reg[i] <= next_addr;
      end
    end
  end

  assign idle = !(|valid_reg);

endmodule

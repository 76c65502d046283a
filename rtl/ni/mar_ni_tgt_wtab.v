// Target write table and response queue

`include "mar_defs.vh"

module mar_ni_tgt_wtab (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,

    output wire alloc_ready,
    input wire alloc_valid,
    input wire alloc_memory,
    input wire [`MAR_RESP_W-1:0] alloc_resp,
    input wire [`MAR_M_ID_W-1:0] alloc_id,
    input wire [`MAR_H_USED_W-1:0] alloc_head,

    input wire [`MAR_M_ID_W-1:0] m_axi_bid,
    input wire [`MAR_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    output wire m_flit_valid,
    output wire m_flit_lane,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input wire m_flit_ready,

    output wire idle
);

  localparam ENTRIES = 8;
  localparam SLOT_W = 3;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] RESERVE_LIMIT = ENTRIES;

  // Entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] memory_reg;
  reg [ENTRIES-1:0] done_reg;
  reg [`MAR_RESP_W-1:0] resp_reg[0:ENTRIES-1];
  reg [`MAR_M_ID_W-1:0] id_reg[0:ENTRIES-1];
  reg [`MAR_H_USED_W-1:0] head_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] older_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] reserved_reg;
  reg [COUNT_W-1:0] reserved_next;

  // Registered B response
  reg b_valid_reg;
  reg [`MAR_M_ID_W-1:0] b_id_reg;
  reg [`MAR_RESP_W-1:0] b_resp_reg;

  reg [SLOT_W-1:0] alloc_slot;
  reg [ENTRIES-1:0] alloc_match;
  reg [ENTRIES-1:0] hit;
  wire [ENTRIES-1:0] releasable;
  wire [ENTRIES-1:0] release_grant;
  reg [SLOT_W-1:0] release_slot;
  wire release_valid;
  reg [`MAR_H_USED_W-1:0] release_head;
  wire queue_valid;
  wire [`MAR_H_USED_W-1:0] queue_head;
  // Status outputs of the FIFOs are read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire [COUNT_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_pop;

  assign m_axi_bready = 1'b1;

  // Reserve queue space for every accepted write
  assign alloc_ready = reserved_reg != RESERVE_LIMIT;
  assign queue_pop = queue_valid && m_flit_ready;

  always @(*) begin
    reserved_next = reserved_reg;
    if (alloc_valid) begin
      reserved_next = reserved_next + 1'b1;
    end
    if (queue_pop) begin
      reserved_next = reserved_next - 1'b1;
    end
  end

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

  // Find older entries of the same ID
  always @(*) begin : older_search
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_match[i] = valid_reg[i] && !release_grant[i] && (id_reg[i] == alloc_id);
    end
  end

  // Match a B to the oldest write of its ID
  always @(*) begin : response_match
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit[i] = b_valid_reg && !tile_isolated && valid_reg[i] && memory_reg[i] &&
          (id_reg[i] == b_id_reg) && ((older_reg[i] & memory_reg) == {ENTRIES{1'b0}});
    end
  end

  // Register the B channel
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  // Release answered writes in ID order
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_release
      assign releasable[slot] = valid_reg[slot] && done_reg[slot] &&
          (older_reg[slot] == {ENTRIES{1'b0}});
    end
  endgenerate

  mar_rr_arb #(
      .N(ENTRIES)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(releasable),
      .advance(1'b1),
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

  assign release_valid = |releasable;

  always @(*) begin
    release_head = head_reg[release_slot];
    release_head[`MAR_H_RESP] = resp_reg[release_slot];
  end

  // Queue responses in release order
  mar_fifo #(
      .WIDTH  (`MAR_H_USED_W),
      .DEPTH  (ENTRIES),
      .COUNT_W(COUNT_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(release_valid),
      .s_ready(queue_ready),
      .s_data(release_head),
      .m_valid(queue_valid),
      .m_ready(m_flit_ready),
      .m_data(queue_head),
      .level(queue_level)
  );

  assign m_flit_valid = queue_valid;
  assign m_flit_lane  = queue_head[`MAR_H_LANE];
  assign m_flit_data  = {{(`MAR_FLIT_W - `MAR_H_USED_W) {1'b0}}, queue_head};

  // Update the entries
  always @(posedge clk) begin : entry_update
    integer i;
    integer j;

    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      memory_reg <= {ENTRIES{1'b0}};
      done_reg <= {ENTRIES{1'b0}};
      reserved_reg <= {COUNT_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        older_reg[i] <= {ENTRIES{1'b0}};
        resp_reg[i]  <= `MAR_RESP_OKAY;
      end
    end else begin
      reserved_reg <= reserved_next;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (release_grant[j]) begin
            older_reg[i][j] <= 1'b0;
          end
        end

        if (release_grant[i]) begin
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
          memory_reg[i] <= 1'b0;
          done_reg[i]   <= 1'b1;
          resp_reg[i]   <= b_resp_reg;
        end

        if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
          valid_reg[i]  <= 1'b1;
          memory_reg[i] <= alloc_memory;
          done_reg[i]   <= !alloc_memory;
          resp_reg[i]   <= alloc_memory ? `MAR_RESP_OKAY : alloc_resp;
          older_reg[i]  <= alloc_match;
        end
      end
    end
  end

  always @(posedge clk) begin : entry_capture
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
        id_reg[i]   <= alloc_id;
        head_reg[i] <= alloc_head;
      end
    end
  end

  assign idle = !(|valid_reg) && !queue_valid;

endmodule

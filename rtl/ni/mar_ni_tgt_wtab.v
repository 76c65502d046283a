// Target write table and response queue

`include "mar_defs.vh"

module mar_ni_tgt_wtab (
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

    input wire [`MAR_M_ID_W-1:0] m_axi_bid,
    input wire [`MAR_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    output wire [1:0] m_flit_valid,
    output wire [`MAR_FLIT_W-1:0] m_flit0_data,
    output wire [`MAR_FLIT_W-1:0] m_flit1_data,
    input wire [1:0] m_flit_ready,

    output wire memory_busy
);

  localparam ENTRIES = 16;
  localparam SLOT_W = 4;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_PTR_W = 3;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] RESERVE_LIMIT = QUEUE_DEPTH;

  // A response header has no field above AXI_ID
  localparam HEADER_W = 44;
  localparam HEAD_W = `MAR_STRB_W + HEADER_W;
  localparam ROW_W = 5;
  localparam [2:0] OUT_DEPTH = 3'd3;

  // Entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] memory_reg;
  reg [ENTRIES-1:0] done_reg;
  reg [ENTRIES-1:0] queued_reg;
  reg [ENTRIES-1:0] fresh_reg;
  reg [ENTRIES-1:0] lane_reg;
  reg [`MAR_RESP_W-1:0] resp_reg[0:ENTRIES-1];
  reg [`MAR_M_ID_W-1:0] id_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] older_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] reserved_reg[0:1];
  reg [COUNT_W-1:0] reserved_next[0:1];

  // Registered B response
  reg b_valid_reg;
  reg [`MAR_M_ID_W-1:0] b_id_reg;
  reg [`MAR_RESP_W-1:0] b_resp_reg;

  reg [SLOT_W-1:0] alloc_slot;
  reg [ENTRIES-1:0] alloc_match;
  reg [ENTRIES-1:0] hit;
  wire [ENTRIES-1:0] unblocked;
  wire [ENTRIES-1:0] ready;
  wire [ENTRIES-1:0] fresh_ready;
  wire [ENTRIES-1:0] waiting_ready;
  wire [ENTRIES-1:0] record_memory;
  reg [ENTRIES-1:0] waiting_pick;
  wire [ENTRIES-1:0] record_fresh;
  wire [ENTRIES-1:0] record;
  reg [SLOT_W-1:0] memory_slot;
  reg [SLOT_W-1:0] fresh_slot;
  reg [SLOT_W-1:0] waiting_slot;
  wire memory_valid;
  wire fresh_valid;
  wire waiting_valid;
  wire memory_lane;
  wire fresh_lane;
  wire waiting_lane;
  wire alloc_lane;
  wire [ENTRIES-1:0] held;
  wire [1:0] queue_pop;

  assign m_axi_bready = 1'b1;

  // Reserve a place in the lane's queue for every accepted write
  assign alloc_lane = alloc_head[`MAR_H_LANE];
  assign held = valid_reg | queued_reg;
  assign alloc_ready[0] = !(&held) && (reserved_reg[0] != RESERVE_LIMIT);
  assign alloc_ready[1] = !(&held) && (reserved_reg[1] != RESERVE_LIMIT);

  always @(*) begin : reserve_count
    integer lane;

    for (lane = 0; lane < 2; lane = lane + 1) begin
      reserved_next[lane] = reserved_reg[lane];
      if (alloc_valid && (alloc_lane == lane[0])) begin
        reserved_next[lane] = reserved_next[lane] + 1'b1;
      end
      if (queue_pop[lane]) begin
        reserved_next[lane] = reserved_next[lane] - 1'b1;
      end
    end
  end

  // Pick a free slot
  always @(*) begin : free_search
    integer i;

    alloc_slot = {SLOT_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!held[i]) begin
        alloc_slot = i[SLOT_W-1:0];
      end
    end
  end

  // Find older entries of the same ID
  always @(*) begin : older_search
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_match[i] = valid_reg[i] && !record[i] && (id_reg[i] == alloc_id);
    end
  end

  // Match a B to the oldest write of its ID. A B registered in the cycle before
  // isolation is still applied, because the memory answered before its reset.
  always @(*) begin : response_match
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit[i] = b_valid_reg && valid_reg[i] && memory_reg[i] &&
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

  // Find answered entries whose older writes of the same ID are recorded
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_ready
      assign unblocked[slot] = older_reg[slot] == {ENTRIES{1'b0}};
      assign ready[slot] = valid_reg[slot] && done_reg[slot] && unblocked[slot];
      assign record_memory[slot] = hit[slot] && unblocked[slot];
    end
  endgenerate

  // Record a memory B in the cycle it is matched, ahead of any other answer
  assign memory_valid = |record_memory;
  assign memory_lane  = lane_reg[memory_slot];

  always @(*) begin : memory_encode
    integer i;

    memory_slot = {SLOT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (record_memory[i]) begin
        memory_slot = memory_slot | i[SLOT_W-1:0];
      end
    end
  end

  // Record a generated answer in the cycle after its allocation
  assign fresh_ready  = ready & fresh_reg;
  assign record_fresh = fresh_ready;
  assign fresh_valid  = |record_fresh;
  assign fresh_lane   = lane_reg[fresh_slot];

  always @(*) begin : fresh_encode
    integer i;

    fresh_slot = {SLOT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (record_fresh[i]) begin
        fresh_slot = fresh_slot | i[SLOT_W-1:0];
      end
    end
  end

  // Record one waiting answer per cycle, lowest slot first. These are answers
  // that were blocked by an older write of their ID, and SLVERR answers given
  // at isolation. They have a port of their own, so they never starve.
  assign waiting_ready = ready & ~fresh_reg;

  always @(*) begin : waiting_search
    integer i;

    waiting_pick = {ENTRIES{1'b0}};
    waiting_slot = {SLOT_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (waiting_ready[i]) begin
        waiting_pick = {ENTRIES{1'b0}};
        waiting_pick[i] = 1'b1;
        waiting_slot = i[SLOT_W-1:0];
      end
    end
  end

  assign waiting_valid = |waiting_ready;
  assign waiting_lane = lane_reg[waiting_slot];
  assign record = record_memory | record_fresh | waiting_pick;

  // Keep the response heads in a register file, read by entry
  wire [1:0] order_valid;
  wire [SLOT_W-1:0] order_slot[0:1];
  wire [1:0] order_pop;
  // Status outputs of the FIFOs are read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] order_level[0:1];
  wire [1:0] queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] queue_valid;
  wire [HEAD_W-1:0] queue_head[0:1];
  wire [1:0] queue_level[0:1];
  wire [HEAD_W-1:0] stored_head;
  reg [`MAR_RESP_W-1:0] fetch_resp_reg;
  wire [1:0] fetching;
  wire [1:0] fetch_want;
  wire fetch_issue;
  wire fetch_lane;
  wire [SLOT_W-1:0] fetch_slot;
  reg [HEAD_W-1:0] fetched_head;

  mar_ram_tp #(
      .DEPTH (32),
      .WIDTH (HEAD_W),
      .ADDR_W(ROW_W)
  ) u_heads (
      .clk(clk),
      .write(alloc_valid),
      .write_addr({1'b0, alloc_slot}),
      .write_data({alloc_head[`MAR_F_STRB], alloc_head[HEADER_W-1:0]}),
      .read(fetch_issue),
      .read_addr({1'b0, fetch_slot}),
      .read_data(stored_head)
  );

  // Queue recorded entries per lane in answer order
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_order
      mar_ni_tgt_worder #(
          .WIDTH  (SLOT_W),
          .DEPTH  (QUEUE_DEPTH),
          .PTR_W  (QUEUE_PTR_W),
          .COUNT_W(COUNT_W)
      ) u_order (
          .clk(clk),
          .rst_n(rst_n),
          .first_valid(memory_valid && (memory_lane == lane)),
          .first_data(memory_slot),
          .second_valid(fresh_valid && (fresh_lane == lane)),
          .second_data(fresh_slot),
          .third_valid(waiting_valid && (waiting_lane == lane)),
          .third_data(waiting_slot),
          .m_valid(order_valid[lane]),
          .m_ready(order_pop[lane]),
          .m_data(order_slot[lane]),
          .level(order_level[lane])
      );

      assign fetch_want[lane] = order_valid[lane] &&
          (({1'b0, queue_level[lane]} + {2'b00, fetching[lane]}) < OUT_DEPTH);
      assign order_pop[lane] = fetch_issue && (fetch_lane == lane);
    end
  endgenerate

  // Read one head per cycle for the two lanes
  mar_ni_tgt_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .request(fetch_want),
      .issue(fetch_issue),
      .lane(fetch_lane),
      .landing(fetching)
  );

  assign fetch_slot = order_slot[fetch_lane];

  // The header sits at the bottom of the stored head, so its fields keep their positions
  always @(*) begin
    fetched_head = stored_head;
    fetched_head[`MAR_H_RESP] = fetch_resp_reg;
  end

  // Take the entry's response with the read, because the read frees the entry
  always @(posedge clk) begin
    if (fetch_issue) begin
      fetch_resp_reg <= resp_reg[fetch_slot];
    end
  end

  // Hold the heads ready to send per lane
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_queue
      mar_fifo #(
          .WIDTH  (HEAD_W),
          .DEPTH  (OUT_DEPTH),
          .COUNT_W(2)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(fetching[lane]),
          .s_ready(queue_ready[lane]),
          .s_data(fetched_head),
          .m_valid(queue_valid[lane]),
          .m_ready(m_flit_ready[lane]),
          .m_data(queue_head[lane]),
          .level(queue_level[lane])
      );
    end
  endgenerate

  assign queue_pop = queue_valid & m_flit_ready;
  assign m_flit_valid = queue_valid;
  assign m_flit0_data = {
    queue_head[0][HEAD_W-1:HEADER_W], {(`MAR_DATA_W - HEADER_W) {1'b0}}, queue_head[0][HEADER_W-1:0]
  };
  assign m_flit1_data = {
    queue_head[1][HEAD_W-1:HEADER_W], {(`MAR_DATA_W - HEADER_W) {1'b0}}, queue_head[1][HEADER_W-1:0]
  };

  // Update the entries
  always @(posedge clk) begin : entry_update
    integer i;
    integer j;

    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      memory_reg <= {ENTRIES{1'b0}};
      done_reg <= {ENTRIES{1'b0}};
      queued_reg <= {ENTRIES{1'b0}};
      fresh_reg <= {ENTRIES{1'b0}};
      reserved_reg[0] <= {COUNT_W{1'b0}};
      reserved_reg[1] <= {COUNT_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        older_reg[i] <= {ENTRIES{1'b0}};
        resp_reg[i]  <= `MAR_RESP_OKAY;
      end
    end else begin
      reserved_reg[0] <= reserved_next[0];
      reserved_reg[1] <= reserved_next[1];
      fresh_reg <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (record[j]) begin
            older_reg[i][j] <= 1'b0;
          end
        end

        if (fetch_issue && (fetch_slot == i[SLOT_W-1:0])) begin
          queued_reg[i] <= 1'b0;
        end

        // Answer transactions left at a reset memory with SLVERR. They are
        // recorded as waiting answers and still leave in ID order through the older mask.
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

        if (record[i]) begin
          valid_reg[i]  <= 1'b0;
          done_reg[i]   <= 1'b0;
          queued_reg[i] <= 1'b1;
        end

        if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
          valid_reg[i]  <= 1'b1;
          memory_reg[i] <= alloc_memory;
          done_reg[i]   <= !alloc_memory;
          resp_reg[i]   <= alloc_memory ? `MAR_RESP_OKAY : alloc_resp;
          older_reg[i]  <= alloc_match;
          fresh_reg[i]  <= !alloc_memory;
        end
      end
    end
  end

  always @(posedge clk) begin : entry_capture
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_valid && alloc_slot == i[SLOT_W-1:0]) begin
        id_reg[i]   <= alloc_id;
        lane_reg[i] <= alloc_lane;
      end
    end
  end

  assign memory_busy = |memory_reg;

endmodule

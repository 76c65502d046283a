// Reorder buffer slot and handle allocation

`include "mar_defs.vh"

module mar_ni_rob_alloc (
    input wire clk,
    input wire rst_n,
    input wire issue_valid,
    input wire [`MAR_FLITS_W-1:0] issue_slots,
    input wire [`MAR_FLITS_W-1:0] want_slots,
    input wire free_valid,
    input wire [`MAR_ROB_SLOT_W-1:0] free_handle,
    input wire [`MAR_ROB_SLOT_W-1:0] free_base,
    input wire [`MAR_FLITS_W-1:0] free_slots,
    output wire [`MAR_FLITS_W-1:0] slot_run,
    output wire [`MAR_ROB_SLOT_W-1:0] slot_base,
    output wire handle_ready,
    output wire [`MAR_ROB_SLOT_W-1:0] handle_next
);

  localparam SLOTS = `MAR_ROB_SLOTS;
  localparam SLOT_W = `MAR_ROB_SLOT_W;
  localparam WINDOW = `MAR_PKT_FLITS;

  // Next-fit pointer over the data slots, and the busy maps
  reg [SLOT_W-1:0] ptr_reg;
  reg [SLOTS-1:0] slot_busy_reg;
  reg [SLOTS-1:0] handle_busy_reg;
  reg handle_ready_reg;
  reg [SLOT_W-1:0] handle_next_reg;
  reg [SLOT_W:0] used_reg;

  reg [WINDOW-1:0] window;
  reg [SLOTS-1:0] window_mask;
  reg [`MAR_FLITS_W-1:0] run;
  reg run_open;
  reg [SLOT_W-1:0] gap_offset;
  reg gap_found;
  reg [SLOTS-1:0] candidates;
  reg [SLOT_W-1:0] beyond_high;
  reg beyond_high_found;
  reg [SLOT_W-1:0] beyond_low;
  reg beyond_low_found;
  reg [SLOTS-1:0] alloc_mask;
  reg [SLOTS-1:0] free_mask;
  reg [SLOTS-1:0] handle_busy_next;
  reg [SLOT_W-1:0] handle_pick;
  reg handle_pick_found;
  reg [SLOT_W-1:0] ptr_next;
  wire [SLOT_W-1:0] window_end;
  wire skip;
  integer k;
  integer s;

  // Look at the slots under the pointer
  always @(*) begin
    window_mask = {SLOTS{1'b0}};
    run = {`MAR_FLITS_W{1'b0}};
    run_open = 1'b1;
    for (k = 0; k < WINDOW; k = k + 1) begin
      window[k] = !slot_busy_reg[ptr_reg+k[SLOT_W-1:0]];
      window_mask[ptr_reg+k[SLOT_W-1:0]] = 1'b1;
      run_open = run_open && window[k];
      if (run_open) begin
        run = k[`MAR_FLITS_W-1:0] + 1'b1;
      end
    end
  end

  // Skip a run too short for the waiting read, to the first free slot after a
  // busy one in the window or else to the next free slot beyond the window
  always @(*) begin
    gap_offset = {SLOT_W{1'b0}};
    gap_found  = 1'b0;
    for (k = WINDOW - 1; k > 0; k = k - 1) begin
      if (window[k] && (k > run)) begin
        gap_offset = k[SLOT_W-1:0];
        gap_found  = 1'b1;
      end
    end
  end

  assign window_end = ptr_reg + WINDOW[SLOT_W-1:0];

  always @(*) begin
    candidates = ~slot_busy_reg & ~window_mask;
    beyond_high = {SLOT_W{1'b0}};
    beyond_high_found = 1'b0;
    beyond_low = {SLOT_W{1'b0}};
    beyond_low_found = 1'b0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (candidates[s] && (s[SLOT_W-1:0] >= window_end)) begin
        beyond_high = s[SLOT_W-1:0];
        beyond_high_found = 1'b1;
      end
      if (candidates[s]) begin
        beyond_low = s[SLOT_W-1:0];
        beyond_low_found = 1'b1;
      end
    end
  end

  assign skip = !issue_valid && (want_slots > run);

  always @(*) begin
    ptr_next = ptr_reg;
    if (issue_valid) begin
      ptr_next = ptr_reg + {{(SLOT_W - `MAR_FLITS_W) {1'b0}}, issue_slots};
    end else if (skip) begin
      if (gap_found) begin
        ptr_next = ptr_reg + gap_offset;
      end else if (beyond_high_found) begin
        ptr_next = beyond_high;
      end else if (beyond_low_found) begin
        ptr_next = beyond_low;
      end
    end
  end

  // Mark the slots taken at issue and given back at read-out
  always @(*) begin
    alloc_mask = {SLOTS{1'b0}};
    free_mask  = {SLOTS{1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      if (issue_valid && (k < issue_slots)) begin
        alloc_mask[ptr_reg+k[SLOT_W-1:0]] = 1'b1;
      end
      if (free_valid && (k < free_slots)) begin
        free_mask[free_base+k[SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {SLOT_W{1'b0}};
      slot_busy_reg <= {SLOTS{1'b0}};
      used_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      ptr_reg <= ptr_next;
      slot_busy_reg <= (slot_busy_reg | alloc_mask) & ~free_mask;
      used_reg <= used_reg
          + (issue_valid ? {{(SLOT_W + 1 - `MAR_FLITS_W) {1'b0}}, issue_slots} : {(SLOT_W + 1) {1'b0}})
          - (free_valid ? {{(SLOT_W + 1 - `MAR_FLITS_W) {1'b0}}, free_slots} : {(SLOT_W + 1) {1'b0}});
    end
  end

  // Keep the lowest free handle ready for the next issue
  always @(*) begin
    handle_busy_next = handle_busy_reg;
    if (issue_valid) begin
      handle_busy_next[handle_next_reg] = 1'b1;
    end
    if (free_valid) begin
      handle_busy_next[free_handle] = 1'b0;
    end
    handle_pick = {SLOT_W{1'b0}};
    handle_pick_found = 1'b0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!handle_busy_next[s]) begin
        handle_pick = s[SLOT_W-1:0];
        handle_pick_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      handle_busy_reg  <= {SLOTS{1'b0}};
      handle_ready_reg <= 1'b1;
      handle_next_reg  <= {SLOT_W{1'b0}};
    end else begin
      handle_busy_reg  <= handle_busy_next;
      handle_ready_reg <= handle_pick_found;
      handle_next_reg  <= handle_pick;
    end
  end

  assign slot_run = run;
  assign slot_base = ptr_reg;
  assign handle_ready = handle_ready_reg;
  assign handle_next = handle_next_reg;

endmodule

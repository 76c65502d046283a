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
    input wire [1:0] return_valid,
    input wire [`MAR_ROB_BANK_ADDR_W-1:0] return_row0,
    input wire [`MAR_ROB_BANK_ADDR_W-1:0] return_row1,
    output wire [`MAR_FLITS_W-1:0] slot_run,
    output wire [`MAR_PKT_FLITS*`MAR_ROB_SLOT_W-1:0] slot_list,
    output wire handle_ready,
    output wire [`MAR_ROB_SLOT_W-1:0] handle_next
);

  localparam SLOTS = `MAR_ROB_SLOTS;
  localparam SLOT_W = `MAR_ROB_SLOT_W;
  localparam ROWS = `MAR_ROB_BANK_ROWS;
  localparam ROW_W = `MAR_ROB_BANK_ADDR_W;
  localparam COUNT_W = ROW_W + 1;
  localparam WINDOW = `MAR_PKT_FLITS;
  localparam WAYS = WINDOW / 2;
  localparam WAY_W = $clog2(WAYS);
  localparam WAY_ROW_W = ROW_W - WAY_W;

  // Free rows of each bank, kept as a circular list
  reg [ROW_W-1:0] list_reg[0:SLOTS-1];
  reg [ROW_W-1:0] list_head_reg[0:1];
  reg [COUNT_W-1:0] free_count_reg[0:1];
  reg start_bank_reg;

  // Handle pool
  reg [SLOTS-1:0] handle_busy_reg;
  reg handle_ready_reg;
  reg [SLOT_W-1:0] handle_next_reg;

  reg [COUNT_W:0] fit_reg[0:1];
  reg [COUNT_W:0] fit_issue[0:1];
  reg [COUNT_W:0] fit_hold[0:1];
  reg [COUNT_W-1:0] free_issue[0:1];
  reg [COUNT_W-1:0] free_hold[0:1];
  reg [SLOT_W*WINDOW-1:0] list_out;
  reg [SLOTS-1:0] handle_busy_hold;
  reg [SLOTS-1:0] handle_busy_issue;
  reg [SLOT_W-1:0] handle_pick_hold;
  reg [SLOT_W-1:0] handle_pick_issue;
  reg handle_found_hold;
  reg handle_found_issue;
  wire start_bank;
  wire [COUNT_W:0] start_fit;
  wire [`MAR_FLITS_W-1:0] take[0:1];
  wire [ROW_W-1:0] list_take[0:1];
  wire [COUNT_W-1:0] count_take[0:1];
  wire [COUNT_W-1:0] count_return[0:1];
  wire [ROW_W-1:0] list_tail[0:1];
  wire [ROW_W-1:0] return_row[0:1];
  // Read only by the checker and the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W:0] used;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ROW_W-1:0] way_row[0:1][0:WAYS-1];
  reg [ROW_W-1:0] window_row[0:1][0:WAYS-1];
  reg [WAY_ROW_W-1:0] way_index;
  reg [WAY_W-1:0] way_pick;

  // Start where the previous packet left off, unless the waiting read fits only in the other bank
  // The longest packet that fits from each bank is registered, so the issue decision
  // starts from flops and no count arithmetic lies between it and the list update.
  assign start_bank = (fit_reg[start_bank_reg] >= {{(COUNT_W + 1 - `MAR_FLITS_W) {1'b0}}, want_slots}) ?
      start_bank_reg : !start_bank_reg;
  assign start_fit = fit_reg[start_bank];
  assign slot_run = (start_fit > WINDOW) ? WINDOW[`MAR_FLITS_W-1:0] : start_fit[`MAR_FLITS_W-1:0];

  // Read the four free rows at the head of each bank's list
  // The list is read as four interleaved ways, so each of the four reads selects from
  // the 16 entries of its own way rather than from the whole list.
  always @(*) begin : window_rows
    integer b;
    integer w;
    integer k;

    for (b = 0; b < 2; b = b + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        way_index = list_head_reg[b][ROW_W-1:WAY_W] + {{(WAY_ROW_W - 1) {1'b0}}, w < list_head_reg[b][WAY_W-1:0]};
        way_row[b][w] = list_reg[{b[0], way_index, w[WAY_W-1:0]}];
      end
      for (k = 0; k < WAYS; k = k + 1) begin
        way_pick = list_head_reg[b][WAY_W-1:0] + k[WAY_W-1:0];
        window_row[b][k] = way_row[b][way_pick];
      end
    end
  end

  // Take alternate banks for consecutive flits
  always @(*) begin : window_list
    integer k;

    list_out = {(SLOT_W * WINDOW) {1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      if (start_bank ^ k[0]) begin
        list_out[k*SLOT_W+:SLOT_W] = {window_row[1][k>>1], 1'b1};
      end else begin
        list_out[k*SLOT_W+:SLOT_W] = {window_row[0][k>>1], 1'b0};
      end
    end
  end

  // Count the rows an issue would take from each bank
  assign take[0] = start_bank ? (issue_slots >> 1) : ((issue_slots + 1'b1) >> 1);
  assign take[1] = start_bank ? ((issue_slots + 1'b1) >> 1) : (issue_slots >> 1);

  // Append returned rows behind the free ones
  assign list_tail[0] = list_head_reg[0] + free_count_reg[0][ROW_W-1:0];
  assign list_tail[1] = list_head_reg[1] + free_count_reg[1][ROW_W-1:0];
  assign return_row[0] = return_row0;
  assign return_row[1] = return_row1;

  // Find the longest packet that fits when starting in a bank with own free rows
  function [COUNT_W:0] fit_from;
    input [COUNT_W-1:0] own;
    input [COUNT_W-1:0] other;
    begin
      fit_from = (own > other) ? {other, 1'b1} : {own, 1'b0};
    end
  endfunction

  // Form both next counts and fits, so the issue only selects one
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_count
      assign list_take[g] = {{(ROW_W - `MAR_FLITS_W) {1'b0}}, take[g]};
      assign count_take[g] = {{(COUNT_W - `MAR_FLITS_W) {1'b0}}, take[g]};
      assign count_return[g] = {{(COUNT_W - 1) {1'b0}}, return_valid[g]};
    end
  endgenerate

  always @(*) begin : next_counts
    integer b;

    for (b = 0; b < 2; b = b + 1) begin
      free_hold[b]  = free_count_reg[b] + count_return[b];
      free_issue[b] = free_hold[b] - count_take[b];
    end
    for (b = 0; b < 2; b = b + 1) begin
      fit_hold[b]  = fit_from(free_hold[b], free_hold[1-b]);
      fit_issue[b] = fit_from(free_issue[b], free_issue[1-b]);
    end
  end

  always @(posedge clk) begin : free_list_regs
    integer b;
    integer p;

    if (!rst_n) begin
      for (p = 0; p < SLOTS; p = p + 1) begin
        list_reg[p] <= p[ROW_W-1:0];
      end
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (return_valid[b]) begin
          list_reg[{b[0], list_tail[b]}] <= return_row[b];
        end
      end
    end
  end

  always @(posedge clk) begin : bank_regs
    integer b;

    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        list_head_reg[b]  <= {ROW_W{1'b0}};
        free_count_reg[b] <= ROWS[COUNT_W-1:0];
        fit_reg[b]        <= {ROWS[COUNT_W-1:0], 1'b0};
      end
      start_bank_reg <= 1'b0;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (issue_valid) begin
          list_head_reg[b]  <= list_head_reg[b] + list_take[b];
          free_count_reg[b] <= free_issue[b];
          fit_reg[b]        <= fit_issue[b];
        end else begin
          free_count_reg[b] <= free_hold[b];
          fit_reg[b]        <= fit_hold[b];
        end
      end
      if (issue_valid && (issue_slots != {`MAR_FLITS_W{1'b0}})) begin
        start_bank_reg <= start_bank ^ issue_slots[0];
      end
    end
  end

  assign used = SLOTS[SLOT_W:0] - free_count_reg[0] - free_count_reg[1];

  // Keep the lowest free handle ready for the next issue
  // Both picks are formed from flops, with and without this cycle's issue, because the
  // issue decision arrives late and a 128-entry search cannot follow it.
  always @(*) begin : handle_search
    integer p;

    handle_busy_hold = handle_busy_reg;
    if (free_valid) begin
      handle_busy_hold[free_handle] = 1'b0;
    end
    handle_busy_issue = handle_busy_hold;
    handle_busy_issue[handle_next_reg] = 1'b1;
    handle_pick_hold = {SLOT_W{1'b0}};
    handle_found_hold = 1'b0;
    handle_pick_issue = {SLOT_W{1'b0}};
    handle_found_issue = 1'b0;
    for (p = SLOTS - 1; p >= 0; p = p - 1) begin
      if (!handle_busy_hold[p]) begin
        handle_pick_hold  = p[SLOT_W-1:0];
        handle_found_hold = 1'b1;
      end
      if (!handle_busy_issue[p]) begin
        handle_pick_issue  = p[SLOT_W-1:0];
        handle_found_issue = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      handle_busy_reg  <= {SLOTS{1'b0}};
      handle_ready_reg <= 1'b1;
      handle_next_reg  <= {SLOT_W{1'b0}};
    end else if (issue_valid) begin
      handle_busy_reg  <= handle_busy_issue;
      handle_ready_reg <= handle_found_issue;
      handle_next_reg  <= handle_pick_issue;
    end else begin
      handle_busy_reg  <= handle_busy_hold;
      handle_ready_reg <= handle_found_hold;
      handle_next_reg  <= handle_pick_hold;
    end
  end

  assign slot_list = list_out;
  assign handle_ready = handle_ready_reg;
  assign handle_next = handle_next_reg;

endmodule

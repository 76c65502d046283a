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

  // Free rows of each bank, kept as a circular list
  reg [ROW_W-1:0] list_reg[0:SLOTS-1];
  reg [ROW_W-1:0] list_head_reg[0:1];
  reg [COUNT_W-1:0] free_count_reg[0:1];
  reg start_bank_reg;

  // Handle pool
  reg [SLOTS-1:0] handle_busy_reg;
  reg handle_ready_reg;
  reg [SLOT_W-1:0] handle_next_reg;

  reg [COUNT_W:0] fit[0:1];
  reg [SLOT_W*WINDOW-1:0] list_out;
  reg [SLOTS-1:0] handle_busy_next;
  reg [SLOT_W-1:0] handle_pick;
  reg handle_pick_found;
  wire start_bank;
  wire [COUNT_W:0] start_fit;
  wire [`MAR_FLITS_W-1:0] take[0:1];
  wire [ROW_W-1:0] list_tail[0:1];
  wire [ROW_W-1:0] return_row[0:1];
  // Read only by the checker and the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W:0] used;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ROW_W-1:0] list_index;
  reg bank;
  integer b;
  integer k;
  integer p;

  // Find the longest packet that fits when starting in each bank
  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (free_count_reg[b] > free_count_reg[1-b]) begin
        fit[b] = {free_count_reg[1-b], 1'b1};
      end else begin
        fit[b] = {free_count_reg[b], 1'b0};
      end
    end
  end

  // Start where the previous packet left off, unless the waiting read fits only in the other bank
  assign start_bank = (fit[start_bank_reg] >= {{(COUNT_W + 1 - `MAR_FLITS_W) {1'b0}}, want_slots}) ?
      start_bank_reg : !start_bank_reg;
  assign start_fit = fit[start_bank];
  assign slot_run = (start_fit > WINDOW) ? WINDOW[`MAR_FLITS_W-1:0] : start_fit[`MAR_FLITS_W-1:0];

  // Take alternate banks for consecutive flits
  always @(*) begin
    list_out = {(SLOT_W * WINDOW) {1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      bank = start_bank ^ k[0];
      list_index = list_head_reg[bank] + k[ROW_W:1];
      list_out[k*SLOT_W+:SLOT_W] = {list_reg[{bank, list_index}], bank};
    end
  end

  assign take[0] = !issue_valid ? {`MAR_FLITS_W{1'b0}} :
      (start_bank ? (issue_slots >> 1) : ((issue_slots + 1'b1) >> 1));
  assign take[1] = !issue_valid ? {`MAR_FLITS_W{1'b0}} :
      (start_bank ? ((issue_slots + 1'b1) >> 1) : (issue_slots >> 1));

  // Append returned rows behind the free ones
  assign list_tail[0] = list_head_reg[0] + free_count_reg[0][ROW_W-1:0];
  assign list_tail[1] = list_head_reg[1] + free_count_reg[1][ROW_W-1:0];
  assign return_row[0] = return_row0;
  assign return_row[1] = return_row1;

  always @(posedge clk) begin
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

  always @(posedge clk) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        list_head_reg[b]  <= {ROW_W{1'b0}};
        free_count_reg[b] <= ROWS[COUNT_W-1:0];
      end
      start_bank_reg <= 1'b0;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        list_head_reg[b] <= list_head_reg[b] + {{(ROW_W - `MAR_FLITS_W) {1'b0}}, take[b]};
        free_count_reg[b] <= free_count_reg[b] - {{(COUNT_W - `MAR_FLITS_W) {1'b0}}, take[b]}
            + {{(COUNT_W - 1) {1'b0}}, return_valid[b]};
      end
      if (issue_valid && (issue_slots != {`MAR_FLITS_W{1'b0}})) begin
        start_bank_reg <= start_bank ^ issue_slots[0];
      end
    end
  end

  assign used = SLOTS[SLOT_W:0] - free_count_reg[0] - free_count_reg[1];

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
    for (p = SLOTS - 1; p >= 0; p = p - 1) begin
      if (!handle_busy_next[p]) begin
        handle_pick = p[SLOT_W-1:0];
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

  assign slot_list = list_out;
  assign handle_ready = handle_ready_reg;
  assign handle_next = handle_next_reg;

endmodule

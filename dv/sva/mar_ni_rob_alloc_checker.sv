// Reorder buffer allocation checker

`include "mar_defs.vh"

module mar_ni_rob_alloc_checker (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic [`MAR_FLITS_W-1:0] issue_slots,
    input logic [`MAR_FLITS_W-1:0] want_slots,
    input logic free_valid,
    input logic [`MAR_ROB_SLOT_W-1:0] free_handle,
    input logic [1:0] return_valid,
    input logic [`MAR_ROB_BANK_ADDR_W-1:0] return_row0,
    input logic [`MAR_ROB_BANK_ADDR_W-1:0] return_row1,
    input logic [`MAR_FLITS_W-1:0] slot_run,
    input logic [`MAR_PKT_FLITS*`MAR_ROB_SLOT_W-1:0] slot_list,
    input logic handle_ready,
    input logic [`MAR_ROB_SLOT_W-1:0] handle_next,
    input logic [`MAR_ROB_SLOTS-1:0] handle_busy_reg,
    input logic [`MAR_ROB_BANK_ADDR_W:0] free_count0,
    input logic [`MAR_ROB_BANK_ADDR_W:0] free_count1,
    input logic [`MAR_ROB_SLOT_W:0] used
);

  localparam int SLOT_W = `MAR_ROB_SLOT_W;

  // Track the slots held, from the slot lists given out and the rows given back
  logic [`MAR_ROB_SLOTS-1:0] busy_reg;
  logic [`MAR_ROB_SLOTS-1:0] take_mask;
  logic [`MAR_ROB_SLOTS-1:0] return_mask;
  logic take_twice;
  logic same_bank;

  always_comb begin
    take_mask  = '0;
    take_twice = 1'b0;
    same_bank  = 1'b0;
    for (int k = 0; k < `MAR_PKT_FLITS; k++) begin
      if (issue_valid && (k > 0) && (k < issue_slots)) begin
        if (slot_list[k*SLOT_W] == slot_list[(k-1)*SLOT_W]) same_bank = 1'b1;
      end
      if (issue_valid && (k < issue_slots)) begin
        if (take_mask[slot_list[k*SLOT_W+:SLOT_W]]) take_twice = 1'b1;
        take_mask[slot_list[k*SLOT_W+:SLOT_W]] = 1'b1;
      end
    end
    return_mask = '0;
    if (return_valid[0]) return_mask[{return_row0, 1'b0}] = 1'b1;
    if (return_valid[1]) return_mask[{return_row1, 1'b1}] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) busy_reg <= '0;
    else busy_reg <= (busy_reg | take_mask) & ~return_mask;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slots
  a_alloc_free_slots :
  assert property (issue_valid |-> (issue_slots <= slot_run) && !take_twice && ((take_mask & busy_reg) == '0))
  else $error("slot reserved twice");

  a_want_at_issue :
  assert property (issue_valid |-> want_slots == issue_slots)
  else $error("read issued with a size other than the one it waited for");

  a_alloc_alternate :
  assert property (!same_bank)
  else $error("consecutive slots of a packet in one bank");

  a_free_busy_slots :
  assert property ((return_mask & ~busy_reg) == '0)
  else $error("free slot given back");

  a_used_count :
  assert property (used == $countones(busy_reg))
  else $error("slot count differs from the slots held");

  a_free_count :
  assert property ((free_count0 <= `MAR_ROB_BANK_ROWS) && (free_count1 <= `MAR_ROB_BANK_ROWS))
  else $error("free list count beyond the bank size");

  // Handles
  a_handle_free :
  assert property (issue_valid |-> handle_ready && !handle_busy_reg[handle_next])
  else $error("handle reserved twice");

  a_handle_busy :
  assert property (free_valid |-> handle_busy_reg[free_handle])
  else $error("free handle given back");

  a_handle_ready :
  assert property (handle_ready == (handle_busy_reg != '1))
  else $error("handle offer differs from the busy map");

endmodule

bind mar_ni_rob_alloc mar_ni_rob_alloc_checker u_alloc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid),
    .issue_slots(issue_slots),
    .want_slots(want_slots),
    .free_valid(free_valid),
    .free_handle(free_handle),
    .return_valid(return_valid),
    .return_row0(return_row0),
    .return_row1(return_row1),
    .slot_run(slot_run),
    .slot_list(slot_list),
    .handle_ready(handle_ready),
    .handle_next(handle_next),
    .handle_busy_reg(handle_busy_reg),
    .free_count0(free_count_reg[0]),
    .free_count1(free_count_reg[1]),
    .used(used)
);

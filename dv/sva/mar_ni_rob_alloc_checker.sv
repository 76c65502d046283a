// Reorder buffer allocation checker

`include "mar_defs.vh"

module mar_ni_rob_alloc_checker (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic [`MAR_FLITS_W-1:0] issue_slots,
    input logic free_valid,
    input logic [`MAR_ROB_SLOT_W-1:0] free_handle,
    input logic [`MAR_FLITS_W-1:0] slot_run,
    input logic handle_ready,
    input logic [`MAR_ROB_SLOT_W-1:0] handle_next,
    input logic [`MAR_ROB_SLOTS-1:0] slot_busy_reg,
    input logic [`MAR_ROB_SLOTS-1:0] handle_busy_reg,
    input logic [`MAR_ROB_SLOTS-1:0] alloc_mask,
    input logic [`MAR_ROB_SLOTS-1:0] free_mask,
    input logic [`MAR_ROB_SLOT_W:0] used_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slots
  a_alloc_free_slots :
  assert property (issue_valid |-> (issue_slots <= slot_run) && ((alloc_mask & slot_busy_reg) == '0))
  else $error("slot reserved twice");

  a_free_busy_slots :
  assert property (free_valid |-> (free_mask & ~slot_busy_reg) == '0)
  else $error("free slot given back");

  a_used_count :
  assert property (used_reg == $countones(slot_busy_reg))
  else $error("slot count differs from the busy map");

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
    .free_valid(free_valid),
    .free_handle(free_handle),
    .slot_run(slot_run),
    .handle_ready(handle_ready),
    .handle_next(handle_next),
    .slot_busy_reg(slot_busy_reg),
    .handle_busy_reg(handle_busy_reg),
    .alloc_mask(alloc_mask),
    .free_mask(free_mask),
    .used_reg(used_reg)
);

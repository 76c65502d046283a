// Reorder buffer checker

`include "mar_defs.vh"

module mar_ni_rob_checker (
    input logic clk,
    input logic rst_n,
    input logic tile_isolated,
    input logic s_flit_valid,
    input logic s_flit_lane,
    input logic [1:0] eject_ready,
    input logic [1:0] eject_valid,
    input logic [1:0] eject_pop,
    input logic s_credit_valid,
    input logic [`MAR_AXI_ID_W-1:0] s_axi_rid,
    input logic [`MAR_AXI_DATA_W-1:0] s_axi_rdata,
    input logic [`MAR_RESP_W-1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [`MAR_AXI_ID_W-1:0] s_axi_bid,
    input logic [`MAR_RESP_W-1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic rd_issue_valid,
    input logic [`MAR_FLITS_W-1:0] rd_issue_slots,
    input logic [`MAR_FLITS_W-1:0] rob_slot_run,
    input logic rob_handle_ready,
    input logic pop_valid,
    input logic pop_first,
    input logic pop_tail,
    input logic pop_head,
    input logic pop_awaits_second,
    input logic stage_go,
    input logic stage_pair,
    input logic stage_ready,
    input logic stage_lane,
    input logic pop_lane,
    input logic land_pop,
    input logic land_stage,
    input logic [`MAR_ROB_SLOT_W-1:0] stage_slot0,
    input logic [`MAR_ROB_SLOT_W-1:0] stage_slot1,
    input logic [1:0] bank_write,
    input logic ram_read_valid,
    input logic [`MAR_ROB_SLOT_W-1:0] ram_read_slot,
    input logic land_now,
    input logic land_read,
    input logic [`MAR_ROB_SLOT_W-1:0] land_handle,
    input logic [`MAR_ROB_SLOTS-1:0] done_reg,
    input logic r_push,
    input logic r_ready,
    input logic order_valid,
    input logic order_ready,
    input logic [`MAR_ROB_SLOT_W-1:0] order_handle,
    input logic order_pop,
    input logic order_count_nonzero,
    input logic [1:0] return_valid,
    input logic [`MAR_ROB_SLOT_W-1:0] return_slot0,
    input logic [`MAR_ROB_SLOT_W-1:0] return_slot1,
    input logic unpack_done,
    input logic [`MAR_FLITS_W-1:0] unpack_left,
    input logic [`MAR_ROB_SLOT_W-1:0] issue_handle,
    input logic list_read_valid,
    input logic [`MAR_ROB_SLOT_W-1:0] list_read_handle,
    input logic desc_read_valid,
    input logic [`MAR_ROB_SLOT_W-1:0] desc_read_handle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ejection buffers
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      a_eject_overflow :
      assert property (s_flit_valid && (s_flit_lane == lane) |-> eject_ready[lane])
      else $error("ejection buffer %0d overflow", lane);

      a_eject_underflow :
      assert property (eject_pop[lane] |-> eject_valid[lane])
      else $error("ejection buffer %0d underflow", lane);
    end
  endgenerate

  a_one_pop :
  assert property (!(eject_pop[0] && eject_pop[1]))
  else $error("two flits popped in one cycle");

  a_credit_on_pop :
  assert property (s_credit_valid == (eject_pop != 2'b00))
  else $error("credit not matched to a pop");

  // R and B hold until taken
  a_r_hold :
  assert property (disable iff (!rst_n || tile_isolated)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ))
  else $error("R changed before it was taken");

  a_b_hold :
  assert property (disable iff (!rst_n || tile_isolated)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("B changed before it was taken");

  a_r_queue_overflow :
  assert property (r_push |-> r_ready)
  else $error("R queue overflow");

  // Slot accounting
  a_issue_room :
  assert property (rd_issue_valid |-> (rd_issue_slots <= `MAR_PKT_FLITS) &&
      (rob_slot_run >= rd_issue_slots) && rob_handle_ready)
  else $error("read issued without room in the reorder buffer");

  a_landed_once :
  assert property (land_now && land_read |-> !done_reg[land_handle])
  else $error("read packet landed twice");

  a_read_complete :
  assert property (order_valid && order_ready |-> done_reg[order_handle])
  else $error("packet read out before it was complete");

  a_order_underflow :
  assert property (order_pop |-> order_count_nonzero)
  else $error("release list popped while empty");

  // Every reserved slot goes back at read-out
  a_return_banks :
  assert property (return_valid == 2'b11 |-> return_slot0[0] != return_slot1[0])
  else $error("two slots returned to one bank in one cycle");

  a_return_all :
  assert property (unpack_done |-> unpack_left == return_valid[0] + return_valid[1])
  else $error("packet read out with slots not returned");

  // Register files return the old row on a read of the row being written
  a_list_read_after_issue :
  assert property (list_read_valid && rd_issue_valid |-> list_read_handle != issue_handle)
  else $error("slot list read in the cycle it is written");

  a_desc_read_after_issue :
  assert property (desc_read_valid && rd_issue_valid |-> desc_read_handle != issue_handle)
  else $error("descriptor read in the cycle it is written");

  // Headless read responses
  a_first_not_tail :
  assert property (pop_valid && pop_first |-> !pop_tail)
  else $error("read response without a head flit ended on its first flit");

  a_second_not_head :
  assert property (pop_valid && pop_awaits_second |-> !pop_head)
  else $error("head flit on a lane that waits for a second flit");

  a_pair_banks :
  assert property (stage_go && stage_pair |-> stage_slot0[0] != stage_slot1[0])
  else $error("first two words of a packet placed in one bank");

  a_hold_kept :
  assert property (pop_valid && pop_first && stage_pair && !stage_ready |-> pop_lane != stage_lane)
  else $error("first flit held over the word a waiting pair still needs");

  a_one_landing :
  assert property (!(land_pop && land_stage))
  else $error("two packets landed in one cycle");

  // One access per bank per cycle
  a_bank_conflict :
  assert property (ram_read_valid |-> !bank_write[ram_read_slot[0]])
  else $error("read and write to one bank in one cycle");

endmodule

bind mar_ni_rob mar_ni_rob_checker u_rob_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tile_isolated(tile_isolated),
    .s_flit_valid(s_flit_valid),
    .s_flit_lane(s_flit_lane),
    .eject_ready(eject_ready),
    .eject_valid(eject_valid),
    .eject_pop(eject_pop),
    .s_credit_valid(s_credit_valid),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .rd_issue_valid(rd_issue_valid),
    .rd_issue_slots(rd_issue_slots),
    .rob_slot_run(rob_slot_run),
    .rob_handle_ready(rob_handle_ready),
    .pop_valid(pop_valid),
    .pop_first(pop_first),
    .pop_tail(pop_tail),
    .pop_head(pop_head),
    .pop_awaits_second(lane_second_reg[pop_lane]),
    .stage_go(stage_go),
    .stage_pair(stage_pair_reg),
    .stage_ready(stage_ready),
    .stage_lane(stage_lane_reg),
    .pop_lane(pop_lane),
    .land_pop(land_pop),
    .land_stage(land_stage),
    .stage_slot0(stage_slot0),
    .stage_slot1(stage_slot1),
    .bank_write(bank_write),
    .ram_read_valid(ram_read_valid),
    .ram_read_slot(ram_read_slot),
    .land_now(land_now),
    .land_read(!land_write),
    .land_handle(land_handle),
    .done_reg(done_reg),
    .r_push(u_unpack.tok_valid_reg),
    .r_ready(u_unpack.r_ready),
    .order_valid(order_valid),
    .order_ready(order_ready),
    .order_handle(order_handle),
    .order_pop(u_order.pop),
    .order_count_nonzero(u_order.count_reg[u_order.pick] != 0),
    .return_valid(return_valid),
    .return_slot0(return_slot0),
    .return_slot1(return_slot1),
    .unpack_done(unpack_done_valid),
    .unpack_left(u_unpack.cur_left_reg),
    .issue_handle(rob_next_handle),
    .list_read_valid(list_read_valid),
    .list_read_handle(pop_handle),
    .desc_read_valid(order_read_valid),
    .desc_read_handle(order_read_handle)
);

// Write table answer order checker

module mar_ni_tgt_wtab_checker #(
    parameter int ENTRIES = 16,
    parameter int SLOT_W  = 4,
    parameter int DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] queued,
    input logic [ENTRIES-1:0] entry_lane,
    input logic [ENTRIES-1:0] record_memory,
    input logic [ENTRIES-1:0] record_fresh,
    input logic [ENTRIES-1:0] record_waiting,
    input logic [1:0] push_first,
    input logic [1:0] push_second,
    input logic [1:0] push_third,
    input logic [1:0] order_valid,
    input logic [1:0] order_pop,
    input logic [SLOT_W-1:0] order_slot0,
    input logic [SLOT_W-1:0] order_slot1,
    input logic [3:0] order_level0,
    input logic [3:0] order_level1,
    input logic fetch,
    input logic [SLOT_W-1:0] fetch_slot
);

  // Start checking after the first reset, because the table holds random
  // state before it
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;
  logic [ENTRIES-1:0] record;
  logic [SLOT_W-1:0] order_slot[2];
  logic [3:0] order_level[2];
  int queued_count[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;
  assign record = record_memory | record_fresh | record_waiting;
  assign order_slot[0] = order_slot0;
  assign order_slot[1] = order_slot1;
  assign order_level[0] = order_level0;
  assign order_level[1] = order_level1;

  // Count the queued entries of each lane
  always_comb begin
    queued_count[0] = 0;
    queued_count[1] = 0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (queued[slot]) queued_count[entry_lane[slot]]++;
    end
  end

  // Record at most one entry per port, never the same one on two ports
  a_record_ports :
  assert property (@(posedge clk) disable iff (!checking)
      $onehot0(record_memory) && $onehot0(record_fresh) && $onehot0(record_waiting) &&
      (record_memory & record_fresh) == '0 && (record_memory & record_waiting) == '0 &&
      (record_fresh & record_waiting) == '0)
  else $error("write answers recorded twice in one cycle: memory %h, fresh %h, waiting %h", record_memory,
              record_fresh, record_waiting);

  // Queue checks per lane
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_order_room :
    assert property (@(posedge clk) disable iff (!checking)
        int'(order_level[lane]) + int'(push_first[lane]) + int'(push_second[lane]) + int'(push_third[lane]) <=
        DEPTH)
    else $error("answer order queue of lane %0d overflows at level %0d", lane, order_level[lane]);

    a_order_pop :
    assert property (@(posedge clk) disable iff (!checking) order_pop[lane] |-> order_valid[lane])
    else $error("answer order queue of lane %0d popped while empty", lane);

    a_order_head :
    assert property (@(posedge clk) disable iff (!checking)
        order_valid[lane] |-> queued[order_slot[lane]] && entry_lane[order_slot[lane]] == lane)
    else $error("answer order queue of lane %0d holds slot %0d, which is not queued on it", lane, order_slot[lane]);

    a_order_count :
    assert property (@(posedge clk) disable iff (!checking) int'(order_level[lane]) == queued_count[lane])
    else $error("answer order queue of lane %0d holds %0d slots for %0d queued entries", lane, order_level[lane],
                queued_count[lane]);
  end

  // Every answered entry is recorded exactly once and read exactly once
  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_entry
    a_record_once :
    assert property (@(posedge clk) disable iff (!checking) record[slot] |-> valid[slot] && !queued[slot])
    else $error("write table slot %0d recorded while not waiting for its answer", slot);

    a_leave_by_record :
    assert property (@(posedge clk) disable iff (!checking) valid[slot] && !record[slot] |=> valid[slot])
    else $error("write table slot %0d left without being recorded", slot);

    a_leave_by_fetch :
    assert property (@(posedge clk) disable iff (!checking)
        queued[slot] && !(fetch && fetch_slot == slot) |=> queued[slot])
    else $error("write table slot %0d left the answer order without being read", slot);
  end

  a_fetch_queued :
  assert property (@(posedge clk) disable iff (!checking) fetch |-> queued[fetch_slot])
  else $error("write response head %0d read from an entry not recorded", fetch_slot);

endmodule

bind mar_ni_tgt_wtab mar_ni_tgt_wtab_checker u_wtab_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid_reg),
    .queued(queued_reg),
    .entry_lane(lane_reg),
    .record_memory(record_memory),
    .record_fresh(record_fresh),
    .record_waiting(waiting_pick),
    .push_first({g_order[1].u_order.first_valid, g_order[0].u_order.first_valid}),
    .push_second({g_order[1].u_order.second_valid, g_order[0].u_order.second_valid}),
    .push_third({g_order[1].u_order.third_valid, g_order[0].u_order.third_valid}),
    .order_valid(order_valid),
    .order_pop(order_pop),
    .order_slot0(order_slot[0]),
    .order_slot1(order_slot[1]),
    .order_level0(order_level[0]),
    .order_level1(order_level[1]),
    .fetch(fetch_issue),
    .fetch_slot(fetch_slot)
);

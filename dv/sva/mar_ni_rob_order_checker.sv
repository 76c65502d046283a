// Release order checker

`include "mar_defs.vh"

module mar_ni_rob_order_checker (
    input logic clk,
    input logic rst_n,

    input logic                          push_valid,
    input logic [        `MAR_RID_W-1:0] push_rid,
    input logic [   `MAR_ROB_SLOT_W-1:0] push_slot,
    input logic [    `MAR_ROB_SLOTS-1:0] done,
    input logic                          m_valid,
    input logic                          m_ready,
    input logic [   `MAR_ROB_SLOT_W-1:0] m_slot,
    input logic [`MAR_REMAP_ENTRIES-1:0] ready,
    input logic [`MAR_REMAP_ENTRIES-1:0] grant,
    input logic                          pop,
    input logic                          next_valid,
    input logic [   `MAR_ROB_SLOT_W-1:0] next_slot
);

  localparam int GROUPS = `MAR_REMAP_ENTRIES;
  localparam int SEQ_W = `MAR_ROB_SLOT_W + 1;

  // Sequence numbers wrap, which is safe while a group holds fewer than 2**SEQ_W packets.
  logic [    `MAR_RID_W-1:0] slot_rid                         [`MAR_ROB_SLOTS];
  logic [         SEQ_W-1:0] slot_seq                         [`MAR_ROB_SLOTS];
  logic [`MAR_ROB_SLOTS-1:0] waiting;
  logic [         SEQ_W-1:0] issued                           [        GROUPS];
  logic [         SEQ_W-1:0] released                         [        GROUPS];
  int                        passed_over                      [        GROUPS];

  wire                       release_now = m_valid && m_ready;

  // Number every push within its group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int group = 0; group < GROUPS; group++) begin
        issued[group]   <= '0;
        released[group] <= '0;
      end
    end else begin
      if (release_now) begin
        released[slot_rid[m_slot]] <= released[slot_rid[m_slot]] + 1'b1;
        waiting[m_slot] <= 1'b0;
      end
      if (push_valid) begin
        issued[push_rid]   <= issued[push_rid] + 1'b1;
        waiting[push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      slot_rid[push_slot] <= push_rid;
      slot_seq[push_slot] <= issued[push_rid];
    end
  end

  // Count pops that pass over a ready group
  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (!rst_n || !ready[group] || (pop && grant[group])) begin
        passed_over[group] <= 0;
      end else if (pop) begin
        passed_over[group] <= passed_over[group] + 1;
      end
    end
  end

  // Check each release against the pushes
  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> waiting[m_slot]);
  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> done[m_slot]);
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_now |-> slot_seq[m_slot] == released[slot_rid[m_slot]]);

  // The descriptor read a cycle ahead must be the one read out
  a_next_selection :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (m_valid == $past(
      next_valid
  )) && (!m_valid || (m_slot == $past(
      next_slot
  ))));

  // Check the round-robin service bound
  for (genvar g = 0; g < GROUPS; g = g + 1) begin : g_group
    a_round_robin_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[g] < GROUPS);
  end

  // Count the cycles in which read-out could take a releasable packet but did not
  wire take = !m_valid || m_ready;

  logic [`MAR_ROB_SLOTS-1:0] releasable;
  int release_wait[`MAR_ROB_SLOTS];

  for (genvar s = 0; s < `MAR_ROB_SLOTS; s = s + 1) begin : g_slot
    assign releasable[s] = waiting[s] && done[s] && (slot_seq[s] == released[slot_rid[s]]);

    always_ff @(posedge clk) begin
      if (!rst_n || !releasable[s] || (release_now && (m_slot == s))) begin
        release_wait[s] <= 0;
      end else if (take) begin
        release_wait[s] <= release_wait[s] + 1;
      end
    end

    // Every other group is selected at most once ahead of the packet, then the packet itself
    a_release_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) release_wait[s] <= GROUPS);
  end

endmodule

bind mar_ni_rob_order mar_ni_rob_order_checker u_order_checker (.*);

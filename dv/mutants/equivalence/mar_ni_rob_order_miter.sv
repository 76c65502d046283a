// Release order miter

`include "mar_defs.vh"

module mar_ni_rob_order_miter (
    input wire clk,
    input wire push_valid,
    input wire [`MAR_RID_W-1:0] push_rid,
    input wire [`MAR_ROB_SLOT_W-1:0] push_slot,
    input wire [`MAR_ROB_SLOTS-1:0] done,
    input wire m_ready
);

  localparam GROUPS = `MAR_REMAP_ENTRIES;

  // Reset in the first cycle only
  reg started_reg = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  assign rst_n = started_reg;

  wire gold_valid;
  wire gate_valid;
  wire [`MAR_ROB_SLOT_W-1:0] gold_slot;
  wire [`MAR_ROB_SLOT_W-1:0] gate_slot;
  wire gold_next_valid;
  wire gate_next_valid;
  wire [`MAR_ROB_SLOT_W-1:0] gold_next_slot;
  wire [`MAR_ROB_SLOT_W-1:0] gate_next_slot;

  mar_ni_rob_order gold (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_rid(push_rid),
      .push_slot(push_slot),
      .done(done),
      .m_valid(gold_valid),
      .m_ready(m_ready),
      .m_slot(gold_slot),
      .next_valid(gold_next_valid),
      .next_slot(gold_next_slot)
  );

  mar_ni_rob_order_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_rid(push_rid),
      .push_slot(push_slot),
      .done(done),
      .m_valid(gate_valid),
      .m_ready(m_ready),
      .m_slot(gate_slot),
      .next_valid(gate_next_valid),
      .next_slot(gate_next_slot)
  );

  integer g;
  integer s;

  // Keep the inputs idle during reset, and start both copies from the same power-on state
  // of the link memory, which has no reset
  always @(posedge clk) begin
    if (!rst_n) begin
      assume (!push_valid);
      for (s = 0; s < `MAR_ROB_SLOTS; s = s + 1) begin
        assume (gold.next_reg[s] == gate.next_reg[s]);
      end
    end
  end

  // Compare the outputs, each slot only while its valid bit is set, and every flop except a
  // head pointer whose list is empty. Together these are inductive, so k-induction closes at a
  // small depth.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (gold_valid == gate_valid);
      assert (!gold_valid || (gold_slot == gate_slot));
      assert (gold_next_valid == gate_next_valid);
      assert (!gold_next_valid || (gold_next_slot == gate_next_slot));
      assert (gold.select_valid_reg == gate.select_valid_reg);
      assert (gold.priority_reg == gate.priority_reg);
      assert ((gold.priority_reg != 0) &&
              ((gold.priority_reg & (gold.priority_reg - 1'b1)) == 0));
      for (g = 0; g < GROUPS; g = g + 1) begin
        assert (gold.count_reg[g] == gate.count_reg[g]);
        assert (gold.tail_reg[g] == gate.tail_reg[g]);
        assert ((gold.count_reg[g] == 0) || (gold.head_reg[g] == gate.head_reg[g]));
      end
      for (s = 0; s < `MAR_ROB_SLOTS; s = s + 1) begin
        assert (gold.next_reg[s] == gate.next_reg[s]);
      end
    end
  end

endmodule

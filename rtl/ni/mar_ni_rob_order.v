// Reorder buffer release order

`include "mar_defs.vh"

module mar_ni_rob_order (
    input wire clk,
    input wire rst_n,
    input wire push_valid,
    input wire [`MAR_RID_W-1:0] push_rid,
    input wire [`MAR_ROB_SLOT_W-1:0] push_slot,
    input wire [`MAR_ROB_SLOTS-1:0] done,
    output wire m_valid,
    input wire m_ready,
    output wire [`MAR_ROB_SLOT_W-1:0] m_slot,
    output wire next_valid,
    output wire [`MAR_ROB_SLOT_W-1:0] next_slot
);

  localparam GROUPS = `MAR_REMAP_ENTRIES;
  localparam COUNT_W = `MAR_ROB_SLOT_W + 1;

  // Release list of each group, linked through the first slots of its packets
  reg [`MAR_ROB_SLOT_W-1:0] head_reg[0:GROUPS-1];
  reg [`MAR_ROB_SLOT_W-1:0] tail_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] count_reg[0:GROUPS-1];
  reg [`MAR_ROB_SLOT_W-1:0] next_reg[0:`MAR_ROB_SLOTS-1];

  // Packet selected for read-out
  reg select_valid_reg;
  reg [`MAR_ROB_SLOT_W-1:0] select_slot_reg;

  // Round-robin pointer, one-hot on the group served first
  reg [GROUPS-1:0] priority_reg;

  reg [GROUPS-1:0] ready;
  reg [`MAR_RID_W-1:0] pick;
  reg [`MAR_ROB_SLOT_W-1:0] pick_head;
  wire [GROUPS-1:0] from_pointer;
  wire [GROUPS-1:0] ready_above;
  wire [GROUPS-1:0] grant;
  wire take;
  wire pop;
  wire [COUNT_W-1:0] push_count;

  // Set every bit at or above the lowest set bit, in log depth
  function [GROUPS-1:0] fill_up;
    input [GROUPS-1:0] bits;
    integer step;
    begin
      fill_up = bits;
      for (step = 1; step < GROUPS; step = step * 2) begin
        fill_up = fill_up | (fill_up << step);
      end
    end
  endfunction

  // Keep the lowest set bit
  function [GROUPS-1:0] lowest;
    input [GROUPS-1:0] bits;
    begin
      lowest = bits & ~fill_up(bits << 1);
    end
  endfunction

  // Offer each group whose oldest packet is complete
  always @(*) begin : ready_groups
    integer g;

    for (g = 0; g < GROUPS; g = g + 1) begin
      ready[g] = (count_reg[g] != {COUNT_W{1'b0}}) && done[head_reg[g]];
    end
  end

  assign take = !select_valid_reg || m_ready;
  assign pop = take && (ready != {GROUPS{1'b0}});

  // Grant the first ready group at or after the pointer
  // The search is written as prefix ORs, because a subtraction across 32 groups ripples
  // through more carry stages than the cycle allows.
  assign from_pointer = fill_up(priority_reg);
  assign ready_above = ready & from_pointer;
  assign grant = lowest((ready_above != {GROUPS{1'b0}}) ? ready_above : ready);

  always @(*) begin : grant_encode
    integer g;

    pick = {`MAR_RID_W{1'b0}};
    pick_head = {`MAR_ROB_SLOT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      pick = pick | (grant[g] ? g[`MAR_RID_W-1:0] : {`MAR_RID_W{1'b0}});
      pick_head = pick_head | (grant[g] ? head_reg[g] : {`MAR_ROB_SLOT_W{1'b0}});
    end
  end

  // Rotate the pointer past the winner
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {{(GROUPS - 1) {1'b0}}, 1'b1};
    end else if (pop) begin
      priority_reg <= {grant[GROUPS-2:0], grant[GROUPS-1]};
    end
  end

  // Hold the selected packet until read-out takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
    end else if (take) begin
      select_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      select_slot_reg <= pick_head;
    end
  end

  assign m_valid = select_valid_reg;
  assign m_slot = select_slot_reg;

  // Name the selection of the next cycle, for a descriptor read one cycle ahead
  assign next_valid = take ? pop : select_valid_reg;
  assign next_slot = pop ? pick_head : select_slot_reg;

  // Append at issue, remove at selection
  assign push_count = count_reg[push_rid] - {{(COUNT_W - 1) {1'b0}}, pop && (pick == push_rid)};

  always @(posedge clk) begin : count_regs
    integer g;

    if (!rst_n) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        count_reg[g] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (push_valid && (push_rid == g[`MAR_RID_W-1:0])) begin
          count_reg[g] <= push_count + 1'b1;
        end else if (pop && (pick == g[`MAR_RID_W-1:0])) begin
          count_reg[g] <= count_reg[g] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : list_regs
    integer g;

    if (!rst_n) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        head_reg[g] <= {`MAR_ROB_SLOT_W{1'b0}};
        tail_reg[g] <= {`MAR_ROB_SLOT_W{1'b0}};
      end
    end else begin
      if (pop) begin
        head_reg[pick] <= next_reg[pick_head];
      end
      if (push_valid) begin
        tail_reg[push_rid] <= push_slot;
        if (push_count == {COUNT_W{1'b0}}) begin
          head_reg[push_rid] <= push_slot;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid && (push_count != {COUNT_W{1'b0}})) begin
      next_reg[tail_reg[push_rid]] <= push_slot;
    end
  end

endmodule

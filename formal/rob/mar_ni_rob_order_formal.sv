// Reorder release proof harness

`include "mar_defs.vh"

module mar_ni_rob_order_formal (
    input wire clk,

    input wire push_request,
    input wire [1:0] push_pick,
    input wire [`MAR_RID_W-1:0] push_rid,
    input wire [3:0] land,
    input wire [3:0] retire,
    input wire [`MAR_ROB_SLOTS-1:0] stale_done,
    input wire r_ready
);

  localparam SLOTS = 4;
  localparam GROUPS = `MAR_REMAP_ENTRIES;
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] ISSUED = 2'd1;
  localparam [1:0] COMPLETE = 2'd2;
  localparam [1:0] RELEASED = 2'd3;

  // A group head that is complete leaves within this many cycles when R never stalls:
  // one pop for each of the other three slots' groups ahead of it in round robin, one
  // for itself, and one cycle in the select register.
  localparam RELEASE_BOUND = 5;

  localparam WAIT_W = 4;

  // Take the release-list invariants as facts in the progress proof, which runs under a
  // narrower R assumption than the order proof that proves them
`ifdef PROGRESS
`define FACT assume
`else
`define FACT assert
`endif

  function automatic at_most_one(input [31:0] bits);
    at_most_one = (bits & (bits - 1)) == 32'd0;
  endfunction

  // Reset in the first cycle only
  reg  started_reg = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  assign rst_n = started_reg;

  // Slot state kept by the harness in place of the ROB
  reg [1:0] state_reg[0:SLOTS-1];
  reg [`MAR_RID_W-1:0] rid_reg[0:SLOTS-1];
  reg [SLOTS-1:0] older_reg[0:SLOTS-1];
  reg [SLOTS-1:0] done_reg;
  reg [WAIT_W-1:0] wait_reg[0:SLOTS-1];

  wire push_valid;
  wire [`MAR_ROB_SLOT_W-1:0] push_slot;
  wire [`MAR_ROB_SLOTS-1:0] done;
  wire m_valid;
  wire [`MAR_ROB_SLOT_W-1:0] m_slot;
  wire next_valid;
  wire [`MAR_ROB_SLOT_W-1:0] next_slot;
  wire release_now;

  assign push_valid = push_request && (state_reg[push_pick] == FREE);
  assign push_slot = {{(`MAR_ROB_SLOT_W - 2) {1'b0}}, push_pick};
  assign release_now = m_valid && r_ready;

  // Keep stale done bits above the four slots, as the ROB keeps them after read-out
  assign done = {stale_done[`MAR_ROB_SLOTS-1:SLOTS], done_reg};

  mar_ni_rob_order dut (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_rid(push_rid),
      .push_slot(push_slot),
      .done(done),
      .m_valid(m_valid),
      .m_ready(r_ready),
      .m_slot(m_slot),
      .next_valid(next_valid),
      .next_slot(next_slot)
  );

  // Keep the look-ahead of the previous cycle, which names the descriptor read for read-out
  reg past_valid_reg = 1'b0;
  reg next_valid_reg;
  reg [`MAR_ROB_SLOT_W-1:0] next_slot_reg;

  always @(posedge clk) begin
    past_valid_reg <= rst_n;
    next_valid_reg <= next_valid;
    next_slot_reg  <= next_slot;
  end

  wire [SLOTS-1:0] hit;
  wire [SLOTS-1:0] live;
  wire [SLOTS-1:0] queued;
  wire [SLOTS-1:0] blocked;
  wire [SLOTS-1:0] releasable;
  wire [SLOTS-1:0] selected;
  wire [SLOTS-1:0] released;
  wire [SLOTS-1:0] settled;
  wire [2:0] released_count;
  wire [2:0] settled_count;

  genvar k;
  genvar n;
  genvar c;
  genvar g;
  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_slot
      wire [SLOTS-1:0] ahead;
      wire [SLOTS-1:0] queued_ahead;
      wire [SLOTS-1:0] queued_behind;
      wire [SLOTS-1:0] follows;

      assign hit[k] = release_now && (m_slot == k);
      assign live[k] = (state_reg[k] == ISSUED) || (state_reg[k] == COMPLETE);
      assign selected[k] = dut.select_valid_reg && (dut.select_slot_reg == k);
      assign queued[k] = live[k] && !selected[k];

      for (n = 0; n < SLOTS; n = n + 1) begin : g_other
        wire [SLOTS-1:0] between;

        assign ahead[n] = live[n] && older_reg[k][n] && (rid_reg[n] == rid_reg[k]);
        assign queued_ahead[n] = queued[n] && ahead[n];
        assign queued_behind[n] = queued[n] && live[k] && older_reg[n][k] && (rid_reg[n] == rid_reg[k]);

        for (c = 0; c < SLOTS; c = c + 1) begin : g_between
          assign between[c] = queued_behind[c] && older_reg[n][c];
        end

        assign follows[n] = queued[k] && queued_behind[n] && (between == {SLOTS{1'b0}});
      end

      assign released[k] = state_reg[k] == RELEASED;
      assign settled[k] = released[k] || (state_reg[k] == FREE);
      assign blocked[k] = |ahead;
      assign releasable[k] = (state_reg[k] == COMPLETE) && !blocked[k];

      // Step slot state on push, landing, read-out and retirement
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[k] <= FREE;
          done_reg[k]  <= 1'b0;
        end else if (push_valid && (push_pick == k)) begin
          state_reg[k] <= ISSUED;
          done_reg[k]  <= 1'b0;
        end else if (land[k] && (state_reg[k] == ISSUED)) begin
          state_reg[k] <= COMPLETE;
          done_reg[k]  <= 1'b1;
        end else if (hit[k]) begin
          state_reg[k] <= RELEASED;
        end else if (retire[k] && (state_reg[k] == RELEASED)) begin
          state_reg[k] <= FREE;
        end
      end

      // Record which live slots were issued earlier, and forget a slot once it is reused
      always @(posedge clk) begin
        if (!rst_n) begin
          older_reg[k] <= {SLOTS{1'b0}};
        end else if (push_valid && (push_pick == k)) begin
          older_reg[k] <= live;
        end else if (push_valid) begin
          older_reg[k][push_pick] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (push_valid && (push_pick == k)) begin
          rid_reg[k] <= push_rid;
        end
      end

      // Count cycles a releasable slot waits
      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg[k] <= {WAIT_W{1'b0}};
        end else if (releasable[k] && !hit[k]) begin
          wait_reg[k] <= wait_reg[k] + 1'b1;
        end else begin
          wait_reg[k] <= {WAIT_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
`ifdef ORDER
          // Check read-out of complete slots, oldest first within a group
          `FACT (!hit[k] || (state_reg[k] == COMPLETE));
          `FACT (!hit[k] || !blocked[k]);

          // Check the release list against the slots in flight
          `FACT (!queued[k] || (queued_ahead != {SLOTS{1'b0}}) || (dut.head_reg[rid_reg[k]] == k));
          `FACT (!queued[k] || (queued_behind != {SLOTS{1'b0}}) || (dut.tail_reg[rid_reg[k]] == k));
          `FACT (!selected[k] || releasable[k]);
          `FACT (!live[k] || (done_reg[k] == (state_reg[k] == COMPLETE)));
          `FACT (!older_reg[k][k]);
`endif
`ifdef PROGRESS
          assert (wait_reg[k] < RELEASE_BOUND);
`ifdef ORDER
          // Account for the slots selected while this one waits: the last is still
          // selected, the one before is released, and the one before that is released or free
          if (releasable[k] && !selected[k]) begin
            assert (wait_reg[k] < RELEASE_BOUND - 1);
            assert ((wait_reg[k] < 1) || dut.select_valid_reg);
            assert ((wait_reg[k] < 2) || (released_count >= 1));
            assert ((wait_reg[k] < 3) || (settled_count >= 2));
          end
`endif
`endif
        end
      end

      for (n = 0; n < SLOTS; n = n + 1) begin : g_pair
        always @(posedge clk) begin
          if (rst_n) begin
`ifdef ORDER
            `FACT (!follows[n] || (dut.next_reg[k] == n));
            `FACT (!(live[k] && live[n]) || (k == n) || (older_reg[k][n] != older_reg[n][k]));
`endif
          end
        end

        for (c = 0; c < SLOTS; c = c + 1) begin : g_chain
          always @(posedge clk) begin
            if (rst_n) begin
`ifdef ORDER
              `FACT (!(live[k] && live[n] && live[c] && older_reg[k][n] && older_reg[n][c]) || older_reg[k][c]);
`endif
            end
          end
        end
      end
    end

    assign released_count = released[0] + released[1] + released[2] + released[3];
    assign settled_count = settled[0] + settled[1] + settled[2] + settled[3];

    // Check every group count against the slots in flight
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [2:0] members;

      assign members = (queued[0] && (rid_reg[0] == g)) + (queued[1] && (rid_reg[1] == g))
          + (queued[2] && (rid_reg[2] == g)) + (queued[3] && (rid_reg[3] == g));

      always @(posedge clk) begin
        if (rst_n) begin
`ifdef ORDER
          `FACT (dut.count_reg[g] == members);
`endif
        end
      end
    end
  endgenerate

`ifdef PROGRESS
  // Take R data every cycle
  always @(*) begin
    assume (r_ready);
  end
`endif

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ORDER
      `FACT (!release_now || (hit != {SLOTS{1'b0}}));
      `FACT (!dut.select_valid_reg || (selected != {SLOTS{1'b0}}));
      `FACT (at_most_one(dut.priority_reg) && (dut.priority_reg != {GROUPS{1'b0}}));

      // Check that the look-ahead named this cycle's selection
      `FACT (!past_valid_reg || (m_valid == next_valid_reg));
      `FACT (!past_valid_reg || !m_valid || (m_slot == next_slot_reg));
`endif
    end
  end

`ifdef COVER
  // Show slot reuse, two groups sharing the buffer and the longest wait
  reg [2:0] released_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_count_reg <= 3'd0;
    end else if (release_now && (released_count_reg != 3'd7)) begin
      released_count_reg <= released_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (released_count_reg == 3'd3);
      cover (hit[0] && live[1] && (rid_reg[1] == rid_reg[0]));
      cover ((live == 4'b1111) && (rid_reg[0] != rid_reg[1]));
`ifdef PROGRESS
      cover (wait_reg[0] == RELEASE_BOUND - 1);
`endif
    end
  end
`endif

endmodule

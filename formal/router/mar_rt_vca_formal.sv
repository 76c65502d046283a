// VC allocator proof harness

`include "mar_defs.vh"

module mar_rt_vca_formal (
    input wire clk,

    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input wire [         `MAR_PORTS*`MAR_NUM_VC*5-1:0] vc_key,
    input wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] credit_ok,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] release_vc,

    input wire [`MAR_PORT_W+`MAR_VC_W-1:0] start_watch_out,
    input wire [                      3:0] start_watch_requester
);

  localparam VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam REQUESTERS = `MAR_PORTS * 2;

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

  wire [VCS-1:0] cand_lane;
  wire [VCS-1:0] spec_ready;
  wire [VCS-1:0] vca_grant;

  mar_rt_vca dut (
      .clk(clk),
      .rst_n(rst_n),
      .vc_routing(vc_routing),
      .vc_key(vc_key),
      .route_port(route_port),
      .front_strict(front_strict),
      .credit_ok(credit_ok),
      .release_vc(release_vc),
      .cand_lane(cand_lane),
      .spec_ready(spec_ready),
      .vca_grant(vca_grant)
  );

  // Route every waiting head to exactly one port, never back where it came from
  genvar i;
  genvar j;
  generate
    for (i = 0; i < VCS; i = i + 1) begin : g_input
      localparam IN_PORT = i / `MAR_NUM_VC;

      wire [`MAR_PORTS-1:0] port;
      wire [VCS-1:0] won;

      assign port = route_port[i*`MAR_PORTS+:`MAR_PORTS];

      always @(*) begin
        if (vc_routing[i]) begin
          assume (port != {`MAR_PORTS{1'b0}});
          assume (at_most_one(port));
          if (IN_PORT != `MAR_PORT_LOCAL) begin
            assume (!port[IN_PORT]);
          end
        end
      end

      for (j = 0; j < VCS; j = j + 1) begin : g_output
        localparam IN_INDEX = (i / `MAR_NUM_VC) * 2 + (i % 2);

        if (((i >> 1) & 1) == ((j >> 1) & 1)) begin : g_same_class
          assign won[j] = dut.out_grant[j*REQUESTERS+IN_INDEX];
        end else begin : g_other_class
          assign won[j] = 1'b0;
        end
      end

      // Check one output VC per head, matching its lane and port
      always @(posedge clk) begin
        if (rst_n) begin
          assert (at_most_one(won));
          assert (vca_grant[i] == (won != {VCS{1'b0}}));
          assert (!vca_grant[i] || vc_routing[i]);
          assert (!vca_grant[i] || !front_strict[i] || (cand_lane[i] == (i % 2)));
        end
      end
    end

    // Check one head per output VC, and only a free one
    for (j = 0; j < VCS; j = j + 1) begin : g_out_vc
      always @(posedge clk) begin
        if (rst_n) begin
          assert (at_most_one(dut.out_grant[j*REQUESTERS+:REQUESTERS]));
          assert (!dut.allocated[j] || !dut.busy_reg[j]);
        end
      end
    end
  endgenerate

`ifdef FAIR
`define MAR_VCA_WATCH
`endif
`ifdef WAIT
`define MAR_VCA_WATCH
`endif

`ifdef MAR_VCA_WATCH
  // Watch one output VC and one head of its class, both chosen during reset
  reg [`MAR_PORT_W+`MAR_VC_W-1:0] watch_out_reg;
  reg [3:0] watch_requester_reg;
  wire [REQUESTERS-1:0] oldest_at[0:VCS-1];
  integer out_index;
  integer head_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_out_reg <= start_watch_out;
      watch_requester_reg <= start_watch_requester;
    end
  end

  always @(*) begin
    assume (start_watch_out < VCS);
    assume (start_watch_requester < REQUESTERS);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (watch_out_reg < VCS);
      assert (watch_requester_reg < REQUESTERS);
    end
  end

  // Find the oldest heads that request each output VC
  genvar k;
  genvar m;
  generate
    for (j = 0; j < VCS; j = j + 1) begin : g_oldest
      localparam OUT_PORT = j / `MAR_NUM_VC;
      localparam CLASS = (j >> 1) & 1;
      localparam LANE = j & 1;

      wire [REQUESTERS-1:0] request;

      for (k = 0; k < REQUESTERS; k = k + 1) begin : g_head
        localparam IN_VC = (k / 2) * `MAR_NUM_VC + CLASS * 2 + (k % 2);

        wire [REQUESTERS-1:0] beaten;

        assign request[k] = dut.vca_request[IN_VC] && route_port[IN_VC*`MAR_PORTS+OUT_PORT]
            && (cand_lane[IN_VC] == LANE);

        for (m = 0; m < REQUESTERS; m = m + 1) begin : g_other
          localparam OTHER_VC = (m / 2) * `MAR_NUM_VC + CLASS * 2 + (m % 2);

          if (m == k) begin : g_self
            assign beaten[m] = 1'b0;
          end else begin : g_compare
            assign beaten[m] = request[m] && (vc_key[OTHER_VC*5+:5] > vc_key[IN_VC*5+:5]);
          end
        end

        assign oldest_at[j][k] = request[k] && (beaten == {REQUESTERS{1'b0}});
      end
    end
  endgenerate
`endif

`ifdef FAIR
  reg [3:0] lost_reg;
  reg [REQUESTERS-1:0] oldest;
  reg granted;

  // Select the watched output VC and head
  always @(*) begin
    oldest = {REQUESTERS{1'b0}};
    granted = 1'b0;
    for (out_index = 0; out_index < VCS; out_index = out_index + 1) begin
      if (watch_out_reg == out_index) begin
        oldest = oldest_at[out_index];
        for (head_index = 0; head_index < REQUESTERS; head_index = head_index + 1) begin
          if (watch_requester_reg == head_index) begin
            granted = dut.out_grant[out_index*REQUESTERS+head_index];
          end
        end
      end
    end
  end

  // Count the allocations that the watched head loses in a row while among the oldest
  always @(posedge clk) begin
    if (!rst_n || granted || ((oldest != {REQUESTERS{1'b0}}) && !oldest[watch_requester_reg])) begin
      lost_reg <= 4'd0;
    end else if (oldest[watch_requester_reg]) begin
      lost_reg <= lost_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (lost_reg < REQUESTERS);
    end
  end
`endif

`ifdef WAIT
  // Take the busy time of an output VC that vc_release proves, and lose at most one
  // allocation to each other head of the class
  localparam HOLD_MAX = 477;
  localparam WAIT_MAX = REQUESTERS * (HOLD_MAX + 1) - 1;

  // Watch a strict head and the output VC it asks for
  reg [8:0] hold_reg;
  reg [3:0] lost_reg;
  reg [12:0] wait_reg;
  reg waiting_reg;
  reg [REQUESTERS-1:0] oldest;
  reg [REQUESTERS-1:0] mask;
  reg [`MAR_PORTS-1:0] watch_port;
  reg watch_routing;
  reg watch_strict;
  reg granted;
  reg busy;
  reg allocated;
  reg released;
  wire [REQUESTERS-1:0] mask_at[0:VCS-1];

  // Count the requesters that round robin can still serve before the watched head
  function automatic [3:0] ahead(input [REQUESTERS-1:0] rr_mask, input [3:0] head);
    integer n;
    begin
      ahead = 4'd0;
      for (n = 0; n < REQUESTERS; n = n + 1) begin
        if (rr_mask[head] ? (rr_mask[n] && (n < head)) : (rr_mask[n] || (n < head))) begin
          ahead = ahead + 1'b1;
        end
      end
    end
  endfunction

  // Match the lanes, because a strict head keeps the lane of its own VC
  always @(*) begin
    assume (start_watch_requester[0] == start_watch_out[0]);
  end

  generate
    for (j = 0; j < VCS; j = j + 1) begin : g_mask
      // Check every round-robin mask covers the requesters above one index
      assign mask_at[j] = dut.g_output[j].u_arb.mask_reg;

      always @(posedge clk) begin
        if (rst_n) begin
          assert ((mask_at[j] & ~(mask_at[j] >> 1)) == (mask_at[j] & 10'b10_0000_0000));
        end
      end
    end
  endgenerate

  // Select the watched head and output VC
  always @(*) begin
    oldest = {REQUESTERS{1'b0}};
    mask = {REQUESTERS{1'b0}};
    watch_port = {`MAR_PORTS{1'b0}};
    watch_routing = 1'b0;
    watch_strict = 1'b0;
    granted = 1'b0;
    busy = 1'b0;
    allocated = 1'b0;
    released = 1'b0;
    for (out_index = 0; out_index < VCS; out_index = out_index + 1) begin
      if (watch_out_reg == out_index) begin
        oldest = oldest_at[out_index];
        mask = mask_at[out_index];
        busy = dut.busy_reg[out_index];
        allocated = dut.allocated[out_index];
        released = release_vc[out_index];
        for (head_index = 0; head_index < REQUESTERS; head_index = head_index + 1) begin
          if (watch_requester_reg == head_index) begin
            granted = dut.out_grant[out_index*REQUESTERS+head_index];
            watch_port = route_port[((head_index/2)*`MAR_NUM_VC+((out_index>>1)&1)*2+(head_index%2))*`MAR_PORTS+:`MAR_PORTS];
            watch_routing = vc_routing[(head_index/2)*`MAR_NUM_VC+((out_index>>1)&1)*2+(head_index%2)];
            watch_strict = front_strict[(head_index/2)*`MAR_NUM_VC+((out_index>>1)&1)*2+(head_index%2)];
          end
        end
      end
    end
  end

  // Keep the watched strict head waiting on its port, and hold the VC at most HOLD_MAX cycles
  always @(*) begin
    if (waiting_reg || watch_routing) begin
      assume (watch_routing && watch_strict);
      assume (watch_port == (5'b00001 << (watch_out_reg / `MAR_NUM_VC)));
    end
    if (released) begin
      assume (busy || allocated);
    end
    if (busy && (hold_reg == HOLD_MAX - 1)) begin
      assume (released);
    end
  end

  // Count busy cycles, lost allocations and waiting cycles
  always @(posedge clk) begin
    if (!rst_n || !busy) begin
      hold_reg <= 9'd0;
    end else begin
      hold_reg <= hold_reg + 1'b1;
    end
    if (!rst_n) begin
      waiting_reg <= 1'b0;
    end else begin
      waiting_reg <= watch_routing && !granted;
    end
    if (!rst_n || !watch_routing || granted || ((oldest != {REQUESTERS{1'b0}}) && !oldest[watch_requester_reg])) begin
      lost_reg <= 4'd0;
      wait_reg <= 13'd0;
    end else begin
      lost_reg <= lost_reg + allocated;
      wait_reg <= wait_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (watch_requester_reg[0] == watch_out_reg[0]);
      assert (hold_reg <= HOLD_MAX);
      assert (!busy || (hold_reg < HOLD_MAX));
      assert (lost_reg + ahead(mask, watch_requester_reg) < REQUESTERS);
      assert (wait_reg <= lost_reg * (HOLD_MAX + 1) + hold_reg);
      assert (wait_reg <= WAIT_MAX);
    end
  end
`endif

endmodule

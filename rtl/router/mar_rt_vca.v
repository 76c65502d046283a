// Router VC allocator

`include "mar_defs.vh"

module mar_rt_vca #(
    parameter KEY_W = 5
) (
    input wire clk,
    input wire rst_n,

    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input  wire [     `MAR_PORTS*`MAR_NUM_VC*KEY_W-1:0] vc_key,
    input  wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] credit_ok,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] release_vc,
    output wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] cand_lane,
    output wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] spec_ready,
    output reg  [           `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant
);

  localparam VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam CLASS_REQUESTERS = `MAR_PORTS * 2;

  reg  [                                VCS-1:0] busy_reg;
  wire [                                VCS-1:0] allocated;
  wire [                                VCS-1:0] vca_request;
  wire [               VCS*CLASS_REQUESTERS-1:0] out_grant;
  wire [2*CLASS_REQUESTERS*CLASS_REQUESTERS-1:0] outranked;

  genvar i;
  genvar j;
  genvar o;
  genvar k;
  genvar c;
  genvar m;
  generate

    // Pick one output VC per waiting head
    for (i = 0; i < VCS; i = i + 1) begin : g_input
      localparam CLASS = (i >> 1) & 1;
      localparam LANE = i & 1;

      wire [`MAR_PORTS-1:0] port;
      wire [`MAR_PORTS-1:0] free0_vec;
      wire [`MAR_PORTS-1:0] free1_vec;
      wire [`MAR_PORTS-1:0] credit0_vec;
      wire [`MAR_PORTS-1:0] credit1_vec;
      wire free0;
      wire free1;
      wire ready0;
      wire ready1;
      wire lane;

      assign port = route_port[i*`MAR_PORTS+:`MAR_PORTS];
      for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_port
        assign free0_vec[o]   = !busy_reg[o*`MAR_NUM_VC+CLASS*2];
        assign free1_vec[o]   = !busy_reg[o*`MAR_NUM_VC+CLASS*2+1];
        assign credit0_vec[o] = credit_ok[o*`MAR_NUM_VC+CLASS*2];
        assign credit1_vec[o] = credit_ok[o*`MAR_NUM_VC+CLASS*2+1];
      end
      assign free0 = |(port & free0_vec);
      assign free1 = |(port & free1_vec);
      assign ready0 = free0 && (|(port & credit0_vec));
      assign ready1 = free1 && (|(port & credit1_vec));

      // Strict packets keep their lane, loose ones prefer a VC that can send now
      assign lane = front_strict[i] ? (LANE != 0) : (!ready0 && (ready1 || !free0));

      assign cand_lane[i] = lane;
      assign vca_request[i] = vc_routing[i] && (lane ? free1 : free0);
      assign spec_ready[i] = vc_routing[i] && (lane ? ready1 : ready0);
    end

    // Compare the keys of the heads of each class once for all outputs
    for (c = 0; c < 2; c = c + 1) begin : g_class
      for (k = 0; k < CLASS_REQUESTERS; k = k + 1) begin : g_head
        localparam IN_VC = (k >> 1) * `MAR_NUM_VC + c * 2 + (k & 1);

        for (m = 0; m < CLASS_REQUESTERS; m = m + 1) begin : g_other
          localparam OTHER_VC = (m >> 1) * `MAR_NUM_VC + c * 2 + (m & 1);

          if (m == k) begin : g_self
            assign outranked[(c*CLASS_REQUESTERS+k)*CLASS_REQUESTERS+m] = 1'b0;
          end else begin : g_compare
            assign outranked[(c*CLASS_REQUESTERS+k)*CLASS_REQUESTERS+m] = vc_key[OTHER_VC*KEY_W+:KEY_W] > vc_key[IN_VC*KEY_W+:KEY_W];
          end
        end
      end
    end

    // Arbitrate every output VC among the oldest heads of its class
    for (j = 0; j < VCS; j = j + 1) begin : g_output
      localparam OUT_PORT = j >> 2;
      localparam CLASS = (j >> 1) & 1;
      localparam LANE = j & 1;

      wire [CLASS_REQUESTERS-1:0] request;
      wire [CLASS_REQUESTERS-1:0] oldest;

      for (k = 0; k < CLASS_REQUESTERS; k = k + 1) begin : g_request
        localparam IN_VC = (k >> 1) * `MAR_NUM_VC + CLASS * 2 + (k & 1);

        assign request[k] = vca_request[IN_VC] && route_port[IN_VC*`MAR_PORTS+OUT_PORT] && (cand_lane[IN_VC] == (LANE != 0));
      end

      for (k = 0; k < CLASS_REQUESTERS; k = k + 1) begin : g_oldest
        assign oldest[k] = request[k] && !(|(request & outranked[(CLASS*CLASS_REQUESTERS+k)*CLASS_REQUESTERS+:CLASS_REQUESTERS]));
      end

      // Round robin among equal keys
      mar_rt_rr #(
          .N(CLASS_REQUESTERS)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .request(oldest),
          .advance(1'b1),
          .grant(out_grant[j*CLASS_REQUESTERS+:CLASS_REQUESTERS])
      );

      assign allocated[j] = |out_grant[j*CLASS_REQUESTERS+:CLASS_REQUESTERS];
    end
  endgenerate

  // Collect the grant of every head
  integer in_vc;
  integer out_vc;
  integer port_index;
  integer lane_index;

  always @(*) begin
    vca_grant = {VCS{1'b0}};
    for (in_vc = 0; in_vc < VCS; in_vc = in_vc + 1) begin
      for (port_index = 0; port_index < `MAR_PORTS; port_index = port_index + 1) begin
        for (lane_index = 0; lane_index < 2; lane_index = lane_index + 1) begin
          out_vc = port_index * `MAR_NUM_VC + ((in_vc >> 1) & 1) * 2 + lane_index;
          if (out_grant[out_vc*CLASS_REQUESTERS+(in_vc>>2)*2+(in_vc&1)]) begin
            vca_grant[in_vc] = 1'b1;
          end
        end
      end
    end
  end

  // Hold output VCs until their tail leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {VCS{1'b0}};
    end else begin
      busy_reg <= (busy_reg | allocated) & ~release_vc;
    end
  end

endmodule

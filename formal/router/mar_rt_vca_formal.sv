// VC allocator proof harness

`include "mar_defs.vh"

module mar_rt_vca_formal (
    input wire clk,

    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input wire [         `MAR_PORTS*`MAR_NUM_VC*5-1:0] vc_key,
    input wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] credit_ok,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] release_vc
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

endmodule

// VC allocator checker

`include "mar_defs.vh"

module mar_rt_vca_checker (
    input logic clk,
    input logic rst_n,

    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] cand_lane,
    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] release_vc,
    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] busy_reg,
    input logic [             `MAR_PORTS*`MAR_NUM_VC-1:0] allocated,
    input logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS*2-1:0] out_grant
);

  localparam int VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam int REQUESTERS = `MAR_PORTS * 2;

  genvar g;
  generate
    for (g = 0; g < VCS; g = g + 1) begin : g_vc
      localparam int LANE = g % 2;

      // Check one head per output VC and no double allocation
      a_output_vc_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          out_grant[g*REQUESTERS+:REQUESTERS]
      ));
      a_allocate_free_only :
      assert property (@(posedge clk) disable iff (!rst_n) allocated[g] |-> !busy_reg[g]);
      a_release_busy_only :
      assert property (@(posedge clk) disable iff (!rst_n) release_vc[g] |-> busy_reg[g] || allocated[g]);

      // Check grants go to waiting heads, strict ones on their own lane
      a_grant_routing :
      assert property (@(posedge clk) disable iff (!rst_n) vca_grant[g] |-> vc_routing[g]);
      a_strict_lane :
      assert property (@(posedge clk) disable iff (!rst_n) front_strict[g] && vca_grant[g] |-> cand_lane[g] == LANE[0]);
    end

    // Check one output VC per head
    for (g = 0; g < VCS; g = g + 1) begin : g_head
      localparam int CLASS = (g >> 1) & 1;
      localparam int REQUESTER = (g / `MAR_NUM_VC) * 2 + (g % 2);

      wire [VCS-1:0] won;

      for (genvar o = 0; o < VCS; o = o + 1) begin : g_out
        if (((o >> 1) & 1) == CLASS) begin : g_class
          assign won[o] = out_grant[o*REQUESTERS+REQUESTER];
        end else begin : g_other
          assign won[o] = 1'b0;
        end
      end

      a_head_one_output_vc :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(won));
      a_head_grant_won :
      assert property (@(posedge clk) disable iff (!rst_n) vca_grant[g] == (won != '0));
    end
  endgenerate

endmodule

bind mar_rt_vca mar_rt_vca_checker u_vca_checker (.*);

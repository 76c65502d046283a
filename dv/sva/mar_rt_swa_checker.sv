// Switch allocator checker

`include "mar_defs.vh"

module mar_rt_swa_checker (
    input logic clk,
    input logic rst_n,

    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] sa_request,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] sa_grant,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input logic [ `MAR_PORTS*`MAR_PORTS-1:0] out_select,
    input logic [            `MAR_PORTS-1:0] used,
    input logic [            `MAR_PORTS-1:0] out_fire
);

  genvar g;
  genvar n;
  generate
    for (g = 0; g < `MAR_PORTS; g = g + 1) begin : g_port
      wire [`MAR_PORTS-1:0] won_at;

      for (n = 0; n < `MAR_PORTS; n = n + 1) begin : g_column
        assign won_at[n] = out_select[n*`MAR_PORTS+g] && used[g];
      end

      // Check exclusive grants
      a_output_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          out_select[g*`MAR_PORTS+:`MAR_PORTS]
      ));
      a_input_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(won_at));
      a_input_vc_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          sa_grant[g*`MAR_NUM_VC+:`MAR_NUM_VC]
      ));
      a_fire_has_winner :
      assert property (@(posedge clk) disable iff (!rst_n) out_fire[g] |-> |(out_select[g*`MAR_PORTS+:`MAR_PORTS] & used));
      if (g != `MAR_PORT_LOCAL) begin : g_no_u_turn
        a_no_u_turn :
        assert property (@(posedge clk) disable iff (!rst_n) !out_select[g*`MAR_PORTS+g]);
      end
    end

    // Check grants against requests and VC allocation
    for (g = 0; g < `MAR_PORTS * `MAR_NUM_VC; g = g + 1) begin : g_vc
      a_grant_requested :
      assert property (@(posedge clk) disable iff (!rst_n) sa_grant[g] |-> sa_request[g]);
      a_grant_has_vc :
      assert property (@(posedge clk) disable iff (!rst_n) sa_grant[g] |-> vc_active[g] || vca_grant[g]);
    end
  endgenerate

endmodule

bind mar_rt_swa mar_rt_swa_checker u_swa_checker (.*);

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
    input logic [            `MAR_PORTS-1:0] out_fire,
    input logic                              m_flit_valid,
    input logic [             `MAR_DIRS-1:0] link_flit_valid,
    input logic [ `MAR_DIRS*`MAR_FLIT_W-1:0] link_flit_data
);

  function automatic logic [`MAR_FLIT_W-1:0] set_field();
    logic [`MAR_FLIT_W-1:0] field = '0;
    field[`MAR_RT_SET] = '1;
    return field;
  endfunction

  localparam logic [`MAR_FLIT_W-1:0] SET_FIELD = set_field();

  logic [1:0] running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= '0;
    else running <= {running[0], 1'b1};
  end

  // Check that every fired output hands its flit over a cycle later, and the local port
  // leaves its register a cycle after that
  a_link_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
    running[0] |-> link_flit_valid == $past(out_fire[`MAR_PORTS-1:1]));
  a_local_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
    running[1] |-> m_flit_valid == $past(out_fire[`MAR_PORT_LOCAL], 2));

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

    // Check that a mesh output without a flit hands over no data
    for (g = 0; g < `MAR_DIRS; g = g + 1) begin : g_link
      a_idle_link_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
        !link_flit_valid[g] |-> (link_flit_data[g*`MAR_FLIT_W+:`MAR_FLIT_W] & ~SET_FIELD) == '0);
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

// Router testbench top

`include "mar_defs.vh"

module mar_router_tb;
  import mar_router_tb_pkg::*;

  logic clk;
  mar_router_if link (.clk(clk));

  wire [`MAR_PORTS-1:0] s_flit_valid;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] s_flit_vc;
  wire [`MAR_PORTS-1:0] s_flit_head;
  wire [`MAR_PORTS-1:0] s_flit_tail;
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data;
  wire [`MAR_PORTS-1:0] s_credit_valid;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] s_credit_vc;
  wire [`MAR_PORTS-1:0] m_flit_valid;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc;
  wire [`MAR_PORTS-1:0] m_flit_head;
  wire [`MAR_PORTS-1:0] m_flit_tail;
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data;
  wire [`MAR_PORTS-1:0] m_credit_valid;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] m_credit_vc;
  wire [`MAR_DIRS*`MAR_CONG_W-1:0] s_congestion;
  wire [`MAR_DIRS*`MAR_CONG_W-1:0] m_congestion;

  // Flatten the links onto the router buses
  for (genvar p = 0; p < `MAR_PORTS; p++) begin : g_port
    assign s_flit_valid[p] = link.s_flit_valid[p];
    assign s_flit_vc[`MAR_VC_W*p+:`MAR_VC_W] = link.s_flit_vc[p];
    assign s_flit_head[p] = link.s_flit_head[p];
    assign s_flit_tail[p] = link.s_flit_tail[p];
    assign s_flit_data[`MAR_FLIT_W*p+:`MAR_FLIT_W] = link.s_flit_data[p];
    assign link.s_credit_valid[p] = s_credit_valid[p];
    assign link.s_credit_vc[p] = s_credit_vc[`MAR_VC_W*p+:`MAR_VC_W];
    assign link.m_flit_valid[p] = m_flit_valid[p];
    assign link.m_flit_vc[p] = m_flit_vc[`MAR_VC_W*p+:`MAR_VC_W];
    assign link.m_flit_head[p] = m_flit_head[p];
    assign link.m_flit_tail[p] = m_flit_tail[p];
    assign link.m_flit_data[p] = m_flit_data[`MAR_FLIT_W*p+:`MAR_FLIT_W];
    assign m_credit_valid[p] = link.m_credit_valid[p];
    assign m_credit_vc[`MAR_VC_W*p+:`MAR_VC_W] = link.m_credit_vc[p];
    if (p == `MAR_PORT_LOCAL) begin : g_local
      assign link.s_congestion[p] = '0;
    end else begin : g_mesh
      assign link.s_congestion[p] = s_congestion[`MAR_CONG_W*(p-1)+:`MAR_CONG_W];
      assign m_congestion[`MAR_CONG_W*(p-1)+:`MAR_CONG_W] = link.m_congestion[p];
    end
  end

  mar_router u_router (
      .clk(clk),
      .rst_n(link.rst_n),
      .node_x(link.node_x),
      .node_y(link.node_y),
      .cfg_threshold(link.cfg_threshold),
      .s_flit_valid(s_flit_valid),
      .s_flit_vc(s_flit_vc),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc(s_credit_vc),
      .s_congestion(s_congestion),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc(m_credit_vc),
      .m_congestion(m_congestion)
  );

  // Rank key of the input ports, with their key width and priority bonus
  mar_rt_age_key #(
      .KEY_W(5),
      .PRIO_BONUS(2)
  ) u_age_key (
      .mesh_time(link.key_mesh_time),
      .packet_time(link.key_packet_time),
      .packet_prio(link.key_prio),
      .key(link.key_value)
  );

  // Link outputs are registers, so reset must clear them by the next cycle
  a_reset_quiet :
  assert property (@(posedge clk) !link.rst_n |=> (m_flit_valid == '0 && s_credit_valid == '0))
  else $error("router drives a flit or credit in reset");

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    mar_router_tests tests;
    tests = new(link);
    tests.run();
    $finish;
  end
endmodule

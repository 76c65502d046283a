// Checkers bound to every router

`include "mar_defs.vh"
`include "mar_cover_monitor.sv"

bind mar_router mar_route_checker u_route_checker (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .s_flit_valid(in_flit_valid),
    .s_flit_vc(in_flit_vc),
    .s_flit_head(in_flit_head),
    .s_flit_tail(in_flit_tail),
    .s_flit_data(in_flit_data),
    .m_flit_valid(out_flit_valid),
    .m_flit_vc(out_flit_vc),
    .m_flit_head(out_flit_head),
    .m_flit_tail(out_flit_tail),
    .m_flit_data(out_flit_data)
);

bind mar_router mar_link_checker u_link_checker (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .s_flit_valid(in_flit_valid),
    .s_flit_vc(in_flit_vc),
    .s_flit_head(in_flit_head),
    .s_flit_tail(in_flit_tail),
    .s_flit_data(in_flit_data),
    .s_credit_valid(in_credit_valid),
    .s_credit_vc(in_credit_vc),
    .s_congestion(report),
    .m_flit_valid(out_flit_valid),
    .m_flit_vc(out_flit_vc),
    .m_flit_head(out_flit_head),
    .m_flit_tail(out_flit_tail),
    .m_flit_data(out_flit_data),
    .m_credit_return(out_credit_return),
    .m_congestion(remote_measure)
);

bind mar_router mar_cover_monitor u_cover_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .s_flit_valid(in_flit_valid),
    .s_flit_vc(in_flit_vc),
    .s_flit_head(in_flit_head),
    .s_flit_data(in_flit_data),
    .s_credit_valid(in_credit_valid),
    .s_credit_vc(in_credit_vc),
    .m_flit_valid(out_flit_valid),
    .m_flit_vc(out_flit_vc),
    .m_flit_head(out_flit_head),
    .m_flit_data(out_flit_data)
);

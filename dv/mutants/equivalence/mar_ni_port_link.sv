// Local link behind a power-on reset

`include "mar_defs.vh"

module mar_ni_port_link (
    input wire clk,
    input wire rst_n,

    output wire                   link_valid,
    output wire [  `MAR_VC_W-1:0] link_vc,
    output wire                   link_head,
    output wire                   link_tail,
    output wire [`MAR_FLIT_W-1:0] link_data,
    input  wire                   m_credit_valid,
    input  wire [  `MAR_VC_W-1:0] m_credit_vc,

    input  wire                   s_flit_valid,
    input  wire [  `MAR_VC_W-1:0] s_flit_vc,
    input  wire                   s_flit_head,
    input  wire                   s_flit_tail,
    input  wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire                   s_credit_valid,
    output wire [  `MAR_VC_W-1:0] s_credit_vc,

    input  wire [              `MAR_LANES-1:0] s_req_flit_valid,
    input  wire [              `MAR_LANES-1:0] s_req_flit_head,
    input  wire [              `MAR_LANES-1:0] s_req_flit_tail,
    input  wire [  `MAR_LANES*`MAR_FLIT_W-1:0] s_req_flit_data,
    output wire [              `MAR_LANES-1:0] s_req_flit_ready,
    output wire [`MAR_LANES*`MAR_CREDIT_W-1:0] s_req_flit_credit,

    input  wire                   s_rsp_flit_valid,
    input  wire                   s_rsp_flit_lane,
    input  wire                   s_rsp_flit_head,
    input  wire                   s_rsp_flit_tail,
    input  wire [`MAR_FLIT_W-1:0] s_rsp_flit_data,
    output wire                   s_rsp_flit_ready,

    output wire                   m_req_flit_valid,
    output wire                   m_req_flit_lane,
    output wire                   m_req_flit_head,
    output wire                   m_req_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_req_flit_data,
    input  wire                   m_req_credit_valid,
    input  wire                   m_req_credit_lane,

    output wire                   m_rsp_flit_valid,
    output wire                   m_rsp_flit_lane,
    output wire                   m_rsp_flit_head,
    output wire                   m_rsp_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_rsp_flit_data,
    input  wire                   m_rsp_credit_valid,
    input  wire                   m_rsp_credit_lane
);

  wire                   flit_valid;
  wire [  `MAR_VC_W-1:0] flit_vc;
  wire                   flit_head;
  wire                   flit_tail;
  wire [`MAR_FLIT_W-1:0] flit_data;
  wire                   seen;

  // Hold reset in the first cycle, as the reset synchronizer does at power-on
  reg powered_reg = 1'b0;

  always @(posedge clk) begin
    powered_reg <= 1'b1;
  end

  mar_ni_port u_port (
      .clk(clk),
      .rst_n(rst_n && powered_reg),
      .m_flit_valid(flit_valid),
      .m_flit_vc(flit_vc),
      .m_flit_head(flit_head),
      .m_flit_tail(flit_tail),
      .m_flit_data(flit_data),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc(m_credit_vc),
      .s_flit_valid(s_flit_valid),
      .s_flit_vc(s_flit_vc),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc(s_credit_vc),
      .s_req_flit_valid(s_req_flit_valid),
      .s_req_flit_head(s_req_flit_head),
      .s_req_flit_tail(s_req_flit_tail),
      .s_req_flit_data(s_req_flit_data),
      .s_req_flit_ready(s_req_flit_ready),
      .s_req_flit_credit(s_req_flit_credit),
      .s_rsp_flit_valid(s_rsp_flit_valid),
      .s_rsp_flit_lane(s_rsp_flit_lane),
      .s_rsp_flit_head(s_rsp_flit_head),
      .s_rsp_flit_tail(s_rsp_flit_tail),
      .s_rsp_flit_data(s_rsp_flit_data),
      .s_rsp_flit_ready(s_rsp_flit_ready),
      .m_req_flit_valid(m_req_flit_valid),
      .m_req_flit_lane(m_req_flit_lane),
      .m_req_flit_head(m_req_flit_head),
      .m_req_flit_tail(m_req_flit_tail),
      .m_req_flit_data(m_req_flit_data),
      .m_req_credit_valid(m_req_credit_valid),
      .m_req_credit_lane(m_req_credit_lane),
      .m_rsp_flit_valid(m_rsp_flit_valid),
      .m_rsp_flit_lane(m_rsp_flit_lane),
      .m_rsp_flit_head(m_rsp_flit_head),
      .m_rsp_flit_tail(m_rsp_flit_tail),
      .m_rsp_flit_data(m_rsp_flit_data),
      .m_rsp_credit_valid(m_rsp_credit_valid),
      .m_rsp_credit_lane(m_rsp_credit_lane)
  );

  // Show the link fields as the router input port takes them, only with a flit on the link
  assign seen = powered_reg && flit_valid;
  assign link_valid = seen;
  assign link_vc = seen ? flit_vc : {`MAR_VC_W{1'b0}};
  assign link_head = seen && flit_head;
  assign link_tail = seen && flit_tail;
  assign link_data = seen ? flit_data : {`MAR_FLIT_W{1'b0}};

endmodule

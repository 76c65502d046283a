// Local link miter

`include "mar_defs.vh"

module mar_ni_port_miter (
    input wire clk,
    input wire rst_n,

    input wire m_credit_valid,
    input wire [`MAR_VC_W-1:0] m_credit_vc,

    input wire s_flit_valid,
    input wire [`MAR_VC_W-1:0] s_flit_vc,
    input wire s_flit_head,
    input wire s_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_flit_data,

    input wire [`MAR_LANES-1:0] s_req_flit_valid,
    input wire [`MAR_LANES-1:0] s_req_flit_head,
    input wire [`MAR_LANES-1:0] s_req_flit_tail,
    input wire [`MAR_LANES*`MAR_FLIT_W-1:0] s_req_flit_data,

    input wire s_rsp_flit_valid,
    input wire s_rsp_flit_lane,
    input wire s_rsp_flit_head,
    input wire s_rsp_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_rsp_flit_data,

    input wire m_req_credit_valid,
    input wire m_req_credit_lane,
    input wire m_rsp_credit_valid,
    input wire m_rsp_credit_lane
);

  // Outputs of the RTL
  wire gold_flit_valid;
  wire [`MAR_VC_W-1:0] gold_flit_vc;
  wire gold_flit_head;
  wire gold_flit_tail;
  wire [`MAR_FLIT_W-1:0] gold_flit_data;
  wire gold_credit_valid;
  wire [`MAR_VC_W-1:0] gold_credit_vc;
  wire [`MAR_LANES-1:0] gold_req_ready;
  wire [`MAR_LANES*`MAR_CREDIT_W-1:0] gold_req_credit;
  wire gold_rsp_ready;
  wire [1:0] gold_rsp_credit;
  wire gold_req_valid;
  wire gold_req_lane;
  wire gold_req_head;
  wire gold_req_tail;
  wire [`MAR_FLIT_W-1:0] gold_req_data;
  wire gold_rsp_valid;
  wire gold_rsp_lane;
  wire gold_rsp_head;
  wire gold_rsp_tail;
  wire [`MAR_FLIT_W-1:0] gold_rsp_data;

  // Outputs of the faulted copy
  wire gate_flit_valid;
  wire [`MAR_VC_W-1:0] gate_flit_vc;
  wire gate_flit_head;
  wire gate_flit_tail;
  wire [`MAR_FLIT_W-1:0] gate_flit_data;
  wire gate_credit_valid;
  wire [`MAR_VC_W-1:0] gate_credit_vc;
  wire [`MAR_LANES-1:0] gate_req_ready;
  wire [`MAR_LANES*`MAR_CREDIT_W-1:0] gate_req_credit;
  wire gate_rsp_ready;
  wire [1:0] gate_rsp_credit;
  wire gate_req_valid;
  wire gate_req_lane;
  wire gate_req_head;
  wire gate_req_tail;
  wire [`MAR_FLIT_W-1:0] gate_req_data;
  wire gate_rsp_valid;
  wire gate_rsp_lane;
  wire gate_rsp_head;
  wire gate_rsp_tail;
  wire [`MAR_FLIT_W-1:0] gate_rsp_data;

  mar_ni_port gold (
      .clk(clk),
      .rst_n(rst_n),
      .m_flit_valid(gold_flit_valid),
      .m_flit_vc(gold_flit_vc),
      .m_flit_head(gold_flit_head),
      .m_flit_tail(gold_flit_tail),
      .m_flit_data(gold_flit_data),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc(m_credit_vc),
      .s_flit_valid(s_flit_valid),
      .s_flit_vc(s_flit_vc),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(gold_credit_valid),
      .s_credit_vc(gold_credit_vc),
      .s_req_flit_valid(s_req_flit_valid),
      .s_req_flit_head(s_req_flit_head),
      .s_req_flit_tail(s_req_flit_tail),
      .s_req_flit_data(s_req_flit_data),
      .s_req_flit_ready(gold_req_ready),
      .s_req_flit_credit(gold_req_credit),
      .s_rsp_flit_valid(s_rsp_flit_valid),
      .s_rsp_flit_lane(s_rsp_flit_lane),
      .s_rsp_flit_head(s_rsp_flit_head),
      .s_rsp_flit_tail(s_rsp_flit_tail),
      .s_rsp_flit_data(s_rsp_flit_data),
      .s_rsp_flit_ready(gold_rsp_ready),
      .s_rsp_flit_credit(gold_rsp_credit),
      .m_req_flit_valid(gold_req_valid),
      .m_req_flit_lane(gold_req_lane),
      .m_req_flit_head(gold_req_head),
      .m_req_flit_tail(gold_req_tail),
      .m_req_flit_data(gold_req_data),
      .m_req_credit_valid(m_req_credit_valid),
      .m_req_credit_lane(m_req_credit_lane),
      .m_rsp_flit_valid(gold_rsp_valid),
      .m_rsp_flit_lane(gold_rsp_lane),
      .m_rsp_flit_head(gold_rsp_head),
      .m_rsp_flit_tail(gold_rsp_tail),
      .m_rsp_flit_data(gold_rsp_data),
      .m_rsp_credit_valid(m_rsp_credit_valid),
      .m_rsp_credit_lane(m_rsp_credit_lane)
  );

  mar_ni_port_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .m_flit_valid(gate_flit_valid),
      .m_flit_vc(gate_flit_vc),
      .m_flit_head(gate_flit_head),
      .m_flit_tail(gate_flit_tail),
      .m_flit_data(gate_flit_data),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc(m_credit_vc),
      .s_flit_valid(s_flit_valid),
      .s_flit_vc(s_flit_vc),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(gate_credit_valid),
      .s_credit_vc(gate_credit_vc),
      .s_req_flit_valid(s_req_flit_valid),
      .s_req_flit_head(s_req_flit_head),
      .s_req_flit_tail(s_req_flit_tail),
      .s_req_flit_data(s_req_flit_data),
      .s_req_flit_ready(gate_req_ready),
      .s_req_flit_credit(gate_req_credit),
      .s_rsp_flit_valid(s_rsp_flit_valid),
      .s_rsp_flit_lane(s_rsp_flit_lane),
      .s_rsp_flit_head(s_rsp_flit_head),
      .s_rsp_flit_tail(s_rsp_flit_tail),
      .s_rsp_flit_data(s_rsp_flit_data),
      .s_rsp_flit_ready(gate_rsp_ready),
      .s_rsp_flit_credit(gate_rsp_credit),
      .m_req_flit_valid(gate_req_valid),
      .m_req_flit_lane(gate_req_lane),
      .m_req_flit_head(gate_req_head),
      .m_req_flit_tail(gate_req_tail),
      .m_req_flit_data(gate_req_data),
      .m_req_credit_valid(m_req_credit_valid),
      .m_req_credit_lane(m_req_credit_lane),
      .m_rsp_flit_valid(gate_rsp_valid),
      .m_rsp_flit_lane(gate_rsp_lane),
      .m_rsp_flit_head(gate_rsp_head),
      .m_rsp_flit_tail(gate_rsp_tail),
      .m_rsp_flit_data(gate_rsp_data),
      .m_rsp_credit_valid(m_rsp_credit_valid),
      .m_rsp_credit_lane(m_rsp_credit_lane)
  );

  // Hold reset in the first cycle
  reg first_reg = 1'b1;
  reg reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  integer vc;

  // Compare every output once a reset edge has passed, the link fields only with a flit on the
  // link. Reset may be asserted again at any later cycle.
  always @(*) begin
    if (reset_seen_reg) begin
      assert (gold_flit_valid == gate_flit_valid);
      assert (!gold_flit_valid || (gold_flit_vc == gate_flit_vc));
      assert (!gold_flit_valid || (gold_flit_head == gate_flit_head));
      assert (!gold_flit_valid || (gold_flit_tail == gate_flit_tail));
      assert (!gold_flit_valid || (gold_flit_data == gate_flit_data));
      assert (gold_credit_valid == gate_credit_valid);
      assert (gold_credit_vc == gate_credit_vc);
      assert (gold_req_ready == gate_req_ready);
      assert (gold_req_credit == gate_req_credit);
      assert (gold_rsp_ready == gate_rsp_ready);
      assert (gold_rsp_credit == gate_rsp_credit);
      assert (gold_req_valid == gate_req_valid);
      assert (gold_req_lane == gate_req_lane);
      assert (gold_req_head == gate_req_head);
      assert (gold_req_tail == gate_req_tail);
      assert (gold_req_data == gate_req_data);
      assert (gold_rsp_valid == gate_rsp_valid);
      assert (gold_rsp_lane == gate_rsp_lane);
      assert (gold_rsp_head == gate_rsp_head);
      assert (gold_rsp_tail == gate_rsp_tail);
      assert (gold_rsp_data == gate_rsp_data);
    end
  end

  // Compare the flops, the VC field and the payload only while the link is valid, because the
  // payload has no reset and the VC field is reset to different values. These make the output
  // checks inductive at depth 1.
  always @(*) begin
    if (reset_seen_reg) begin
      for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
        assert (gold.credit_reg[vc] == gate.credit_reg[vc]);
        assert (gold.pending_reg[vc] == gate.pending_reg[vc]);
      end
      assert (gold.prefer_response_reg == gate.prefer_response_reg);
      assert (gold.request_turn_reg == gate.request_turn_reg);
      assert (gold.flit_valid_reg == gate.flit_valid_reg);
      assert (gold.flit_head_reg == gate.flit_head_reg);
      assert (gold.flit_tail_reg == gate.flit_tail_reg);
      assert (!gold.flit_valid_reg || (gold.flit_vc_reg == gate.flit_vc_reg));
      assert (!gold.flit_valid_reg || (gold.flit_data_reg == gate.flit_data_reg));
      assert (gold.credit_valid_reg == gate.credit_valid_reg);
      assert (gold.credit_vc_reg == gate.credit_vc_reg);
      assert (gold.u_return_arb.priority_reg == gate.u_return_arb.priority_reg);
    end
  end

endmodule

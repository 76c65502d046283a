// Local link of the interface

`include "mar_defs.vh"

module mar_ni_port (
    input wire clk,
    input wire rst_n,

    output wire m_flit_valid,
    output wire [`MAR_VC_W-1:0] m_flit_vc,
    output wire m_flit_head,
    output wire m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input wire m_credit_valid,
    input wire [`MAR_VC_W-1:0] m_credit_vc,

    input wire s_flit_valid,
    input wire [`MAR_VC_W-1:0] s_flit_vc,
    input wire s_flit_head,
    input wire s_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire s_credit_valid,
    output wire [`MAR_VC_W-1:0] s_credit_vc,

    input wire [`MAR_LANES-1:0] s_req_flit_valid,
    input wire [`MAR_LANES-1:0] s_req_flit_head,
    input wire [`MAR_LANES-1:0] s_req_flit_tail,
    input wire [`MAR_LANES*`MAR_FLIT_W-1:0] s_req_flit_data,
    output wire [`MAR_LANES-1:0] s_req_flit_ready,
    output wire [`MAR_LANES*`MAR_CREDIT_W-1:0] s_req_flit_credit,

    input wire s_rsp_flit_valid,
    input wire s_rsp_flit_lane,
    input wire s_rsp_flit_head,
    input wire s_rsp_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_rsp_flit_data,
    output wire s_rsp_flit_ready,
    output wire [1:0] s_rsp_flit_credit,

    output wire m_req_flit_valid,
    output wire m_req_flit_lane,
    output wire m_req_flit_head,
    output wire m_req_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_req_flit_data,
    input wire m_req_credit_valid,
    input wire m_req_credit_lane,

    output wire m_rsp_flit_valid,
    output wire m_rsp_flit_lane,
    output wire m_rsp_flit_head,
    output wire m_rsp_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_rsp_flit_data,
    input wire m_rsp_credit_valid,
    input wire m_rsp_credit_lane
);

  localparam [`MAR_CREDIT_W-1:0] FULL_CREDITS = `MAR_VC_DEPTH;

  // Injection state
  reg [`MAR_CREDIT_W-1:0] credit_reg[0:`MAR_NUM_VC-1];
  reg [`MAR_CREDIT_W-1:0] credit_next[0:`MAR_NUM_VC-1];
  reg prefer_response_reg;
  reg prefer_response_next;
  reg request_turn_reg;
  reg flit_valid_reg;
  reg [`MAR_VC_W-1:0] flit_vc_reg;
  reg flit_head_reg;
  reg flit_tail_reg;
  reg [`MAR_FLIT_W-1:0] flit_data_reg;

  // Credit return state
  reg [`MAR_CREDIT_W-1:0] pending_reg[0:`MAR_NUM_VC-1];
  reg [`MAR_CREDIT_W-1:0] pending_next[0:`MAR_NUM_VC-1];
  reg [`MAR_CREDIT_W-1:0] pending_total[0:`MAR_NUM_VC-1];
  reg credit_valid_reg;
  reg [`MAR_VC_W-1:0] credit_vc_reg;

  wire [`MAR_LANES-1:0] lane_eligible;
  wire request_lane;
  wire [`MAR_VC_W-1:0] request_vc;
  wire [`MAR_VC_W-1:0] response_vc;
  wire request_eligible;
  wire response_eligible;
  wire request_grant;
  wire response_grant;
  wire [`MAR_VC_W-1:0] return_req_vc;
  wire [`MAR_VC_W-1:0] return_rsp_vc;
  reg [`MAR_NUM_VC-1:0] return_request;
  wire [`MAR_NUM_VC-1:0] return_grant;
  wire [`MAR_VC_W-1:0] return_vc;

  // Choose a request lane with a flit and a credit, in turn when both have one
  assign lane_eligible[0] = s_req_flit_valid[0] && (credit_reg[{`MAR_CLASS_REQ, 1'b0}] != {`MAR_CREDIT_W{1'b0}});
  assign lane_eligible[1] = s_req_flit_valid[1] && (credit_reg[{`MAR_CLASS_REQ, 1'b1}] != {`MAR_CREDIT_W{1'b0}});
  assign request_lane = lane_eligible[1] && (!lane_eligible[0] || request_turn_reg);

  // Choose a flit for the injection link
  assign request_vc = {`MAR_CLASS_REQ, request_lane};
  assign response_vc = {`MAR_CLASS_RSP, s_rsp_flit_lane};
  assign request_eligible = |lane_eligible;
  assign response_eligible = s_rsp_flit_valid && (credit_reg[response_vc] != {`MAR_CREDIT_W{1'b0}});
  assign request_grant = request_eligible && (!response_eligible || !prefer_response_reg);
  assign response_grant = response_eligible && !request_grant;
  assign s_req_flit_ready[0] = request_grant && !request_lane;
  assign s_req_flit_ready[1] = request_grant && request_lane;
  assign s_rsp_flit_ready = response_grant;

  // Show the request lanes' credits
  assign s_req_flit_credit = {
    credit_reg[{`MAR_CLASS_REQ, 1'b1}], credit_reg[{`MAR_CLASS_REQ, 1'b0}]
  };

  // Show the response lanes that hold a credit
  assign s_rsp_flit_credit[0] = credit_reg[{`MAR_CLASS_RSP, 1'b0}] != {`MAR_CREDIT_W{1'b0}};
  assign s_rsp_flit_credit[1] = credit_reg[{`MAR_CLASS_RSP, 1'b1}] != {`MAR_CREDIT_W{1'b0}};

  // Count credits per router VC
  always @(*) begin : credit_count
    integer vc;

    for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
      credit_next[vc] = credit_reg[vc];
      if ((request_grant && request_vc == vc[`MAR_VC_W-1:0]) || (response_grant && response_vc == vc[`MAR_VC_W-1:0])) begin
        credit_next[vc] = credit_next[vc] - 1'b1;
      end
      if (m_credit_valid && m_credit_vc == vc[`MAR_VC_W-1:0]) begin
        credit_next[vc] = credit_next[vc] + 1'b1;
      end
    end
  end

  // Alternate between the classes when both can go
  always @(*) begin
    prefer_response_next = prefer_response_reg;
    if (request_eligible && response_eligible) begin
      prefer_response_next = !prefer_response_reg;
    end
  end

  always @(posedge clk) begin : injection_regs
    integer vc;

    if (!rst_n) begin
      for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= FULL_CREDITS;
      end
      prefer_response_reg <= 1'b0;
      request_turn_reg <= 1'b0;
      flit_valid_reg <= 1'b0;
      flit_vc_reg <= {`MAR_VC_W{1'b0}};
      flit_head_reg <= 1'b0;
      flit_tail_reg <= 1'b0;
    end else begin
      for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= credit_next[vc];
      end
      prefer_response_reg <= prefer_response_next;
      if (request_grant && (&lane_eligible)) begin
        request_turn_reg <= !request_lane;
      end
      flit_valid_reg <= request_grant || response_grant;
      flit_vc_reg <= response_grant ? response_vc : request_vc;
      flit_head_reg <= response_grant ? s_rsp_flit_head : s_req_flit_head[request_lane];
      flit_tail_reg <= response_grant ? s_rsp_flit_tail : s_req_flit_tail[request_lane];
    end
  end

  // Register the flit payload
  always @(posedge clk) begin
    if (request_grant || response_grant) begin
      flit_data_reg <= response_grant ? s_rsp_flit_data : s_req_flit_data[request_lane*`MAR_FLIT_W+:`MAR_FLIT_W];
    end
  end

  assign m_flit_valid = flit_valid_reg;
  assign m_flit_vc = flit_vc_reg;
  assign m_flit_head = flit_head_reg;
  assign m_flit_tail = flit_tail_reg;
  assign m_flit_data = flit_data_reg;

  // Split ejected flits by class
  assign m_req_flit_valid = s_flit_valid && (s_flit_vc[`MAR_VC_CLASS] == `MAR_CLASS_REQ);
  assign m_req_flit_lane = s_flit_vc[`MAR_VC_LANE];
  assign m_req_flit_head = s_flit_head;
  assign m_req_flit_tail = s_flit_tail;
  assign m_req_flit_data = s_flit_data;
  assign m_rsp_flit_valid = s_flit_valid && (s_flit_vc[`MAR_VC_CLASS] == `MAR_CLASS_RSP);
  assign m_rsp_flit_lane = s_flit_vc[`MAR_VC_LANE];
  assign m_rsp_flit_head = s_flit_head;
  assign m_rsp_flit_tail = s_flit_tail;
  assign m_rsp_flit_data = s_flit_data;

  // Gather returned credits per VC
  assign return_req_vc = {`MAR_CLASS_REQ, m_req_credit_lane};
  assign return_rsp_vc = {`MAR_CLASS_RSP, m_rsp_credit_lane};

  always @(*) begin : return_gather
    integer vc;

    for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
      pending_total[vc] = pending_reg[vc];
      if ((m_req_credit_valid && return_req_vc == vc[`MAR_VC_W-1:0]) || (m_rsp_credit_valid && return_rsp_vc == vc[`MAR_VC_W-1:0])) begin
        pending_total[vc] = pending_total[vc] + 1'b1;
      end
      return_request[vc] = pending_total[vc] != {`MAR_CREDIT_W{1'b0}};
    end
  end

  // Send one credit per cycle
  mar_rr_arb #(
      .N(`MAR_NUM_VC),
      .INDEX_W(`MAR_VC_W)
  ) u_return_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(return_request),
      .advance(1'b1),
      .grant(return_grant),
      .grant_index(return_vc)
  );

  always @(*) begin : return_pending
    integer vc;

    for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
      pending_next[vc] = pending_total[vc];
      if (return_grant[vc]) begin
        pending_next[vc] = pending_next[vc] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin : return_regs
    integer vc;

    if (!rst_n) begin
      for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
        pending_reg[vc] <= {`MAR_CREDIT_W{1'b0}};
      end
      credit_valid_reg <= 1'b0;
      credit_vc_reg <= {`MAR_VC_W{1'b0}};
    end else begin
      for (vc = 0; vc < `MAR_NUM_VC; vc = vc + 1) begin
        pending_reg[vc] <= pending_next[vc];
      end
      credit_valid_reg <= |return_request;
      credit_vc_reg <= return_vc;
    end
  end

  assign s_credit_valid = credit_valid_reg;
  assign s_credit_vc = credit_vc_reg;

endmodule

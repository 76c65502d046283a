// Local link checker

`include "mar_defs.vh"

module mar_ni_port_checker (
    input logic clk,
    input logic rst_n,
    input logic m_flit_valid,
    input logic [`MAR_VC_W-1:0] m_flit_vc,
    input logic m_flit_head,
    input logic m_flit_tail,
    input logic [`MAR_FLIT_W-1:0] m_flit_data,
    input logic m_credit_valid,
    input logic [`MAR_VC_W-1:0] m_credit_vc,
    input logic s_flit_valid,
    input logic [`MAR_VC_W-1:0] s_flit_vc,
    input logic s_credit_valid,
    input logic [`MAR_VC_W-1:0] s_credit_vc,
    input logic [`MAR_LANES-1:0] s_req_flit_valid,
    input logic [`MAR_LANES-1:0] s_req_flit_head,
    input logic [`MAR_LANES-1:0] s_req_flit_tail,
    input logic [`MAR_LANES*`MAR_FLIT_W-1:0] s_req_flit_data,
    input logic [`MAR_LANES-1:0] s_req_flit_ready,
    input logic [`MAR_LANES*`MAR_CREDIT_W-1:0] s_req_flit_credit,
    input logic s_rsp_flit_valid,
    input logic s_rsp_flit_lane,
    input logic s_rsp_flit_head,
    input logic s_rsp_flit_tail,
    input logic [`MAR_FLIT_W-1:0] s_rsp_flit_data,
    input logic s_rsp_flit_ready,
    input logic [1:0] s_rsp_flit_credit,
    input logic m_req_flit_valid,
    input logic m_req_flit_lane,
    input logic m_req_credit_valid,
    input logic m_req_credit_lane,
    input logic m_rsp_flit_valid,
    input logic m_rsp_flit_lane,
    input logic m_rsp_credit_valid,
    input logic m_rsp_credit_lane,
    input logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] design_credit
);

  // Start checking after the first reset, because the reset synchronizer
  // leaves random state on the first clock edge of a simulation
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // Model the credits independently of the design
  int credit[`MAR_NUM_VC];
  int owed[`MAR_NUM_VC];
  logic [`MAR_NUM_VC-1:0] in_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vc = 0; vc < `MAR_NUM_VC; vc++) begin
        credit[vc] <= `MAR_VC_DEPTH;
        owed[vc]   <= 0;
      end
      in_packet <= '0;
    end else begin
      for (int vc = 0; vc < `MAR_NUM_VC; vc++) begin
        credit[vc] <= credit[vc] - int'(m_flit_valid && m_flit_vc == vc[`MAR_VC_W-1:0]) +
            int'(m_credit_valid && m_credit_vc == vc[`MAR_VC_W-1:0]);
        owed[vc] <= owed[vc] - int'(s_credit_valid && s_credit_vc == vc[`MAR_VC_W-1:0]) +
            int'(m_req_credit_valid && vc[`MAR_VC_W-1:0] == {`MAR_CLASS_REQ, m_req_credit_lane}) +
            int'(m_rsp_credit_valid && vc[`MAR_VC_W-1:0] == {`MAR_CLASS_RSP, m_rsp_credit_lane});
      end
      if (m_flit_valid) begin
        in_packet[m_flit_vc] <= !m_flit_tail;
      end
    end
  end

  // Check credit bounds. On every VC of the injection link the flits sent less the credits
  // returned stay between 0 and the depth of the router's input VC.
  generate
    for (genvar vc = 0; vc < `MAR_NUM_VC; vc++) begin : g_vc
      a_credit_range :
      assert property (@(posedge clk) disable iff (!checking)
          `MAR_VC_DEPTH - credit[vc] >= 0 && `MAR_VC_DEPTH - credit[vc] <= `MAR_VC_DEPTH)
      else $error("flits in flight on injection VC %0d out of range: %0d", vc, `MAR_VC_DEPTH - credit[vc]);

      a_credit_counter :
      assert property (@(posedge clk) disable iff (!checking)
          int'(design_credit[vc*`MAR_CREDIT_W+:`MAR_CREDIT_W]) == credit[vc] -
          int'(m_flit_valid && m_flit_vc == vc[`MAR_VC_W-1:0]))
      else $error("credit counter of VC %0d holds %0d, expected %0d", vc,
                  design_credit[vc*`MAR_CREDIT_W+:`MAR_CREDIT_W], credit[vc]);

      a_no_send_without_credit :
      assert property (@(posedge clk) disable iff (!checking)
          m_flit_valid && m_flit_vc == vc |-> credit[vc] > 0)
      else $error("flit sent on VC %0d without a credit", vc);

      a_owed_range :
      assert property (@(posedge clk) disable iff (!checking) owed[vc] >= 0 && owed[vc] <= `MAR_VC_DEPTH)
      else $error("ejection credits of VC %0d out of range: %0d", vc, owed[vc]);
    end
  endgenerate

  // Check the response lanes shown to the target side. The flit on the link
  // was granted a cycle ago, so its credit is already spent.
  a_response_credit_shown :
  assert property (@(posedge clk) disable iff (!checking)
      s_rsp_flit_credit[0] == (credit[{`MAR_CLASS_RSP, 1'b0}] -
      int'(m_flit_valid && m_flit_vc == {`MAR_CLASS_RSP, 1'b0}) > 0) &&
      s_rsp_flit_credit[1] == (credit[{`MAR_CLASS_RSP, 1'b1}] -
      int'(m_flit_valid && m_flit_vc == {`MAR_CLASS_RSP, 1'b1}) > 0))
  else $error("response lane credits shown as %b", s_rsp_flit_credit);

  // Check the request lane credits shown to the request side, which count the flit on the link
  a_request_credit_shown :
  assert property (@(posedge clk) disable iff (!checking)
      int'(s_req_flit_credit[0+:`MAR_CREDIT_W]) == credit[{`MAR_CLASS_REQ, 1'b0}] -
      int'(m_flit_valid && m_flit_vc == {`MAR_CLASS_REQ, 1'b0}) &&
      int'(s_req_flit_credit[`MAR_CREDIT_W+:`MAR_CREDIT_W]) == credit[{`MAR_CLASS_REQ, 1'b1}] -
      int'(m_flit_valid && m_flit_vc == {`MAR_CLASS_REQ, 1'b1}))
  else
    $error(
        "request lane credits shown as %0d and %0d",
        s_req_flit_credit[0+:`MAR_CREDIT_W],
        s_req_flit_credit[`MAR_CREDIT_W+:`MAR_CREDIT_W]
    );

  // Check wormhole order on the injection link
  a_packet_order :
  assert property (@(posedge clk) disable iff (!checking)
      m_flit_valid |-> (m_flit_head == !in_packet[m_flit_vc]))
  else $error("head flag out of order on VC %0d", m_flit_vc);

  // Check the zero-load path
  for (genvar lane = 0; lane < `MAR_LANES; lane++) begin : g_lane
    a_request_next_cycle :
    assert property (@(posedge clk) disable iff (!checking)
        s_req_flit_valid[lane] && s_req_flit_ready[lane] |=> m_flit_valid &&
        m_flit_vc == {`MAR_CLASS_REQ, lane[0]} && m_flit_head == $past(
        s_req_flit_head[lane]
    ) && m_flit_tail == $past(
        s_req_flit_tail[lane]
    ) && m_flit_data == $past(
        s_req_flit_data[lane*`MAR_FLIT_W+:`MAR_FLIT_W]
    ))
    else $error("accepted request flit of lane %0d not on the link the next cycle", lane);

    // A lane with a flit and a credit is never passed over for nothing
    a_request_lane_served :
    assert property (@(posedge clk) disable iff (!checking)
        s_req_flit_valid[lane] && (credit[{`MAR_CLASS_REQ, lane[0]}] -
        int'(m_flit_valid && m_flit_vc == {`MAR_CLASS_REQ, lane[0]}) > 0) |->
        s_req_flit_ready != '0 || s_rsp_flit_ready)
    else $error("request lane %0d had a flit and a credit but the link took nothing", lane);
  end

  // Two request lanes that both can go take turns
  logic [`MAR_LANES-1:0] request_able;
  logic request_both_reg;
  logic request_last_reg;

  for (genvar lane = 0; lane < `MAR_LANES; lane++) begin : g_able
    assign request_able[lane] = s_req_flit_valid[lane] && (credit[{`MAR_CLASS_REQ, lane[0]}] -
        int'(m_flit_valid && m_flit_vc == {`MAR_CLASS_REQ, lane[0]}) > 0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_both_reg <= 1'b0;
      request_last_reg <= 1'b0;
    end else if ((s_req_flit_ready != '0) && (request_able == '1)) begin
      request_both_reg <= 1'b1;
      request_last_reg <= s_req_flit_ready[1];
    end
  end

  a_request_lanes_turn :
  assert property (@(posedge clk) disable iff (!checking)
      request_both_reg && (s_req_flit_ready != '0) && (request_able == '1) |->
      s_req_flit_ready[1] != request_last_reg)
  else $error("request lane %0d sent twice in a row while both lanes could send", request_last_reg);

  a_response_next_cycle :
  assert property (@(posedge clk) disable iff (!checking)
      s_rsp_flit_valid && s_rsp_flit_ready |=> m_flit_valid &&
      m_flit_vc == {`MAR_CLASS_RSP, $past(
      s_rsp_flit_lane
  )} && m_flit_head == $past(
      s_rsp_flit_head
  ) && m_flit_tail == $past(
      s_rsp_flit_tail
  ) && m_flit_data == $past(
      s_rsp_flit_data
  ))
  else $error("accepted response flit not on the link the next cycle");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {s_req_flit_ready, s_rsp_flit_ready}
  ))
  else $error("two flit sources granted in one cycle");

  a_link_from_grant :
  assert property (@(posedge clk) disable iff (!checking) m_flit_valid |-> $past(
      (s_req_flit_valid & s_req_flit_ready) != '0 || s_rsp_flit_valid && s_rsp_flit_ready
  ))
  else $error("flit on the link without an accepted source flit");

  // Check the ejection demux
  a_eject_split :
  assert property (@(posedge clk) disable iff (!checking)
      m_req_flit_valid == (s_flit_valid && s_flit_vc[`MAR_VC_CLASS] == `MAR_CLASS_REQ) &&
      m_rsp_flit_valid == (s_flit_valid && s_flit_vc[`MAR_VC_CLASS] == `MAR_CLASS_RSP))
  else $error("ejected flit sent to the wrong unit");

  a_eject_lane :
  assert property (@(posedge clk) disable iff (!checking)
      s_flit_valid |-> m_req_flit_lane == s_flit_vc[`MAR_VC_LANE] &&
      m_rsp_flit_lane == s_flit_vc[`MAR_VC_LANE])
  else $error("ejected flit lost its lane");

  // Check that a waiting credit leaves
  a_credit_leaves :
  assert property (@(posedge clk) disable iff (!checking)
      (owed[0] + owed[1] + owed[2] + owed[3]) > 0 |-> s_credit_valid)
  else $error("credit waiting but none returned");

endmodule

bind mar_ni_port mar_ni_port_checker u_checker (
    .design_credit({credit_reg[3], credit_reg[2], credit_reg[1], credit_reg[0]}),
    .*
);

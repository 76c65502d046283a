// Router link and credit checker

`include "mar_defs.vh"

module mar_router_checker (
    input logic clk,
    input logic rst_n,

    input logic [            `MAR_PORTS-1:0] s_flit_valid,
    input logic [  `MAR_PORTS*`MAR_VC_W-1:0] s_flit_vc,
    input logic [            `MAR_PORTS-1:0] s_flit_head,
    input logic [            `MAR_PORTS-1:0] s_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data,
    input logic [            `MAR_PORTS-1:0] s_credit_valid,
    input logic [  `MAR_PORTS*`MAR_VC_W-1:0] s_credit_vc,
    input logic                              local_flit_valid,
    input logic [              `MAR_VC_W-1:0] local_flit_vc,
    input logic                              local_flit_head,
    input logic                              local_flit_tail,
    input logic [            `MAR_FLIT_W-1:0] local_flit_data,
    input logic [             `MAR_DIRS-1:0] link_flit_valid,
    input logic [   `MAR_DIRS*`MAR_VC_W-1:0] link_flit_vc,
    input logic [             `MAR_DIRS-1:0] link_flit_head,
    input logic [             `MAR_DIRS-1:0] link_flit_tail,
    input logic [ `MAR_DIRS*`MAR_FLIT_W-1:0] link_flit_data,
    input logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] m_credit_return,

    input logic [                       `MAR_CREDIT_W-1:0] credit_reg   [`MAR_PORTS*`MAR_NUM_VC],
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] sent_vc,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] sa_grant,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] cand_lane,
    input logic [   `MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] vc_count,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input logic [   `MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] vc_out_port,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] sa_lane,
    input logic [   `MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    input logic [                          `MAR_PORTS-1:0] xbar_valid,
    input logic [                `MAR_PORTS*`MAR_VC_W-1:0] xbar_vc,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vca_busy,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vca_allocated,

    input logic [`MAR_DIRS*2*$clog2(`MAR_PORTS*`MAR_LANES*`MAR_VC_DEPTH+1)-1:0] route_held
);

  localparam int VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam int DEPTH = `MAR_VC_DEPTH;
  localparam int HELD_W = $clog2(`MAR_PORTS * `MAR_LANES * `MAR_VC_DEPTH + 1);

  // Rebuild the output stage of every port. A mesh sender takes its flit a cycle before
  // the flit is on the link, so the checker holds that flit for the cycle it leaves.
  logic [             `MAR_DIRS-1:0] stage_valid;
  logic [   `MAR_DIRS*`MAR_VC_W-1:0] stage_vc;
  logic [             `MAR_DIRS-1:0] stage_head;
  logic [             `MAR_DIRS-1:0] stage_tail;
  logic [ `MAR_DIRS*`MAR_FLIT_W-1:0] stage_data;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= link_flit_valid;
    stage_vc   <= link_flit_vc;
    stage_head <= link_flit_head;
    stage_tail <= link_flit_tail;
    stage_data <= link_flit_data;
  end

  // The local port is port 0
  wire [            `MAR_PORTS-1:0] m_flit_valid = {stage_valid, local_flit_valid};
  wire [  `MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc = {stage_vc, local_flit_vc};
  wire [            `MAR_PORTS-1:0] m_flit_head = {stage_head, local_flit_head};
  wire [            `MAR_PORTS-1:0] m_flit_tail = {stage_tail, local_flit_tail};
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data = {stage_data, local_flit_data};

  // Shadow counts kept from the ports alone
  int   link_credit[VCS];
  int   input_held [VCS];
  logic packet_open[VCS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < VCS; j++) begin
        link_credit[j] <= DEPTH;
        input_held[j]  <= 0;
        packet_open[j] <= 1'b0;
      end
    end else begin
      for (int j = 0; j < VCS; j++) begin
        automatic int port = j / `MAR_NUM_VC;
        automatic int vc = j % `MAR_NUM_VC;
        automatic bit out_flit = m_flit_valid[port] && (m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W] == vc);
        automatic int out_credit = int'(m_credit_return[j*`MAR_CREDIT_W+:`MAR_CREDIT_W]);
        automatic bit in_flit = s_flit_valid[port] && (s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W] == vc);
        automatic
        bit
        in_credit = s_credit_valid[port] && (s_credit_vc[port*`MAR_VC_W+:`MAR_VC_W] == vc);

        link_credit[j] <= link_credit[j] - int'(out_flit) + out_credit;
        input_held[j]  <= input_held[j] + int'(in_flit) - int'(in_credit);
        if (out_flit && m_flit_tail[port]) begin
          packet_open[j] <= 1'b0;
        end else if (out_flit && m_flit_head[port]) begin
          packet_open[j] <= 1'b1;
        end
      end
    end
  end

  // Keep the arriving flits of every input VC and expect each one two cycles after its grant.
  // Heads are compared without the lookahead set and injection time, which the router rewrites.
  localparam int SHADOW = DEPTH;

  function automatic logic [`MAR_FLIT_W-1:0] head_mask();
    logic [`MAR_FLIT_W-1:0] mask = '1;
    mask[`MAR_RT_SET]  = '0;
    mask[`MAR_RT_TIME] = '0;
    return mask;
  endfunction

  localparam logic [`MAR_FLIT_W-1:0] HEAD_MASK = head_mask();

  logic [`MAR_FLIT_W-1:0] shadow_data[VCS][SHADOW];
  logic [SHADOW-1:0] shadow_head[VCS];
  logic [SHADOW-1:0] shadow_tail[VCS];
  int shadow_read[VCS];
  int shadow_write[VCS];
  logic [`MAR_PORTS-1:0] expect_valid[2];
  logic [`MAR_FLIT_W-1:0] expect_data[2][`MAR_PORTS];
  logic [`MAR_PORTS-1:0] expect_head[2];
  logic [`MAR_PORTS-1:0] expect_tail[2];
  logic [`MAR_VC_W-1:0] expect_vc[2][`MAR_PORTS];
  logic [`MAR_PORTS-1:0] order_error;

  // Compare every output with the flit its grant took
  always_comb begin
    for (int o = 0; o < `MAR_PORTS; o++) begin
      automatic logic [`MAR_FLIT_W-1:0] mask = expect_head[1][o] ? HEAD_MASK : '1;
      order_error[o] = m_flit_valid[o] != expect_valid[1][o];
      if (m_flit_valid[o] && expect_valid[1][o]) begin
        order_error[o] = ((m_flit_data[o*`MAR_FLIT_W+:`MAR_FLIT_W] & mask) != (expect_data[1][o] & mask))
            || (m_flit_head[o] != expect_head[1][o]) || (m_flit_tail[o] != expect_tail[1][o])
            || (m_flit_vc[o*`MAR_VC_W+:`MAR_VC_W] != expect_vc[1][o]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < VCS; j++) begin
        shadow_read[j]  <= 0;
        shadow_write[j] <= 0;
      end
      expect_valid[0] <= '0;
      expect_valid[1] <= '0;
    end else begin
      expect_valid[1] <= expect_valid[0];
      expect_data[1]  <= expect_data[0];
      expect_head[1]  <= expect_head[0];
      expect_tail[1]  <= expect_tail[0];
      expect_vc[1]    <= expect_vc[0];
      expect_valid[0] <= '0;

      // Store each arriving flit
      for (int port = 0; port < `MAR_PORTS; port++) begin
        if (s_flit_valid[port]) begin
          automatic int j = port * `MAR_NUM_VC + int'(s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]);
          automatic int slot = shadow_write[j] % SHADOW;
          shadow_data[j][slot] <= s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W];
          shadow_head[j][slot] <= s_flit_head[port];
          shadow_tail[j][slot] <= s_flit_tail[port];
          shadow_write[j] <= shadow_write[j] + 1;
        end
      end

      // Take the oldest flit of each granted input VC to the output it won
      for (int j = 0; j < VCS; j++) begin
        if (sa_grant[j]) begin
          automatic int slot = shadow_read[j] % SHADOW;
          for (int o = 0; o < `MAR_PORTS; o++) begin
            if (sa_port[j*`MAR_PORTS+o]) begin
              expect_valid[0][o] <= 1'b1;
              expect_data[0][o] <= shadow_data[j][slot];
              expect_head[0][o] <= shadow_head[j][slot];
              expect_tail[0][o] <= shadow_tail[j][slot];
              expect_vc[0][o] <= {`MAR_VC_W'((j % `MAR_NUM_VC) >> 1), sa_lane[j]};
            end
          end
          shadow_read[j] <= shadow_read[j] + 1;
        end
      end
    end
  end

  // Recount the flits each output holds, from the shadow buffers: every flit of an
  // allocated packet up to its tail, and none of a packet queued behind that tail
  int held_recount[`MAR_PORTS][2];

  function automatic int shadow_front(int j);
    for (int position = shadow_read[j]; position < shadow_write[j]; position++) begin
      if (shadow_tail[j][position%SHADOW]) return position - shadow_read[j] + 1;
    end
    return shadow_write[j] - shadow_read[j];
  endfunction

  always_comb begin
    for (int o = 0; o < `MAR_PORTS; o++) begin
      held_recount[o][0] = 0;
      held_recount[o][1] = 0;
    end
    for (int j = 0; j < VCS; j++) begin
      for (int o = 0; o < `MAR_PORTS; o++) begin
        if (vc_active[j] && vc_out_port[j*`MAR_PORTS+o]) begin
          held_recount[o][(j>>1)&1] += shadow_front(j);
        end
      end
    end
  end

  genvar g;
  generate
    // Check the held count of every mesh output and class
    for (g = 1; g < `MAR_PORTS; g = g + 1) begin : g_held
      for (genvar c = 0; c < 2; c = c + 1) begin : g_class
        a_held_recount :
        assert property (@(posedge clk) disable iff (!rst_n)
          int'(route_held[((g-1)*2+c)*HELD_W+:HELD_W]) == held_recount[g][c]);
      end
    end

    for (g = 0; g < VCS; g = g + 1) begin : g_vc
      localparam int PORT = g / `MAR_NUM_VC;
      localparam int VC = g % `MAR_NUM_VC;

      wire out_flit = m_flit_valid[PORT] && (m_flit_vc[PORT*`MAR_VC_W+:`MAR_VC_W] == VC);
      wire [`MAR_CREDIT_W-1:0] out_credit = m_credit_return[g*`MAR_CREDIT_W+:`MAR_CREDIT_W];
      wire in_flit = s_flit_valid[PORT] && (s_flit_vc[PORT*`MAR_VC_W+:`MAR_VC_W] == VC);
      wire in_credit = s_credit_valid[PORT] && (s_credit_vc[PORT*`MAR_VC_W+:`MAR_VC_W] == VC);
      wire xbar_flit = xbar_valid[PORT] && (xbar_vc[PORT*`MAR_VC_W+:`MAR_VC_W] == VC);
      wire [VCS-1:0] holder;
      wire [`MAR_PORTS-1:0] granted_out;

      // Find input VCs that hold this output VC
      for (genvar v = 0; v < VCS; v = v + 1) begin : g_holder
        assign holder[v] = vc_active[v] && vc_out_port[v*`MAR_PORTS+PORT]
            && (((v >> 1) & 1) == ((g >> 1) & 1)) && (sa_lane[v] == (g & 1));
      end

      // Find the output VC a switch grant sends on
      for (genvar o = 0; o < `MAR_PORTS; o = o + 1) begin : g_granted_out
        assign granted_out[o] = sa_port[g*`MAR_PORTS+o]
            && sent_vc[o*`MAR_NUM_VC+(VC&2)+int'(sa_lane[g])];
      end

      // Check credit counters
      a_credit_range :
      assert property (@(posedge clk) disable iff (!rst_n) credit_reg[g] <= DEPTH);
      a_send_with_credit :
      assert property (@(posedge clk) disable iff (!rst_n) sent_vc[g] |-> credit_reg[g] != 0);
      a_credit_return_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(credit_reg[g]) + int'(out_credit) - int'(sent_vc[g]) <= DEPTH);
      a_link_credit :
      assert property (@(posedge clk) disable iff (!rst_n) out_flit |-> link_credit[g] > 0);

      // Check credits against the link and the input buffer
      a_credit_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(credit_reg[g]) + int'(xbar_flit) + int'(out_flit) == link_credit[g]);
      // A mesh input frees its slot in the grant cycle, the local port a cycle later
      a_input_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
        input_held[g] == int'(vc_count[g*`MAR_CREDIT_W+:`MAR_CREDIT_W]) + ((PORT == `MAR_PORT_LOCAL) ? int'(in_credit) : 0));

      // Check one holder per output VC
      a_one_holder :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holder));
      a_send_on_held_vc :
      assert property (@(posedge clk) disable iff (!rst_n) sent_vc[g] |-> vca_busy[g] || vca_allocated[g]);

      // Check each grant leaves two cycles later on its own output VC
      a_grant_sends_vc :
      assert property (@(posedge clk) disable iff (!rst_n) sa_grant[g] |-> granted_out != '0);
      a_sent_leaves :
      assert property (@(posedge clk) disable iff (!rst_n) sent_vc[g] |-> ##2 out_flit);
      a_flit_was_sent :
      assert property (@(posedge clk) disable iff (!rst_n) out_flit |-> $past(sent_vc[g], 2));

      // Check input buffers and returned credits
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) in_flit |-> vc_count[g*`MAR_CREDIT_W+:`MAR_CREDIT_W] != DEPTH);
      a_credit_for_flit :
      assert property (@(posedge clk) disable iff (!rst_n) in_credit |-> input_held[g] > 0);
      a_held_range :
      assert property (@(posedge clk) disable iff (!rst_n) input_held[g] <= DEPTH);

      // Check wormhole order on every output VC
      a_head_on_free_vc :
      assert property (@(posedge clk) disable iff (!rst_n) out_flit && m_flit_head[PORT] |-> !packet_open[g]);
      a_body_on_open_vc :
      assert property (@(posedge clk) disable iff (!rst_n) out_flit && !m_flit_head[PORT] |-> packet_open[g]);

      // Check the holder of every busy output VC and the port of every active input VC
      a_busy_held :
      assert property (@(posedge clk) disable iff (!rst_n) vca_busy[g] == (holder != '0));
      a_active_one_port :
      assert property (@(posedge clk) disable iff (!rst_n) vc_active[g] |-> $onehot(
          vc_out_port[g*`MAR_PORTS+:`MAR_PORTS]
      ) && (PORT == `MAR_PORT_LOCAL || !vc_out_port[g*`MAR_PORTS+PORT]));

      // Check route and lane of every waiting head
      a_route_one_port :
      assert property (@(posedge clk) disable iff (!rst_n) vc_routing[g] |-> $onehot(
          route_port[g*`MAR_PORTS+:`MAR_PORTS]
      ));
      if (PORT != `MAR_PORT_LOCAL) begin : g_no_u_turn
        a_no_u_turn :
        assert property (@(posedge clk) disable iff (!rst_n) vc_routing[g] |-> !route_port[g*`MAR_PORTS+PORT]);
      end
      a_strict_lane :
      assert property (@(posedge clk) disable iff (!rst_n) vca_grant[g] && front_strict[g] |-> cand_lane[g] == VC[`MAR_VC_LANE]);
    end

    // Check that the flits of each input VC leave in arrival order
    a_flit_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) order_error == '0);

    // Check one flit sent per switch grant
    a_grant_sends :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        sa_grant
    ) == $countones(
        sent_vc
    ));

    // Check one grant per input and one flit per output
    for (g = 0; g < `MAR_PORTS; g = g + 1) begin : g_port
      wire [`MAR_FLIT_W-1:0] in_data = s_flit_data[g*`MAR_FLIT_W+:`MAR_FLIT_W];
      wire [`MAR_FLIT_W-1:0] out_data = m_flit_data[g*`MAR_FLIT_W+:`MAR_FLIT_W];

      // Check strict packets on the lane of their header at both ends
      a_strict_lane_in :
      assert property (@(posedge clk) disable iff (!rst_n)
        s_flit_valid[g] && s_flit_head[g] && in_data[`MAR_RT_STRICT] && in_data[`MAR_RT_HEADER]
          |-> s_flit_vc[g*`MAR_VC_W+`MAR_VC_LANE] == in_data[`MAR_H_LANE]);
      a_strict_lane_out :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_flit_valid[g] && m_flit_head[g] && out_data[`MAR_RT_STRICT] && out_data[`MAR_RT_HEADER]
          |-> m_flit_vc[g*`MAR_VC_W+`MAR_VC_LANE] == out_data[`MAR_H_LANE]);

      a_input_grant_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          sa_grant[g*`MAR_NUM_VC+:`MAR_NUM_VC]
      ));
      a_output_send_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          sent_vc[g*`MAR_NUM_VC+:`MAR_NUM_VC]
      ));
    end
  endgenerate

endmodule

bind mar_router mar_router_checker u_router_checker (
    .*,
    .s_flit_valid(in_flit_valid),
    .s_flit_vc(in_flit_vc),
    .s_flit_head(in_flit_head),
    .s_flit_tail(in_flit_tail),
    .s_flit_data(in_flit_data),
    .s_credit_valid(in_credit_valid),
    .s_credit_vc(in_credit_vc),
    .local_flit_valid(m_flit_valid),
    .local_flit_vc(m_flit_vc),
    .local_flit_head(m_flit_head),
    .local_flit_tail(m_flit_tail),
    .local_flit_data(m_flit_data),
    .m_credit_return(out_credit_return),
    .xbar_valid(u_swa.xbar_valid_reg),
    .xbar_vc(u_swa.xbar_vc_reg),
    .vca_busy(u_vca.busy_reg),
    .vca_allocated(u_vca.allocated),
    .route_held({
      u_route.g_out[4].g_class[1].held,
      u_route.g_out[4].g_class[0].held,
      u_route.g_out[3].g_class[1].held,
      u_route.g_out[3].g_class[0].held,
      u_route.g_out[2].g_class[1].held,
      u_route.g_out[2].g_class[0].held,
      u_route.g_out[1].g_class[1].held,
      u_route.g_out[1].g_class[0].held
    })
);

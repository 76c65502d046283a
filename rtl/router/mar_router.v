// Mesh router

`include "mar_defs.vh"

module mar_router (
    input wire                     clk,
    input wire                     rst_n,
    input wire [ `MAR_COORD_W-1:0] node_x,
    input wire [ `MAR_COORD_W-1:0] node_y,
    input wire [    `MAR_DIRS-1:0] mesh_edge,
    input wire [`MAR_THRESH_W-1:0] cfg_threshold,

    input  wire                   s_flit_valid,
    input  wire [  `MAR_VC_W-1:0] s_flit_vc,
    input  wire                   s_flit_head,
    input  wire                   s_flit_tail,
    input  wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire                   s_credit_valid,
    output wire [  `MAR_VC_W-1:0] s_credit_vc,

    output wire                   m_flit_valid,
    output wire [  `MAR_VC_W-1:0] m_flit_vc,
    output wire                   m_flit_head,
    output wire                   m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input  wire                   m_credit_valid,
    input  wire [  `MAR_VC_W-1:0] m_credit_vc,

    input  wire [`MAR_DIRS*`MAR_FWD_W-1:0] s_link_word,
    output wire [`MAR_DIRS*`MAR_REV_W-1:0] s_link_reverse,
    output wire [`MAR_DIRS*`MAR_FWD_W-1:0] m_link_word,
    input  wire [`MAR_DIRS*`MAR_REV_W-1:0] m_link_reverse,

    input wire [`MAR_LINK_FAIL_W-1:0] cfg_link_fail_threshold,
    input wire [       `MAR_DIRS-1:0] cfg_inject_arm,
    input wire [  `MAR_FWD_BIT_W-1:0] cfg_inject_bit_a,
    input wire [  `MAR_FWD_BIT_W-1:0] cfg_inject_bit_b,
    input wire                        cfg_inject_two,

    output wire [                `MAR_DIRS-1:0] link_word_corrected,
    output wire [                `MAR_DIRS-1:0] link_replay_requested,
    output wire [                `MAR_DIRS-1:0] link_word_uncorrectable,
    output wire [                `MAR_DIRS-1:0] link_failed,
    output wire [                `MAR_DIRS-1:0] link_fail_event,
    output wire [`MAR_DIRS*`MAR_LINK_SEQ_W-1:0] link_expected_seq,
    output wire [                `MAR_DIRS-1:0] link_inject_done,
    output wire [                `MAR_DIRS-1:0] link_reverse_uncorrectable
);

  localparam KEY_W = 5;
  localparam RANK_W = KEY_W + 1;
  localparam VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam [`MAR_CREDIT_W-1:0] FULL_CREDIT = `MAR_VC_DEPTH;

  // Input VC state, indexed port * 4 + vc
  wire [                                 VCS-1:0] vc_routing;
  wire [                                 VCS-1:0] vc_active;
  // The occupancy of every input VC is read by the checkers and the proofs only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                   VCS*`MAR_CREDIT_W-1:0] vc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                   VCS*`MAR_CREDIT_W-1:0] front_count;
  wire [                      VCS*`MAR_PORTS-1:0] vc_out_port;
  wire [                      VCS*`MAR_SET_W-1:0] front_set;
  wire [                     VCS*`MAR_MODE_W-1:0] front_mode;
  wire [                                 VCS-1:0] front_strict;
  wire [                                 VCS-1:0] front_path;
  wire [                               VCS*2-1:0] front_straight;
  wire [                                 VCS-1:0] front_head;
  wire [                                 VCS-1:0] front_tail;

  // Stage 1 requests and grants
  wire [                      VCS*`MAR_PORTS-1:0] route_port;
  wire [                                 VCS-1:0] cand_lane;
  wire [                                 VCS-1:0] spec_ready;
  wire [                                 VCS-1:0] vca_grant;
  wire [                                 VCS-1:0] sa_request;
  wire [                          VCS*RANK_W-1:0] sa_rank;
  wire [                           VCS*KEY_W-1:0] vc_key;
  wire [                      VCS*`MAR_PORTS-1:0] sa_port;
  wire [                                 VCS-1:0] sa_lane;
  wire [                                 VCS-1:0] sa_grant;

  // Links of all five ports, local port first
  wire [                          `MAR_PORTS-1:0] in_flit_valid;
  wire [                `MAR_PORTS*`MAR_VC_W-1:0] in_flit_vc;
  wire [                          `MAR_PORTS-1:0] in_flit_head;
  wire [                          `MAR_PORTS-1:0] in_flit_tail;
  wire [              `MAR_PORTS*`MAR_FLIT_W-1:0] in_flit_data;
  wire [                          `MAR_PORTS-1:0] in_credit_valid;
  wire [                `MAR_PORTS*`MAR_VC_W-1:0] in_credit_vc;
  wire [                           `MAR_DIRS-1:0] link_flit_valid;
  wire [                 `MAR_DIRS*`MAR_VC_W-1:0] link_flit_vc;
  wire [                           `MAR_DIRS-1:0] link_flit_head;
  wire [                           `MAR_DIRS-1:0] link_flit_tail;
  wire [               `MAR_DIRS*`MAR_FLIT_W-1:0] link_flit_data;
  wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] out_credit_return;
  wire [                          `MAR_PORTS-1:0] out_ready;
  wire [               `MAR_DIRS*`MAR_CONG_W-1:0] report_next;
  wire [               `MAR_DIRS*`MAR_CONG_W-1:0] link_congestion;
  wire [               `MAR_DIRS*`MAR_CONG_W-1:0] remote_measure;

  // Output VC state, indexed port * 4 + vc
  wire [                                 VCS-1:0] sent_vc;
  wire [                                 VCS-1:0] release_vc;
  wire [                                 VCS-1:0] credit_ok;
  wire [ `MAR_DIRS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] mesh_credit_count;
  reg  [                       `MAR_CREDIT_W-1:0] credit_reg        [0:VCS-1];

  // Mesh time and injection stamp
  reg  [                        `MAR_CYCLE_W-1:0] time_reg;
  reg  [              `MAR_PORTS*`MAR_FLIT_W-1:0] in_data;

  // Stage 2 datapath
  wire [              `MAR_PORTS*`MAR_FLIT_W-1:0] read_data;
  wire [              `MAR_PORTS*`MAR_STRB_W-1:0] out_fields;
  wire [               `MAR_PORTS*`MAR_SET_W-1:0] next_set;

  // Count mesh cycles, the same in every router after the mesh reset
  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {`MAR_CYCLE_W{1'b0}};
    end else begin
      time_reg <= time_reg + 1'b1;
    end
  end

  // Stamp the injection time, in units of eight cycles, into heads from the local port
  always @(*) begin
    in_data = in_flit_data;
    if (in_flit_head[`MAR_PORT_LOCAL]) begin
      in_data[`MAR_RT_TIME] = time_reg[`MAR_CYCLE_W-1:`MAR_TIME_SHIFT];
    end
  end

  // Connect the local port as raw flits and credits
  assign in_flit_valid[`MAR_PORT_LOCAL] = s_flit_valid;
  assign in_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W] = s_flit_vc;
  assign in_flit_head[`MAR_PORT_LOCAL] = s_flit_head;
  assign in_flit_tail[`MAR_PORT_LOCAL] = s_flit_tail;
  assign in_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W] = s_flit_data;
  assign s_credit_valid = in_credit_valid[`MAR_PORT_LOCAL];
  assign s_credit_vc = in_credit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W];

  assign out_ready[`MAR_PORT_LOCAL] = 1'b1;

  // Turn the local credit wire into a count per VC
  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_local_credit
      assign out_credit_return[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] = {
        {(`MAR_CREDIT_W - 1) {1'b0}}, m_credit_valid && (m_credit_vc == v)
      };
    end
  endgenerate

  genvar p;
  genvar j;
  generate

    // Input ports
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_in
      mar_rt_in #(
          .RANK_W(RANK_W),
          .CREDIT_REG(p == `MAR_PORT_LOCAL)
      ) u_in (
          .clk(clk),
          .rst_n(rst_n),
          .mesh_time(time_reg),
          .node_x(node_x),
          .node_y(node_y),
          .s_flit_valid(in_flit_valid[p]),
          .s_flit_vc(in_flit_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .s_flit_head(in_flit_head[p]),
          .s_flit_tail(in_flit_tail[p]),
          .s_flit_data(in_data[p*`MAR_FLIT_W+:`MAR_FLIT_W]),
          .s_credit_valid(in_credit_valid[p]),
          .s_credit_vc(in_credit_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .credit_ok(credit_ok),
          .route_port(route_port[p*`MAR_NUM_VC*`MAR_PORTS+:`MAR_NUM_VC*`MAR_PORTS]),
          .cand_lane(cand_lane[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .spec_ready(spec_ready[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .vca_grant(vca_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .sa_grant(sa_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .vc_routing(vc_routing[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .vc_active(vc_active[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .vc_count(vc_count[p*`MAR_NUM_VC*`MAR_CREDIT_W+:`MAR_NUM_VC*`MAR_CREDIT_W]),
          .front_count(front_count[p*`MAR_NUM_VC*`MAR_CREDIT_W+:`MAR_NUM_VC*`MAR_CREDIT_W]),
          .vc_out_port(vc_out_port[p*`MAR_NUM_VC*`MAR_PORTS+:`MAR_NUM_VC*`MAR_PORTS]),
          .front_set(front_set[p*`MAR_NUM_VC*`MAR_SET_W+:`MAR_NUM_VC*`MAR_SET_W]),
          .front_mode(front_mode[p*`MAR_NUM_VC*`MAR_MODE_W+:`MAR_NUM_VC*`MAR_MODE_W]),
          .front_strict(front_strict[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .front_path(front_path[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .front_straight(front_straight[p*`MAR_NUM_VC*2+:`MAR_NUM_VC*2]),
          .front_head(front_head[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .front_tail(front_tail[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .sa_request(sa_request[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .sa_rank(sa_rank[p*`MAR_NUM_VC*RANK_W+:`MAR_NUM_VC*RANK_W]),
          .sa_port(sa_port[p*`MAR_NUM_VC*`MAR_PORTS+:`MAR_NUM_VC*`MAR_PORTS]),
          .sa_lane(sa_lane[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .read_data(read_data[p*`MAR_FLIT_W+:`MAR_FLIT_W])
      );
    end

    // Split the age key off each rank
    for (j = 0; j < VCS; j = j + 1) begin : g_key
      assign vc_key[j*KEY_W+:KEY_W] = sa_rank[j*RANK_W+:KEY_W];
    end

    // Output credit counters
    for (j = 0; j < VCS; j = j + 1) begin : g_credit
      localparam OUT_PORT = j >> 2;

      wire [`MAR_CREDIT_W-1:0] returned;

      assign returned = out_credit_return[j*`MAR_CREDIT_W+:`MAR_CREDIT_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg[j] <= FULL_CREDIT;
        end else begin
          credit_reg[j] <= credit_reg[j] + returned - {{(`MAR_CREDIT_W - 1) {1'b0}}, sent_vc[j]};
        end
      end

      assign credit_ok[j] = (credit_reg[j] != {`MAR_CREDIT_W{1'b0}}) && out_ready[OUT_PORT];
      if (OUT_PORT != `MAR_PORT_LOCAL) begin : g_mesh
        assign mesh_credit_count[(j-`MAR_NUM_VC)*`MAR_CREDIT_W+:`MAR_CREDIT_W] = credit_reg[j];
      end
    end

    // Mesh links, one sender per output and one receiver per input
    for (p = 1; p < `MAR_PORTS; p = p + 1) begin : g_link
      localparam DIR = p - 1;

      wire granted;

      assign granted = |sent_vc[p*`MAR_NUM_VC+:`MAR_NUM_VC];

      mar_rt_link_tx u_tx (
          .clk(clk),
          .rst_n(rst_n),
          .s_flit_valid(link_flit_valid[DIR]),
          .s_flit_vc(link_flit_vc[DIR*`MAR_VC_W+:`MAR_VC_W]),
          .s_flit_head(link_flit_head[DIR]),
          .s_flit_tail(link_flit_tail[DIR]),
          .s_flit_data(link_flit_data[DIR*`MAR_FLIT_W+:`MAR_FLIT_W]),
          .flit_granted(granted),
          .ready(out_ready[p]),
          .credit_return(out_credit_return[p*`MAR_NUM_VC*`MAR_CREDIT_W+:`MAR_NUM_VC*`MAR_CREDIT_W]),
          .congestion(link_congestion[DIR*`MAR_CONG_W+:`MAR_CONG_W]),
          .inject_arm(cfg_inject_arm[DIR]),
          .inject_bit_a(cfg_inject_bit_a),
          .inject_bit_b(cfg_inject_bit_b),
          .inject_two(cfg_inject_two),
          .inject_done(link_inject_done[DIR]),
          .reverse_uncorrectable(link_reverse_uncorrectable[DIR]),
          .m_link_word(m_link_word[DIR*`MAR_FWD_W+:`MAR_FWD_W]),
          .m_link_reverse(m_link_reverse[DIR*`MAR_REV_W+:`MAR_REV_W])
      );

      mar_rt_link_rx u_rx (
          .clk(clk),
          .rst_n(rst_n),
          .s_link_word(s_link_word[DIR*`MAR_FWD_W+:`MAR_FWD_W]),
          .s_link_reverse(s_link_reverse[DIR*`MAR_REV_W+:`MAR_REV_W]),
          .m_flit_valid(in_flit_valid[p]),
          .m_flit_vc(in_flit_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .m_flit_head(in_flit_head[p]),
          .m_flit_tail(in_flit_tail[p]),
          .m_flit_data(in_flit_data[p*`MAR_FLIT_W+:`MAR_FLIT_W]),
          .slot_freed(in_credit_valid[p]),
          .slot_freed_vc(in_credit_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .congestion_next(report_next[DIR*`MAR_CONG_W+:`MAR_CONG_W]),
          .fail_threshold(cfg_link_fail_threshold),
          .word_corrected(link_word_corrected[DIR]),
          .replay_requested(link_replay_requested[DIR]),
          .word_uncorrectable(link_word_uncorrectable[DIR]),
          .link_failed(link_failed[DIR]),
          .link_fail_event(link_fail_event[DIR]),
          .expected_seq(link_expected_seq[DIR*`MAR_LINK_SEQ_W+:`MAR_LINK_SEQ_W])
      );

      // Read an output at the mesh edge as having the full room beyond it
      assign remote_measure[DIR*`MAR_CONG_W+:`MAR_CONG_W] = mesh_edge[DIR] ? `MAR_MEASURE_FULL : link_congestion[DIR*`MAR_CONG_W+:`MAR_CONG_W];
    end
  endgenerate

  // Route selection and lookahead
  mar_rt_route u_route (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .cfg_threshold(cfg_threshold),
      .credit_count(mesh_credit_count),
      .remote_measure(remote_measure),
      .report_next(report_next),
      .vc_active(vc_active),
      .vc_out_port(vc_out_port),
      .front_count(front_count),
      .front_set(front_set),
      .front_mode(front_mode),
      .front_strict(front_strict),
      .front_path(front_path),
      .front_straight(front_straight),
      .route_port(route_port),
      .out_fields(out_fields),
      .next_set(next_set)
  );

  // VC allocation
  mar_rt_vca #(
      .KEY_W(KEY_W)
  ) u_vca (
      .clk(clk),
      .rst_n(rst_n),
      .vc_routing(vc_routing),
      .vc_key(vc_key),
      .route_port(route_port),
      .front_strict(front_strict),
      .credit_ok(credit_ok),
      .release_vc(release_vc),
      .cand_lane(cand_lane),
      .spec_ready(spec_ready),
      .vca_grant(vca_grant)
  );

  // Switch allocation and crossbar
  mar_rt_swa #(
      .RANK_W(RANK_W)
  ) u_swa (
      .clk(clk),
      .rst_n(rst_n),
      .sa_request(sa_request),
      .sa_rank(sa_rank),
      .sa_port(sa_port),
      .sa_lane(sa_lane),
      .vc_active(vc_active),
      .vca_grant(vca_grant),
      .front_head(front_head),
      .front_tail(front_tail),
      .sa_grant(sa_grant),
      .sent_vc(sent_vc),
      .release_vc(release_vc),
      .read_data(read_data),
      .next_set(next_set),
      .out_fields(out_fields),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .link_flit_valid(link_flit_valid),
      .link_flit_vc(link_flit_vc),
      .link_flit_head(link_flit_head),
      .link_flit_tail(link_flit_tail),
      .link_flit_data(link_flit_data)
  );

endmodule

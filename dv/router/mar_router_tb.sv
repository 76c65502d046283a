// Router testbench top

`include "mar_defs.vh"

module mar_router_tb;
  import mar_router_tb_pkg::*;

  logic clk;
  mar_router_if link (.clk(clk));

  localparam int LINK_AHEAD = 1;

  wire [`MAR_DIRS-1:0] mesh_edge;
  wire s_credit_valid;
  wire [`MAR_VC_W-1:0] s_credit_vc;
  wire m_flit_valid;
  wire [`MAR_VC_W-1:0] m_flit_vc;
  wire m_flit_head;
  wire m_flit_tail;
  wire [`MAR_FLIT_W-1:0] m_flit_data;
  wire [`MAR_DIRS*`MAR_FWD_W-1:0] s_link_word;
  wire [`MAR_DIRS*`MAR_REV_W-1:0] s_link_reverse;
  wire [`MAR_DIRS*`MAR_FWD_W-1:0] m_link_word;
  wire [`MAR_DIRS*`MAR_REV_W-1:0] m_link_reverse;
  wire [`MAR_PORTS-1:0] peer_flit_valid;

  // Mark the outputs that leave the 6x6 mesh
  assign mesh_edge[`MAR_DIR_NORTH] = int'(link.node_y) == MESH_Y - 1;
  assign mesh_edge[`MAR_DIR_EAST] = int'(link.node_x) == MESH_X - 1;
  assign mesh_edge[`MAR_DIR_SOUTH] = link.node_y == 0;
  assign mesh_edge[`MAR_DIR_WEST] = link.node_x == 0;

  // Connect the local port straight to the driver and the sink
  assign link.s_link_ready[`MAR_PORT_LOCAL] = 1'b1;
  assign link.s_congestion[`MAR_PORT_LOCAL] = '0;
  for (genvar v = 0; v < `MAR_NUM_VC; v++) begin : g_local_credit
    assign link.s_credit_return[`MAR_PORT_LOCAL][`MAR_CREDIT_W*v+:`MAR_CREDIT_W] =
        `MAR_CREDIT_W'(s_credit_valid && s_credit_vc == v);
  end
  assign link.m_flit_valid[`MAR_PORT_LOCAL] = m_flit_valid;
  assign link.m_flit_vc[`MAR_PORT_LOCAL] = m_flit_vc;
  assign link.m_flit_head[`MAR_PORT_LOCAL] = m_flit_head;
  assign link.m_flit_tail[`MAR_PORT_LOCAL] = m_flit_tail;
  assign link.m_flit_data[`MAR_PORT_LOCAL] = m_flit_data;
  assign peer_flit_valid[`MAR_PORT_LOCAL] = m_flit_valid;

  // Put a neighbour on each mesh port: a sender in front of the input and a receiver behind
  // the output
  for (genvar p = 1; p < `MAR_PORTS; p++) begin : g_peer
    localparam int DIR = p - 1;

    logic ahead_valid[LINK_AHEAD];
    logic [`MAR_VC_W-1:0] ahead_vc[LINK_AHEAD];
    logic ahead_head[LINK_AHEAD];
    logic ahead_tail[LINK_AHEAD];
    logic [`MAR_FLIT_W-1:0] ahead_data[LINK_AHEAD];

    // Delay each driven flit from its grant cycle to stage 2, where a neighbour's sender
    // takes it for the next link cycle
    always_ff @(posedge clk) begin
      if (!link.rst_n) begin
        for (int s = 0; s < LINK_AHEAD; s++) ahead_valid[s] <= 1'b0;
      end else begin
        ahead_valid[0] <= link.s_flit_valid[p];
        for (int s = 1; s < LINK_AHEAD; s++) ahead_valid[s] <= ahead_valid[s-1];
      end
      ahead_vc[0] <= link.s_flit_vc[p];
      ahead_head[0] <= link.s_flit_head[p];
      ahead_tail[0] <= link.s_flit_tail[p];
      ahead_data[0] <= link.s_flit_data[p];
      for (int s = 1; s < LINK_AHEAD; s++) begin
        ahead_vc[s] <= ahead_vc[s-1];
        ahead_head[s] <= ahead_head[s-1];
        ahead_tail[s] <= ahead_tail[s-1];
        ahead_data[s] <= ahead_data[s-1];
      end
    end

    mar_rt_link_tx u_peer_tx (
        .clk(clk),
        .rst_n(link.rst_n),
        .s_flit_valid(ahead_valid[LINK_AHEAD-1]),
        .s_flit_vc(ahead_vc[LINK_AHEAD-1]),
        .s_flit_head(ahead_head[LINK_AHEAD-1]),
        .s_flit_tail(ahead_tail[LINK_AHEAD-1]),
        .s_flit_data(ahead_data[LINK_AHEAD-1]),
        .flit_granted(link.s_flit_valid[p]),
        .ready(link.s_link_ready[p]),
        .credit_return(link.s_credit_return[p]),
        .congestion(link.s_congestion[p]),
        .inject_arm(1'b0),
        .inject_bit_a('0),
        .inject_bit_b('0),
        .inject_two(1'b0),
        .inject_done(),
        .reverse_uncorrectable(link.s_reverse_uncorrectable[p]),
        .m_link_word(s_link_word[`MAR_FWD_W*DIR+:`MAR_FWD_W]),
        .m_link_reverse(s_link_reverse[`MAR_REV_W*DIR+:`MAR_REV_W])
    );

    mar_rt_link_rx u_peer_rx (
        .clk(clk),
        .rst_n(link.rst_n),
        .s_link_word(m_link_word[`MAR_FWD_W*DIR+:`MAR_FWD_W]),
        .s_link_reverse(m_link_reverse[`MAR_REV_W*DIR+:`MAR_REV_W]),
        .m_flit_valid(link.m_flit_valid[p]),
        .m_flit_vc(link.m_flit_vc[p]),
        .m_flit_head(link.m_flit_head[p]),
        .m_flit_tail(link.m_flit_tail[p]),
        .m_flit_data(link.m_flit_data[p]),
        .slot_freed(link.m_credit_valid[p]),
        .slot_freed_vc(link.m_credit_vc[p]),
        .congestion_next(link.m_congestion[p]),
        .fail_threshold(`MAR_LINK_FAIL_RESET),
        .word_corrected(link.m_word_corrected[p]),
        .replay_requested(link.m_replay_requested[p]),
        .word_uncorrectable(link.m_word_uncorrectable[p]),
        .link_failed(),
        .link_fail_event(),
        .expected_seq()
    );
    assign peer_flit_valid[p] = link.m_flit_valid[p];
  end

  mar_router u_router (
      .clk(clk),
      .rst_n(link.rst_n),
      .node_x(link.node_x),
      .node_y(link.node_y),
      .mesh_edge(mesh_edge),
      .cfg_threshold(link.cfg_threshold),
      .s_flit_valid(link.s_flit_valid[`MAR_PORT_LOCAL]),
      .s_flit_vc(link.s_flit_vc[`MAR_PORT_LOCAL]),
      .s_flit_head(link.s_flit_head[`MAR_PORT_LOCAL]),
      .s_flit_tail(link.s_flit_tail[`MAR_PORT_LOCAL]),
      .s_flit_data(link.s_flit_data[`MAR_PORT_LOCAL]),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc(s_credit_vc),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .m_credit_valid(link.m_credit_valid[`MAR_PORT_LOCAL]),
      .m_credit_vc(link.m_credit_vc[`MAR_PORT_LOCAL]),
      .s_link_word(s_link_word),
      .s_link_reverse(s_link_reverse),
      .m_link_word(m_link_word),
      .m_link_reverse(m_link_reverse),
      .cfg_link_fail_threshold(`MAR_LINK_FAIL_RESET),
      .cfg_inject_arm('0),
      .cfg_inject_bit_a('0),
      .cfg_inject_bit_b('0),
      .cfg_inject_two(1'b0),
      .link_word_corrected(link.word_corrected),
      .link_replay_requested(link.replay_requested),
      .link_word_uncorrectable(link.word_uncorrectable),
      .link_failed(link.link_failed),
      .link_fail_event(),
      .link_expected_seq(),
      .link_inject_done(),
      .link_reverse_uncorrectable(link.reverse_uncorrectable)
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
  assert property (@(posedge clk) !link.rst_n |=> (peer_flit_valid == '0 && s_credit_valid == 1'b0))
  else $error("router drives a flit or credit in reset");

  // Without injected errors every word on the test links must decode clean
  a_links_clean :
  assert property (@(posedge clk) disable iff (!link.rst_n)
    link.word_corrected == '0 && link.replay_requested == '0 && link.word_uncorrectable == '0
      && link.link_failed == '0 && link.reverse_uncorrectable == '0)
  else $error("router reports an error on a clean link");

  for (genvar p = 1; p < `MAR_PORTS; p++) begin : g_peer_clean
    a_peer_clean :
    assert property (@(posedge clk) disable iff (!link.rst_n)
      !link.m_word_corrected[p] && !link.m_replay_requested[p] && !link.m_word_uncorrectable[p]
        && !link.s_reverse_uncorrectable[p])
    else $error("neighbour of port %0d reports an error on a clean link", p);
  end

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

// Router proof harness

`include "mar_defs.vh"

module mar_router_formal (
    input wire clk,

    input wire [            `MAR_PORTS-1:0] in_valid,
    input wire [  `MAR_PORTS*`MAR_VC_W-1:0] in_vc,
    input wire [            `MAR_PORTS-1:0] in_head,
    input wire [            `MAR_PORTS-1:0] in_tail,
    input wire [ `MAR_PORTS*`MAR_SET_W-1:0] in_set,
    input wire [`MAR_PORTS*`MAR_MODE_W-1:0] in_mode,
    input wire [            `MAR_PORTS-1:0] in_strict,
    input wire [            `MAR_PORTS-1:0] in_path,
    input wire [            `MAR_PORTS-1:0] in_prio,

    input wire [          `MAR_PORTS-1:0] ret_valid,
    input wire [`MAR_PORTS*`MAR_VC_W-1:0] ret_vc,
    input wire [`MAR_DIRS*`MAR_CONG_W-1:0] ret_congestion,

    input wire [    `MAR_DIRS-1:0] start_mesh_edge,
    input wire [ `MAR_COORD_W-1:0] start_node_x,
    input wire [ `MAR_COORD_W-1:0] start_node_y,
    input wire [`MAR_THRESH_W-1:0] start_threshold,
    input wire [  `MAR_PORT_W-1:0] start_watch_port,
    input wire [    `MAR_VC_W-1:0] start_watch_vc
);

  localparam VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam DEPTH = `MAR_VC_DEPTH;
  localparam SEQ_W = `MAR_CREDIT_W + 1;
  localparam COUNT_W = `MAR_CREDIT_W + 1;
  localparam [`MAR_SET_W-1:0] Y_MASK = `MAR_SET_NORTH | `MAR_SET_SOUTH;
  localparam [`MAR_SET_W-1:0] X_MASK = `MAR_SET_EAST | `MAR_SET_WEST;

  // Tag bits placed in the data field, which the router never rewrites
  localparam WATCH_BIT = `MAR_DATA_W - 1;
  localparam SEQ_LSB = `MAR_DATA_W - 1 - SEQ_W;

  function automatic at_most_one(input [31:0] bits);
    at_most_one = (bits & (bits - 1)) == 32'd0;
  endfunction

  // Reset in the first cycle only
  reg  started_reg = 1'b0;
  reg  checking_reg = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    started_reg  <= 1'b1;
    checking_reg <= started_reg;
  end

  assign rst_n = started_reg;

  // Take node, threshold and watched input VC during reset and keep them
  reg [    `MAR_DIRS-1:0] mesh_edge_reg;
  reg [ `MAR_COORD_W-1:0] node_x_reg;
  reg [ `MAR_COORD_W-1:0] node_y_reg;
  reg [`MAR_THRESH_W-1:0] threshold_reg;
  reg [  `MAR_PORT_W-1:0] watch_port_reg;
  reg [    `MAR_VC_W-1:0] watch_vc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mesh_edge_reg <= start_mesh_edge;
      node_x_reg <= start_node_x;
      node_y_reg <= start_node_y;
      threshold_reg <= start_threshold;
      watch_port_reg <= start_watch_port;
      watch_vc_reg <= start_watch_vc;
    end
  end

  always @(*) begin
    assume (start_node_x < 3'd6);
    assume (start_node_y < 3'd6);
    assume (start_threshold <= `MAR_THRESH_MAX);
    assume (start_watch_port < `MAR_PORTS);
  end

  // Router under test
  wire [            `MAR_PORTS-1:0] s_credit_valid;
  wire [  `MAR_PORTS*`MAR_VC_W-1:0] s_credit_vc;
  wire [            `MAR_PORTS-1:0] m_flit_valid;
  wire [  `MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc;
  wire [            `MAR_PORTS-1:0] m_flit_head;
  wire [            `MAR_PORTS-1:0] m_flit_tail;
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data;
  reg  [`MAR_PORTS*`MAR_FLIT_W-1:0] in_data;

  wire [ `MAR_DIRS*`MAR_FWD_W-1:0] s_link_word;
  wire [ `MAR_DIRS*`MAR_REV_W-1:0] s_link_reverse;
  wire [ `MAR_DIRS*`MAR_FWD_W-1:0] m_link_word;
  wire [ `MAR_DIRS*`MAR_REV_W-1:0] m_link_reverse;

  // Flits as they enter the router, after the pipeline of each upstream sender
  wire [            `MAR_PORTS-1:0] enter_valid;
  wire [  `MAR_PORTS*`MAR_VC_W-1:0] enter_vc;
  wire [            `MAR_PORTS-1:0] enter_head;
  wire [            `MAR_PORTS-1:0] enter_tail;
  wire [ `MAR_PORTS*`MAR_SET_W-1:0] enter_set;
  wire [`MAR_PORTS*`MAR_MODE_W-1:0] enter_mode;
  wire [            `MAR_PORTS-1:0] enter_strict;
  wire [            `MAR_PORTS-1:0] enter_path;
  wire [            `MAR_PORTS-1:0] enter_prio;

  // Flits a cycle before they enter, as each upstream sender takes them
  wire [            `MAR_PORTS-1:0] ahead_valid;
  wire [  `MAR_PORTS*`MAR_VC_W-1:0] ahead_vc;
  wire [            `MAR_PORTS-1:0] ahead_head;
  wire [            `MAR_PORTS-1:0] ahead_tail;
  wire [ `MAR_PORTS*`MAR_SET_W-1:0] ahead_set;
  wire [`MAR_PORTS*`MAR_MODE_W-1:0] ahead_mode;
  wire [            `MAR_PORTS-1:0] ahead_strict;
  wire [            `MAR_PORTS-1:0] ahead_path;
  wire [            `MAR_PORTS-1:0] ahead_prio;
  reg  [`MAR_PORTS*`MAR_FLIT_W-1:0] ahead_data;

  mar_router dut (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x_reg),
      .node_y(node_y_reg),
      .mesh_edge(mesh_edge_reg),
      .cfg_threshold(threshold_reg),
      .s_flit_valid(enter_valid[`MAR_PORT_LOCAL]),
      .s_flit_vc(enter_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]),
      .s_flit_head(enter_head[`MAR_PORT_LOCAL]),
      .s_flit_tail(enter_tail[`MAR_PORT_LOCAL]),
      .s_flit_data(in_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W]),
      .s_credit_valid(s_credit_valid[`MAR_PORT_LOCAL]),
      .s_credit_vc(s_credit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]),
      .m_flit_valid(m_flit_valid[`MAR_PORT_LOCAL]),
      .m_flit_vc(m_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]),
      .m_flit_head(m_flit_head[`MAR_PORT_LOCAL]),
      .m_flit_tail(m_flit_tail[`MAR_PORT_LOCAL]),
      .m_flit_data(m_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W]),
      .m_credit_valid(ret_valid[`MAR_PORT_LOCAL]),
      .m_credit_vc(ret_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]),
      .s_link_word(s_link_word),
      .s_link_reverse(s_link_reverse),
      .m_link_word(m_link_word),
      .m_link_reverse(m_link_reverse),
      .cfg_link_fail_threshold(`MAR_LINK_FAIL_RESET),
      .cfg_inject_arm({`MAR_DIRS{1'b0}}),
      .cfg_inject_bit_a({`MAR_FWD_BIT_W{1'b0}}),
      .cfg_inject_bit_b({`MAR_FWD_BIT_W{1'b0}}),
      .cfg_inject_two(1'b0),
      .link_word_corrected(),
      .link_replay_requested(),
      .link_word_uncorrectable(),
      .link_failed(),
      .link_fail_event(),
      .link_expected_seq(),
      .link_inject_done(),
      .link_reverse_uncorrectable()
  );

  // Link peers on the mesh ports, with clean channels
  reg [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] up_return;

  genvar p;
  genvar v;
  genvar j;
  generate
    for (p = 1; p < `MAR_PORTS; p = p + 1) begin : g_peer
      localparam DIR = p - 1;

      // Delay each granted flit by two cycles, as the router does
      reg [1:0] valid_reg;
      reg [`MAR_VC_W-1:0] vc_reg[0:1];
      reg [1:0] head_reg;
      reg [1:0] tail_reg;
      reg [`MAR_SET_W-1:0] set_reg[0:1];
      reg [`MAR_MODE_W-1:0] mode_reg[0:1];
      reg [1:0] strict_reg;
      reg [1:0] path_reg;
      reg [1:0] prio_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 2'b00;
        end else begin
          valid_reg <= {valid_reg[0], in_valid[p]};
        end
        vc_reg[0] <= in_vc[p*`MAR_VC_W+:`MAR_VC_W];
        vc_reg[1] <= vc_reg[0];
        head_reg <= {head_reg[0], in_head[p]};
        tail_reg <= {tail_reg[0], in_tail[p]};
        set_reg[0] <= in_set[p*`MAR_SET_W+:`MAR_SET_W];
        set_reg[1] <= set_reg[0];
        mode_reg[0] <= in_mode[p*`MAR_MODE_W+:`MAR_MODE_W];
        mode_reg[1] <= mode_reg[0];
        strict_reg <= {strict_reg[0], in_strict[p]};
        path_reg <= {path_reg[0], in_path[p]};
        prio_reg <= {prio_reg[0], in_prio[p]};
      end

      wire ready;
      wire [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] credit_return;

      mar_rt_link_tx u_tx (
          .clk(clk),
          .rst_n(rst_n),
          .s_flit_valid(ahead_valid[p]),
          .s_flit_vc(ahead_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .s_flit_head(ahead_head[p]),
          .s_flit_tail(ahead_tail[p]),
          .s_flit_data(ahead_data[p*`MAR_FLIT_W+:`MAR_FLIT_W]),
          .flit_granted(in_valid[p]),
          .ready(ready),
          .credit_return(credit_return),
          .congestion(),
          .inject_arm(1'b0),
          .inject_bit_a({`MAR_FWD_BIT_W{1'b0}}),
          .inject_bit_b({`MAR_FWD_BIT_W{1'b0}}),
          .inject_two(1'b0),
          .inject_done(),
          .reverse_uncorrectable(),
          .m_link_word(s_link_word[DIR*`MAR_FWD_W+:`MAR_FWD_W]),
          .m_link_reverse(s_link_reverse[DIR*`MAR_REV_W+:`MAR_REV_W])
      );

      mar_rt_link_rx u_rx (
          .clk(clk),
          .rst_n(rst_n),
          .s_link_word(m_link_word[DIR*`MAR_FWD_W+:`MAR_FWD_W]),
          .s_link_reverse(m_link_reverse[DIR*`MAR_REV_W+:`MAR_REV_W]),
          .m_flit_valid(m_flit_valid[p]),
          .m_flit_vc(m_flit_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .m_flit_head(m_flit_head[p]),
          .m_flit_tail(m_flit_tail[p]),
          .m_flit_data(m_flit_data[p*`MAR_FLIT_W+:`MAR_FLIT_W]),
          .slot_freed(ret_valid[p]),
          .slot_freed_vc(ret_vc[p*`MAR_VC_W+:`MAR_VC_W]),
          .congestion_next(ret_congestion[DIR*`MAR_CONG_W+:`MAR_CONG_W]),
          .fail_threshold(`MAR_LINK_FAIL_RESET),
          .word_corrected(),
          .replay_requested(),
          .word_uncorrectable(),
          .link_failed(),
          .link_fail_event(),
          .expected_seq()
      );

      assign ahead_valid[p] = valid_reg[0];
      assign ahead_vc[p*`MAR_VC_W+:`MAR_VC_W] = vc_reg[0];
      assign ahead_head[p] = head_reg[0];
      assign ahead_tail[p] = tail_reg[0];
      assign ahead_set[p*`MAR_SET_W+:`MAR_SET_W] = set_reg[0];
      assign ahead_mode[p*`MAR_MODE_W+:`MAR_MODE_W] = mode_reg[0];
      assign ahead_strict[p] = strict_reg[0];
      assign ahead_path[p] = path_reg[0];
      assign ahead_prio[p] = prio_reg[0];
      assign enter_valid[p] = valid_reg[1];
      assign enter_vc[p*`MAR_VC_W+:`MAR_VC_W] = vc_reg[1];
      assign enter_head[p] = head_reg[1];
      assign enter_tail[p] = tail_reg[1];
      assign enter_set[p*`MAR_SET_W+:`MAR_SET_W] = set_reg[1];
      assign enter_mode[p*`MAR_MODE_W+:`MAR_MODE_W] = mode_reg[1];
      assign enter_strict[p] = strict_reg[1];
      assign enter_path[p] = path_reg[1];
      assign enter_prio[p] = prio_reg[1];
      assign s_credit_valid[p] = dut.in_credit_valid[p];
      assign s_credit_vc[p*`MAR_VC_W+:`MAR_VC_W] = dut.in_credit_vc[p*`MAR_VC_W+:`MAR_VC_W];

      always @(*) begin
        up_return[p*`MAR_NUM_VC*`MAR_CREDIT_W+:`MAR_NUM_VC*`MAR_CREDIT_W] = credit_return;
      end

      // Grant only while the sender has room
      always @(*) begin
        if (in_valid[p]) begin
          assume (ready);
        end
      end
    end
  endgenerate

  // Take the local port directly, with its credit wire
  assign enter_valid[`MAR_PORT_LOCAL] = in_valid[`MAR_PORT_LOCAL];
  assign enter_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W] = in_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W];
  assign enter_head[`MAR_PORT_LOCAL] = in_head[`MAR_PORT_LOCAL];
  assign enter_tail[`MAR_PORT_LOCAL] = in_tail[`MAR_PORT_LOCAL];
  assign enter_set[`MAR_PORT_LOCAL*`MAR_SET_W+:`MAR_SET_W] = in_set[`MAR_PORT_LOCAL*`MAR_SET_W+:`MAR_SET_W];
  assign enter_mode[`MAR_PORT_LOCAL*`MAR_MODE_W+:`MAR_MODE_W] = in_mode[`MAR_PORT_LOCAL*`MAR_MODE_W+:`MAR_MODE_W];
  assign enter_strict[`MAR_PORT_LOCAL] = in_strict[`MAR_PORT_LOCAL];
  assign enter_path[`MAR_PORT_LOCAL] = in_path[`MAR_PORT_LOCAL];
  assign enter_prio[`MAR_PORT_LOCAL] = in_prio[`MAR_PORT_LOCAL];
  assign ahead_valid[`MAR_PORT_LOCAL] = 1'b0;
  assign ahead_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W] = {`MAR_VC_W{1'b0}};
  assign ahead_head[`MAR_PORT_LOCAL] = 1'b0;
  assign ahead_tail[`MAR_PORT_LOCAL] = 1'b0;
  assign ahead_set[`MAR_PORT_LOCAL*`MAR_SET_W+:`MAR_SET_W] = {`MAR_SET_W{1'b0}};
  assign ahead_mode[`MAR_PORT_LOCAL*`MAR_MODE_W+:`MAR_MODE_W] = {`MAR_MODE_W{1'b0}};
  assign ahead_strict[`MAR_PORT_LOCAL] = 1'b0;
  assign ahead_path[`MAR_PORT_LOCAL] = 1'b0;
  assign ahead_prio[`MAR_PORT_LOCAL] = 1'b0;

  integer r;

  always @(*) begin
    up_return[`MAR_NUM_VC*`MAR_CREDIT_W-1:0] = {(`MAR_NUM_VC * `MAR_CREDIT_W) {1'b0}};
    for (r = 0; r < `MAR_NUM_VC; r = r + 1) begin
      up_return[r*`MAR_CREDIT_W+:`MAR_CREDIT_W] = {{(`MAR_CREDIT_W - 1) {1'b0}},
          s_credit_valid[`MAR_PORT_LOCAL] && (s_credit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W] == r)};
    end
  end

  // Upstream senders and downstream receivers
  reg [COUNT_W-1:0] up_credit_reg[0:VCS-1];
  reg [COUNT_W-1:0] down_held_reg[0:VCS-1];
  reg [VCS-1:0] open_reg;
  reg [VCS-1:0] granted_open_reg;
  reg [SEQ_W-1:0] sent_seq_reg;
  reg [SEQ_W-1:0] seen_seq_reg;
  reg [1:0] granted_reg;

  wire [VCS-1:0] flit_granted;
  wire [VCS-1:0] flit_in;
  wire [VCS-1:0] credit_out;
  wire [VCS-1:0] flit_out;
  wire [VCS-1:0] credit_in;
  wire [`MAR_PORTS-1:0] watched_in;
  wire [`MAR_PORTS-1:0] watched_out;
  wire watch_grant;

  generate
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_port
      wire [  `MAR_VC_W-1:0] vc;
      wire [  `MAR_VC_W-1:0] enter;
      wire [ `MAR_SET_W-1:0] set;
      wire [ `MAR_SET_W-1:0] own_port;
      wire [`MAR_FLIT_W-1:0] out_data;

      assign vc = in_vc[p*`MAR_VC_W+:`MAR_VC_W];
      assign enter = enter_vc[p*`MAR_VC_W+:`MAR_VC_W];
      assign set = in_set[p*`MAR_SET_W+:`MAR_SET_W];
      assign own_port = (p == `MAR_PORT_LOCAL) ? {`MAR_SET_W{1'b0}} : (`MAR_SET_W'(1) << p);
      assign out_data = m_flit_data[p*`MAR_FLIT_W+:`MAR_FLIT_W];
      assign watched_in[p] = (watch_port_reg == p) && (enter == watch_vc_reg);
      assign watched_out[p] = m_flit_valid[p] && out_data[WATCH_BIT];

      // Build the flit from its router fields and the watch tag
      reg [`MAR_FLIT_W-1:0] flit;

      always @(*) begin
        flit = {`MAR_FLIT_W{1'b0}};
        flit[`MAR_RT_SET] = enter_set[p*`MAR_SET_W+:`MAR_SET_W];
        flit[`MAR_RT_MODE] = enter_mode[p*`MAR_MODE_W+:`MAR_MODE_W];
        flit[`MAR_RT_STRICT] = enter_strict[p];
        flit[`MAR_RT_PATH] = enter_path[p];
        flit[`MAR_RT_PRIO] = enter_prio[p];
        flit[WATCH_BIT] = watched_in[p];
        flit[SEQ_LSB+:SEQ_W] = watched_in[p] ? sent_seq_reg : {SEQ_W{1'b0}};
        in_data[p*`MAR_FLIT_W+:`MAR_FLIT_W] = flit;
      end

      // Build the flit a cycle ahead, numbered as it will be when it enters
      reg [`MAR_FLIT_W-1:0] ahead_flit;
      wire watched_ahead;

      assign watched_ahead = (watch_port_reg == p) && (ahead_vc[p*`MAR_VC_W+:`MAR_VC_W] == watch_vc_reg);

      always @(*) begin
        ahead_flit = {`MAR_FLIT_W{1'b0}};
        ahead_flit[`MAR_RT_SET] = ahead_set[p*`MAR_SET_W+:`MAR_SET_W];
        ahead_flit[`MAR_RT_MODE] = ahead_mode[p*`MAR_MODE_W+:`MAR_MODE_W];
        ahead_flit[`MAR_RT_STRICT] = ahead_strict[p];
        ahead_flit[`MAR_RT_PATH] = ahead_path[p];
        ahead_flit[`MAR_RT_PRIO] = ahead_prio[p];
        ahead_flit[WATCH_BIT] = watched_ahead;
        ahead_flit[SEQ_LSB+:SEQ_W] = watched_ahead ? sent_seq_reg + (|(enter_valid & watched_in)) : {SEQ_W{1'b0}};
        ahead_data[p*`MAR_FLIT_W+:`MAR_FLIT_W] = ahead_flit;
      end

      // Send heads with a legal lookahead set and no U-turn
      always @(*) begin
        if (in_valid[p] && in_head[p]) begin
          assume (set != {`MAR_SET_W{1'b0}});
          assume ((set & own_port) == {`MAR_SET_W{1'b0}});
          assume (!set[`MAR_PORT_LOCAL] || (set == `MAR_SET_LOCAL));
          assume ((set & Y_MASK) != Y_MASK);
          assume ((set & X_MASK) != X_MASK);
          assume (in_mode[p*`MAR_MODE_W+:`MAR_MODE_W] != 2'd3);
        end
      end

      for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
        localparam J = p * `MAR_NUM_VC + v;

        assign flit_granted[J] = in_valid[p] && (vc == v);
        assign flit_in[J] = enter_valid[p] && (enter == v);
        assign credit_out[J] = s_credit_valid[p] && (s_credit_vc[p*`MAR_VC_W+:`MAR_VC_W] == v);
        assign flit_out[J] = m_flit_valid[p] && (m_flit_vc[p*`MAR_VC_W+:`MAR_VC_W] == v);
        assign credit_in[J] = ret_valid[p] && (ret_vc[p*`MAR_VC_W+:`MAR_VC_W] == v);

        // Send only on a credit, one packet at a time per VC
        always @(*) begin
          if (flit_granted[J]) begin
            assume (up_credit_reg[J] != {COUNT_W{1'b0}});
            assume (in_head[p] != granted_open_reg[J]);
          end
          if (credit_in[J]) begin
            assume (down_held_reg[J] != {COUNT_W{1'b0}});
          end
        end

        // Count credits at both ends, and keep the packet state at the grant and at the router
        always @(posedge clk) begin
          if (!rst_n) begin
            up_credit_reg[J] <= DEPTH;
            down_held_reg[J] <= {COUNT_W{1'b0}};
            open_reg[J] <= 1'b0;
            granted_open_reg[J] <= 1'b0;
          end else begin
            up_credit_reg[J] <= up_credit_reg[J] - flit_granted[J] + up_return[J*`MAR_CREDIT_W+:`MAR_CREDIT_W];
            down_held_reg[J] <= down_held_reg[J] + flit_out[J] - credit_in[J];
            if (flit_in[J]) begin
              open_reg[J] <= !enter_tail[p];
            end
            if (flit_granted[J]) begin
              granted_open_reg[J] <= !in_tail[p];
            end
          end
        end
      end
    end
  endgenerate

  // Follow the watched input VC
  reg watch_grant_pick;
  reg [`MAR_CREDIT_W-1:0] watch_count;
  integer w;

  always @(*) begin
    watch_grant_pick = 1'b0;
    watch_count = {`MAR_CREDIT_W{1'b0}};
    for (w = 0; w < VCS; w = w + 1) begin
      if ((watch_port_reg == w / `MAR_NUM_VC) && (watch_vc_reg == w % `MAR_NUM_VC)) begin
        watch_grant_pick = dut.sa_grant[w];
        watch_count = dut.vc_count[w*`MAR_CREDIT_W+:`MAR_CREDIT_W];
      end
    end
  end

  assign watch_grant = watch_grant_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_seq_reg <= {SEQ_W{1'b0}};
      seen_seq_reg <= {SEQ_W{1'b0}};
      granted_reg  <= 2'b00;
    end else begin
      if (|(enter_valid & watched_in)) begin
        sent_seq_reg <= sent_seq_reg + 1'b1;
      end
      if (|watched_out) begin
        seen_seq_reg <= seen_seq_reg + 1'b1;
      end
      granted_reg <= {granted_reg[0], watch_grant};
    end
  end

  // Properties
  wire [VCS-1:0] busy;

  assign busy = dut.u_vca.busy_reg;

  generate
    for (j = 0; j < VCS; j = j + 1) begin : g_out_vc
      localparam OUT_PORT = j / `MAR_NUM_VC;
      localparam OUT_VC = j % `MAR_NUM_VC;

      wire [VCS-1:0] holder;
      wire [COUNT_W-1:0] in_flight;
      wire [COUNT_W-1:0] buffered;
      wire [COUNT_W-1:0] down_returned;
      wire [COUNT_W-1:0] up_granted;
      wire [COUNT_W-1:0] up_returned;

      // Input VCs that own this output VC
      for (v = 0; v < VCS; v = v + 1) begin : g_holder
        assign holder[v] = dut.vc_active[v] && dut.vc_out_port[v*`MAR_PORTS+OUT_PORT]
            && (((v >> 1) & 1) == ((OUT_VC >> 1) & 1)) && (dut.sa_lane[v] == (OUT_VC & 1));
      end

      wire out_stage;

      // Count the flit in the output stage from the local register or from the link word
      if (OUT_PORT == `MAR_PORT_LOCAL) begin : g_local_stage
        assign out_stage = dut.u_swa.flit_valid_reg && (dut.u_swa.flit_vc_reg == OUT_VC);
      end else begin : g_link_stage
        assign out_stage = dut.g_link[OUT_PORT].u_tx.flit_valid_reg
            && (dut.g_link[OUT_PORT].u_tx.link_word_reg[`MAR_FWD_VC] == OUT_VC);
      end

      assign in_flight = (dut.u_swa.xbar_valid_reg[OUT_PORT] && (dut.u_swa.xbar_vc_reg[OUT_PORT*`MAR_VC_W+:`MAR_VC_W] == OUT_VC))
          + out_stage;
      assign buffered = {1'b0, dut.vc_count[j*`MAR_CREDIT_W+:`MAR_CREDIT_W]};

      // Count the credits on each reverse word that the sender has not yet added, and the
      // flits granted upstream that have not reached the router. A local input frees its slot
      // on the credit wire instead.
      if (OUT_PORT == `MAR_PORT_LOCAL) begin : g_local
        assign down_returned = {COUNT_W{1'b0}};
        assign up_granted = {COUNT_W{1'b0}};
        assign up_returned = {{(COUNT_W - 1) {1'b0}}, credit_out[j]};
      end else begin : g_mesh
        wire [`MAR_CREDIT_W-1:0] down_wire;
        wire [`MAR_CREDIT_W-1:0] up_wire;

        assign down_wire = g_peer[OUT_PORT].u_rx.credit_count_reg[OUT_VC*`MAR_CREDIT_W+:`MAR_CREDIT_W]
            - dut.g_link[OUT_PORT].u_tx.last_credit_reg[OUT_VC*`MAR_CREDIT_W+:`MAR_CREDIT_W];
        assign up_wire = dut.g_link[OUT_PORT].u_rx.credit_count_reg[OUT_VC*`MAR_CREDIT_W+:`MAR_CREDIT_W]
            - g_peer[OUT_PORT].u_tx.last_credit_reg[OUT_VC*`MAR_CREDIT_W+:`MAR_CREDIT_W];
        assign down_returned = {1'b0, down_wire};
        assign up_returned = {1'b0, up_wire};
        assign up_granted = (g_peer[OUT_PORT].valid_reg[0] && (g_peer[OUT_PORT].vc_reg[0] == OUT_VC))
            + (g_peer[OUT_PORT].valid_reg[1] && (g_peer[OUT_PORT].vc_reg[1] == OUT_VC));

`ifdef INVARIANTS
        always @(posedge clk) begin
          if (rst_n) begin
            assert (down_wire <= 1);
            assert (up_wire <= 1);
          end
        end
`endif
      end

      always @(posedge clk) begin
        if (rst_n) begin
`ifdef INVARIANTS
          assert (busy[j] == (|holder));
          assert (at_most_one(holder));
          assert (!dut.sent_vc[j] || busy[j] || dut.u_vca.allocated[j]);
`endif
`ifdef CREDIT
          assert ({1'b0, dut.credit_reg[j]} + down_returned + in_flight + down_held_reg[j] == DEPTH);
          assert (up_credit_reg[j] + up_returned + up_granted + buffered == DEPTH);
`endif
        end
      end
    end
  endgenerate

`ifdef INVARIANTS
  // Assert the strengthening invariants beside the properties
  function automatic legal_set(input [`MAR_SET_W-1:0] set, input [`MAR_SET_W-1:0] own_port);
    legal_set = (set != {`MAR_SET_W{1'b0}}) && ((set & own_port) == {`MAR_SET_W{1'b0}})
        && (!set[`MAR_PORT_LOCAL] || (set == `MAR_SET_LOCAL))
        && ((set & Y_MASK) != Y_MASK) && ((set & X_MASK) != X_MASK);
  endfunction

  generate
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_hold_port
      localparam [`MAR_SET_W-1:0] OWN_PORT = (p == `MAR_PORT_LOCAL) ? {`MAR_SET_W{1'b0}} : (`MAR_SET_W'(1) << p);

      for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_hold_vc
        localparam J = p * `MAR_NUM_VC + v;

        wire [              1:0] state;
        wire [`MAR_CREDIT_W-1:0] count;
        wire [  `MAR_SLOT_W-1:0] read_pointer;
        wire [  `MAR_SLOT_W-1:0] write_pointer;
        wire [  `MAR_SLOT_W-1:0] last_pointer;
        wire [  DEPTH-1:0] head_bits;
        wire [  DEPTH-1:0] tail_bits;
        wire [   `MAR_PORTS-1:0] out_port;
        wire [   `MAR_SET_W-1:0] front_set;
        wire                     front_head;
        wire                     front_tail;
        wire [  DEPTH-1:0] occupied;
        wire [   `MAR_PORTS-1:0] route_port;
        wire [   `MAR_PORTS-1:0] sa_port;

        assign state = dut.g_in[p].u_in.g_vc[v].state_reg;
        assign count = dut.g_in[p].u_in.g_vc[v].count_reg;
        assign read_pointer = dut.g_in[p].u_in.g_vc[v].read_pointer_reg;
        assign write_pointer = dut.g_in[p].u_in.g_vc[v].write_pointer_reg;
        assign head_bits = dut.g_in[p].u_in.g_vc[v].head_bits_reg;
        assign tail_bits = dut.g_in[p].u_in.g_vc[v].tail_bits_reg;
        assign out_port = dut.g_in[p].u_in.g_vc[v].out_port_reg;
        assign front_set = dut.g_in[p].u_in.g_vc[v].front_set_reg;
        assign front_head = dut.g_in[p].u_in.g_vc[v].front_head_reg;
        assign front_tail = dut.g_in[p].u_in.g_vc[v].front_tail_reg;
        assign route_port = dut.route_port[J*`MAR_PORTS+:`MAR_PORTS];
        assign sa_port = dut.sa_port[J*`MAR_PORTS+:`MAR_PORTS];
        assign last_pointer = (write_pointer == {`MAR_SLOT_W{1'b0}}) ? DEPTH - 1 : write_pointer - 1'b1;

        // Mark the slots between the read and write pointers
        for (j = 0; j < DEPTH; j = j + 1) begin : g_slot
          wire [`MAR_SLOT_W:0] distance;
          wire [`MAR_SET_W-1:0] slot_set;

          assign distance = (j >= read_pointer) ? j - read_pointer : j + DEPTH - read_pointer;
          assign occupied[j] = distance < count;
          assign slot_set = dut.g_in[p].u_in.g_vc[v].fields_reg[j][`MAR_SET_W-1:0];

          always @(posedge clk) begin
            if (rst_n) begin
              assert (!occupied[j] || !head_bits[j] || legal_set(slot_set, OWN_PORT));
              assert (!occupied[j] || (last_pointer == j) || (head_bits[(j+1)%DEPTH] == tail_bits[j]));
            end
          end
        end

        always @(posedge clk) begin
          if (rst_n) begin
            assert (count <= DEPTH);
            assert (up_credit_reg[J] <= DEPTH);
            assert (down_held_reg[J] <= DEPTH);
            assert (dut.credit_reg[J] <= DEPTH);
            assert (read_pointer < DEPTH);
            assert (write_pointer < DEPTH);
            assert (write_pointer == ((read_pointer + count >= DEPTH) ? read_pointer + count - DEPTH : read_pointer + count));
            assert (state != 2'd3);
            assert (state != 2'd0 || (count == 0 && !open_reg[J]));
            assert (state != 2'd1 || (count != 0 && front_head && legal_set(front_set, OWN_PORT)));
            assert (state != 2'd2 || (at_most_one(out_port) && ((out_port & OWN_PORT) == {`MAR_PORTS{1'b0}}) && out_port != 0));
            assert (count == 0 || (front_head == head_bits[read_pointer] && front_tail == tail_bits[read_pointer]
                && front_set == dut.g_in[p].u_in.g_vc[v].fields_reg[read_pointer][`MAR_SET_W-1:0]));
            assert (count == 0 || (open_reg[J] == !tail_bits[last_pointer]));
            assert (count != 0 || (open_reg[J] == (state == 2'd2)));

            // Meet the input assumptions of the allocator proofs
            assert (!dut.vc_routing[J] || (route_port != {`MAR_PORTS{1'b0}} && at_most_one(route_port)
                && ((route_port & OWN_PORT) == {`MAR_PORTS{1'b0}})));
            assert (!dut.sa_request[J] || (sa_port != {`MAR_PORTS{1'b0}} && at_most_one(sa_port)));
          end
        end

`ifdef ORDER
        // Tie the tags of buffered flits to the watched sequence
        for (j = 0; j < DEPTH; j = j + 1) begin : g_tag
          wire [`MAR_FLIT_W-1:0] row;
          wire [`MAR_SLOT_W:0] distance;
          wire watched;

          assign row = dut.g_in[p].u_in.u_buffer.u_model.memory[v*(1<<`MAR_SLOT_W)+j];
          assign distance = (j >= read_pointer) ? j - read_pointer : j + DEPTH - read_pointer;
          assign watched = (watch_port_reg == p) && (watch_vc_reg == v);

          always @(posedge clk) begin
            if (rst_n && occupied[j]) begin
              assert (row[WATCH_BIT] == watched);
              assert (!watched || (row[SEQ_LSB+:SEQ_W] == seen_seq_reg + granted_reg[0] + granted_reg[1] + distance));
            end
          end
        end
`endif
      end
    end
  endgenerate
`endif

`ifdef INVARIANTS
  // Keep every link clean, in step and out of replay
  generate
    for (p = 1; p < `MAR_PORTS; p = p + 1) begin : g_hold_link
      localparam [`MAR_SET_W-1:0] OWN_PORT = `MAR_SET_W'(1) << p;

      wire [`MAR_LINK_SEQ_W-1:0] in_unacked;
      wire [`MAR_LINK_SEQ_W-1:0] out_unacked;

      wire [`MAR_RCODE_K-1:0] in_reverse_fields;
      wire [  `MAR_RCODE_R:0] in_reverse_check;
      wire [`MAR_RCODE_K-1:0] out_reverse_fields;
      wire [  `MAR_RCODE_R:0] out_reverse_check;

      assign in_unacked = g_peer[p].u_tx.next_seq_reg - g_peer[p].u_tx.ack_seq_reg;
      assign out_unacked = dut.g_link[p].u_tx.next_seq_reg - dut.g_link[p].u_tx.ack_seq_reg;

      // Tie each link word register to the flit of its link cycle, as a clean codeword
      wire [`MAR_FWD_W-1:0] in_word;
      wire [`MAR_FWD_W-1:0] out_word;
      wire [`MAR_CCODE_R:0] in_control_check;
      wire [`MAR_DCODE_R:0] in_data_check;
      wire [`MAR_CCODE_R:0] out_control_check;
      wire [`MAR_DCODE_R:0] out_data_check;
      wire out_valid;

      assign in_word = g_peer[p].u_tx.link_word_reg;
      assign out_word = dut.g_link[p].u_tx.link_word_reg;
      assign out_valid = dut.g_link[p].u_tx.flit_valid_reg;

      mar_ecc_enc #(
          .DATA_W (`MAR_CCODE_K),
          .CHECK_W(`MAR_CCODE_R + 1)
      ) u_in_control (
          .data (in_word[`MAR_CCODE_DATA]),
          .check(in_control_check)
      );

      mar_ecc_enc #(
          .DATA_W (`MAR_DCODE_K),
          .CHECK_W(`MAR_DCODE_R + 1)
      ) u_in_data (
          .data (in_word[`MAR_DCODE_DATA]),
          .check(in_data_check)
      );

      mar_ecc_enc #(
          .DATA_W (`MAR_CCODE_K),
          .CHECK_W(`MAR_CCODE_R + 1)
      ) u_out_control (
          .data (out_word[`MAR_CCODE_DATA]),
          .check(out_control_check)
      );

      mar_ecc_enc #(
          .DATA_W (`MAR_DCODE_K),
          .CHECK_W(`MAR_DCODE_R + 1)
      ) u_out_data (
          .data (out_word[`MAR_DCODE_DATA]),
          .check(out_data_check)
      );

      always @(posedge clk) begin
        if (rst_n) begin
          assert (g_peer[p].u_tx.flit_valid_reg == enter_valid[p]);
          assert (in_word[`MAR_FWD_CCHK] == in_control_check);
          assert (in_word[`MAR_FWD_DCHK] == in_data_check);
          assert (in_word[`MAR_FWD_SEQ] == g_peer[p].u_tx.next_seq_reg);
          assert (in_word[`MAR_FWD_VALID] == enter_valid[p]);
          if (enter_valid[p]) begin
            assert (in_word[`MAR_FWD_VC] == enter_vc[p*`MAR_VC_W+:`MAR_VC_W]);
            assert (in_word[`MAR_FWD_HEAD] == enter_head[p]);
            assert (in_word[`MAR_FWD_TAIL] == enter_tail[p]);
            assert (in_word[`MAR_FWD_PAYLOAD] == in_data[p*`MAR_FLIT_W+:`MAR_FLIT_W]);
          end

          assert (out_word[`MAR_FWD_CCHK] == out_control_check);
          assert (out_word[`MAR_FWD_DCHK] == out_data_check);
          assert (out_word[`MAR_FWD_SEQ] == dut.g_link[p].u_tx.next_seq_reg);
          assert (out_word[`MAR_FWD_VALID] == out_valid);
          if (!out_valid) begin
            assert (out_word[`MAR_FWD_VC] == {`MAR_VC_W{1'b0}});
            assert (!out_word[`MAR_FWD_HEAD] && !out_word[`MAR_FWD_TAIL]);
            assert (out_word[`MAR_FWD_PAYLOAD] == {`MAR_FLIT_W{1'b0}});
          end
        end
      end

      // Encode each reverse word register from the receiver state it must carry
      assign in_reverse_fields = {
        dut.g_link[p].u_rx.reverse_reg[`MAR_REV_CONG],
        dut.g_link[p].u_rx.rq_reg,
        dut.g_link[p].u_rx.expected_reg,
        dut.g_link[p].u_rx.credit_count_reg
      };
      assign out_reverse_fields = {
        g_peer[p].u_rx.reverse_reg[`MAR_REV_CONG],
        g_peer[p].u_rx.rq_reg,
        g_peer[p].u_rx.expected_reg,
        g_peer[p].u_rx.credit_count_reg
      };

      mar_ecc_enc #(
          .DATA_W (`MAR_RCODE_K),
          .CHECK_W(`MAR_RCODE_R + 1)
      ) u_in_reverse_enc (
          .data (in_reverse_fields),
          .check(in_reverse_check)
      );

      mar_ecc_enc #(
          .DATA_W (`MAR_RCODE_K),
          .CHECK_W(`MAR_RCODE_R + 1)
      ) u_out_reverse_enc (
          .data (out_reverse_fields),
          .check(out_reverse_check)
      );

      always @(posedge clk) begin
        if (rst_n) begin
          assert (g_peer[p].u_tx.next_seq_reg == dut.g_link[p].u_rx.expected_reg);
          assert (in_unacked <= 1);
          assert (g_peer[p].u_tx.served_rq_reg == dut.g_link[p].u_rx.rq_reg);
          assert (!g_peer[p].u_tx.replay_reg && !g_peer[p].u_tx.rewind_reg);
          assert (!g_peer[p].u_tx.inject_armed_reg && g_peer[p].u_tx.ready_reg);
          assert (!dut.g_link[p].u_rx.waiting_reg && !dut.g_link[p].u_rx.failed_reg);
          assert (dut.g_link[p].u_rx.requests_reg == 0);
          assert (dut.g_link[p].u_rx.reverse_reg == {in_reverse_check, in_reverse_fields});

          assert (dut.g_link[p].u_tx.next_seq_reg == g_peer[p].u_rx.expected_reg);
          assert (out_unacked <= 1);
          assert (dut.g_link[p].u_tx.served_rq_reg == g_peer[p].u_rx.rq_reg);
          assert (!dut.g_link[p].u_tx.replay_reg && !dut.g_link[p].u_tx.rewind_reg);
          assert (!dut.g_link[p].u_tx.inject_armed_reg && dut.g_link[p].u_tx.ready_reg);
          assert (!g_peer[p].u_rx.waiting_reg && !g_peer[p].u_rx.failed_reg);
          assert (g_peer[p].u_rx.requests_reg == 0);
          assert (g_peer[p].u_rx.reverse_reg == {out_reverse_check, out_reverse_fields});
        end
      end

      // Keep the flits granted upstream legal and their packets contiguous
      for (j = 0; j < 2; j = j + 1) begin : g_stage
        always @(posedge clk) begin
          if (rst_n && g_peer[p].valid_reg[j] && g_peer[p].head_reg[j]) begin
            assert (legal_set(g_peer[p].set_reg[j], OWN_PORT));
            assert (g_peer[p].mode_reg[j] != 2'd3);
          end
        end
      end

      for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_stage_vc
        localparam J = p * `MAR_NUM_VC + v;

        wire older;
        wire newer;
        wire open_older;
        wire open_newer;

        assign older = g_peer[p].valid_reg[1] && (g_peer[p].vc_reg[1] == v);
        assign newer = g_peer[p].valid_reg[0] && (g_peer[p].vc_reg[0] == v);
        assign open_older = older ? !g_peer[p].tail_reg[1] : open_reg[J];
        assign open_newer = newer ? !g_peer[p].tail_reg[0] : open_older;

        always @(posedge clk) begin
          if (rst_n) begin
            assert (!older || (g_peer[p].head_reg[1] != open_reg[J]));
            assert (!newer || (g_peer[p].head_reg[0] != open_older));
            assert (granted_open_reg[J] == open_newer);
          end
        end
      end
    end
  endgenerate

  // Keep the values taken during reset in their ranges
  always @(posedge clk) begin
    if (rst_n) begin
      assert (node_x_reg < 3'd6);
      assert (node_y_reg < 3'd6);
      assert (threshold_reg <= `MAR_THRESH_MAX);
      assert (watch_port_reg < `MAR_PORTS);
    end
  end
`endif

`ifdef ORDER
  // Tie the read register of every buffer and the crossbar setting to the watched grant
  generate
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_hold_read
      wire [`MAR_FLIT_W-1:0] read_row;
      wire [`MAR_PORTS-1:0] read_by;

      assign read_row = dut.g_in[p].u_in.u_buffer.u_model.read_data;
      for (j = 0; j < `MAR_PORTS; j = j + 1) begin : g_output
        assign read_by[j] = dut.u_swa.xbar_select_reg[j*`MAR_PORTS+p];
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (at_most_one(read_by));
          assert (at_most_one(dut.u_swa.xbar_select_reg[p*`MAR_PORTS+:`MAR_PORTS]));
          assert (!dut.u_swa.xbar_select_reg[p*`MAR_PORTS+p] || (p == `MAR_PORT_LOCAL));
          assert (dut.u_swa.xbar_valid_reg[p] == (|dut.u_swa.xbar_select_reg[p*`MAR_PORTS+:`MAR_PORTS]));
          assert (!(granted_reg[0] && (watch_port_reg == p)) || (|read_by));
          if (|read_by) begin
            assert (read_row[WATCH_BIT] == (granted_reg[0] && (watch_port_reg == p)));
            assert (!read_row[WATCH_BIT] || (read_row[SEQ_LSB+:SEQ_W] == seen_seq_reg + granted_reg[1]));
          end
        end
      end
    end
  endgenerate
`endif

  // Watched flits leave once each, in order, two cycles after their grant
  reg [SEQ_W-1:0] out_seq;
  wire [SEQ_W-1:0] seq_outstanding = sent_seq_reg - seen_seq_reg;
  integer o;

  always @(*) begin
    out_seq = {SEQ_W{1'b0}};
    for (o = 0; o < `MAR_PORTS; o = o + 1) begin
      if (watched_out[o]) begin
        out_seq = out_seq | m_flit_data[o*`MAR_FLIT_W+SEQ_LSB+:SEQ_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ORDER
      assert (at_most_one(watched_out));
      assert ((|watched_out) == granted_reg[1]);
      assert (!(|watched_out) || (out_seq == seen_seq_reg));
      assert (seq_outstanding == {1'b0, watch_count} + granted_reg[0] + granted_reg[1]);
`endif
    end
  end

`ifdef COVER
  // Remember an empty credit counter, to see a credit come back to it
  reg emptied_reg = 1'b0;

  always @(posedge clk) begin
    if (checking_reg && (dut.credit_reg[8] == 0)) begin
      emptied_reg <= 1'b1;
    end
  end

  // Show a watched flit leaving, an empty credit counter and a fully held output
  always @(posedge clk) begin
    if (checking_reg) begin
      cover (|watched_out && m_flit_tail[0]);
      cover (dut.credit_reg[8] == 0);
      cover (&dut.u_vca.busy_reg[11:8]);
      cover (dut.vc_count[4*`MAR_CREDIT_W+:`MAR_CREDIT_W] == DEPTH);
      cover (emptied_reg && (dut.credit_reg[8] != 0));
    end
  end
`endif

endmodule

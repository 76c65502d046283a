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
  reg [ `MAR_COORD_W-1:0] node_x_reg;
  reg [ `MAR_COORD_W-1:0] node_y_reg;
  reg [`MAR_THRESH_W-1:0] threshold_reg;
  reg [  `MAR_PORT_W-1:0] watch_port_reg;
  reg [    `MAR_VC_W-1:0] watch_vc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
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
  wire [ `MAR_DIRS*`MAR_CONG_W-1:0] s_congestion;
  wire [            `MAR_PORTS-1:0] m_flit_valid;
  wire [  `MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc;
  wire [            `MAR_PORTS-1:0] m_flit_head;
  wire [            `MAR_PORTS-1:0] m_flit_tail;
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data;
  reg  [`MAR_PORTS*`MAR_FLIT_W-1:0] in_data;

  mar_router dut (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x_reg),
      .node_y(node_y_reg),
      .cfg_threshold(threshold_reg),
      .s_flit_valid(in_valid),
      .s_flit_vc(in_vc),
      .s_flit_head(in_head),
      .s_flit_tail(in_tail),
      .s_flit_data(in_data),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc(s_credit_vc),
      .s_congestion(s_congestion),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .m_credit_valid(ret_valid),
      .m_credit_vc(ret_vc),
      .m_congestion(ret_congestion)
  );

  // Upstream senders and downstream receivers
  reg [COUNT_W-1:0] up_credit_reg[0:VCS-1];
  reg [COUNT_W-1:0] down_held_reg[0:VCS-1];
  reg [VCS-1:0] open_reg;
  reg [SEQ_W-1:0] sent_seq_reg;
  reg [SEQ_W-1:0] seen_seq_reg;
  reg [1:0] granted_reg;

  wire [VCS-1:0] flit_in;
  wire [VCS-1:0] credit_out;
  wire [VCS-1:0] flit_out;
  wire [VCS-1:0] credit_in;
  wire [`MAR_PORTS-1:0] watched_in;
  wire [`MAR_PORTS-1:0] watched_out;
  wire watch_grant;

  genvar p;
  genvar v;
  genvar j;
  generate
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_port
      wire [  `MAR_VC_W-1:0] vc;
      wire [ `MAR_SET_W-1:0] set;
      wire [ `MAR_SET_W-1:0] own_port;
      wire [`MAR_FLIT_W-1:0] out_data;

      assign vc = in_vc[p*`MAR_VC_W+:`MAR_VC_W];
      assign set = in_set[p*`MAR_SET_W+:`MAR_SET_W];
      assign own_port = (p == `MAR_PORT_LOCAL) ? {`MAR_SET_W{1'b0}} : (`MAR_SET_W'(1) << p);
      assign out_data = m_flit_data[p*`MAR_FLIT_W+:`MAR_FLIT_W];
      assign watched_in[p] = (watch_port_reg == p) && (vc == watch_vc_reg);
      assign watched_out[p] = m_flit_valid[p] && out_data[WATCH_BIT];

      // Build the flit from its router fields and the watch tag
      reg [`MAR_FLIT_W-1:0] flit;

      always @(*) begin
        flit = {`MAR_FLIT_W{1'b0}};
        flit[`MAR_RT_SET] = set;
        flit[`MAR_RT_MODE] = in_mode[p*`MAR_MODE_W+:`MAR_MODE_W];
        flit[`MAR_RT_STRICT] = in_strict[p];
        flit[`MAR_RT_PATH] = in_path[p];
        flit[`MAR_RT_PRIO] = in_prio[p];
        flit[WATCH_BIT] = watched_in[p];
        flit[SEQ_LSB+:SEQ_W] = watched_in[p] ? sent_seq_reg : {SEQ_W{1'b0}};
        in_data[p*`MAR_FLIT_W+:`MAR_FLIT_W] = flit;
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

        assign flit_in[J] = in_valid[p] && (vc == v);
        assign credit_out[J] = s_credit_valid[p] && (s_credit_vc[p*`MAR_VC_W+:`MAR_VC_W] == v);
        assign flit_out[J] = m_flit_valid[p] && (m_flit_vc[p*`MAR_VC_W+:`MAR_VC_W] == v);
        assign credit_in[J] = ret_valid[p] && (ret_vc[p*`MAR_VC_W+:`MAR_VC_W] == v);

        // Send only on a credit, one packet at a time per VC
        always @(*) begin
          if (flit_in[J]) begin
            assume (up_credit_reg[J] != {COUNT_W{1'b0}});
            assume (in_head[p] != open_reg[J]);
          end
          if (credit_in[J]) begin
            assume (down_held_reg[J] != {COUNT_W{1'b0}});
          end
        end

        // Count credits at both ends
        always @(posedge clk) begin
          if (!rst_n) begin
            up_credit_reg[J] <= DEPTH;
            down_held_reg[J] <= {COUNT_W{1'b0}};
            open_reg[J] <= 1'b0;
          end else begin
            up_credit_reg[J] <= up_credit_reg[J] - flit_in[J] + credit_out[J];
            down_held_reg[J] <= down_held_reg[J] + flit_out[J] - credit_in[J];
            if (flit_in[J]) begin
              open_reg[J] <= !in_tail[p];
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
      if (|(in_valid & watched_in)) begin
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

      // Input VCs that own this output VC
      for (v = 0; v < VCS; v = v + 1) begin : g_holder
        assign holder[v] = dut.vc_active[v] && dut.vc_out_port[v*`MAR_PORTS+OUT_PORT]
            && (((v >> 1) & 1) == ((OUT_VC >> 1) & 1)) && (dut.sa_lane[v] == (OUT_VC & 1));
      end

      assign in_flight = (dut.u_swa.xbar_valid_reg[OUT_PORT] && (dut.u_swa.xbar_vc_reg[OUT_PORT*`MAR_VC_W+:`MAR_VC_W] == OUT_VC))
          + (dut.u_swa.flit_valid_reg[OUT_PORT] && (dut.u_swa.flit_vc_reg[OUT_PORT*`MAR_VC_W+:`MAR_VC_W] == OUT_VC));
      assign buffered = {1'b0, dut.vc_count[j*`MAR_CREDIT_W+:`MAR_CREDIT_W]};

      always @(posedge clk) begin
        if (rst_n) begin
`ifdef INVARIANTS
          assert (busy[j] == (|holder));
          assert (at_most_one(holder));
          assert (!dut.sent_vc[j] || busy[j] || dut.u_vca.allocated[j]);
`endif
`ifdef CREDIT
          assert ({1'b0, dut.credit_reg[j]} + in_flight + down_held_reg[j] == DEPTH);
          assert (up_credit_reg[j] + buffered + credit_out[j] == DEPTH);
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

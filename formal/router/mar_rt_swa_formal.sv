// Switch allocator proof harness

`include "mar_defs.vh"

module mar_rt_swa_formal (
    input wire clk,

    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_request,
    input wire [         `MAR_PORTS*`MAR_NUM_VC*3-1:0] sa_rank,
    input wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_lane,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_head,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_tail,

    input wire [1:0] shared_key,
    input wire [4:0] start_watch_vc
);

  localparam VCS = `MAR_PORTS * `MAR_NUM_VC;

  function automatic at_most_one(input [31:0] bits);
    at_most_one = (bits & (bits - 1)) == 32'd0;
  endfunction

  // Reset in the first cycle only
  reg  started_reg = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  assign rst_n = started_reg;

  wire [VCS-1:0] sa_grant;
  wire [VCS-1:0] sent_vc;
  wire [VCS-1:0] release_vc;
  wire [`MAR_PORTS*`MAR_STRB_W-1:0] out_fields;
  wire [`MAR_PORTS-1:0] m_flit_valid;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc;
  wire [`MAR_PORTS-1:0] m_flit_head;
  wire [`MAR_PORTS-1:0] m_flit_tail;
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data;

  mar_rt_swa #(
      .RANK_W(3)
  ) dut (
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
      .read_data({(`MAR_PORTS * `MAR_FLIT_W) {1'b0}}),
      .next_set({(`MAR_PORTS * `MAR_SET_W) {1'b0}}),
      .out_fields(out_fields),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data)
  );

  genvar i;
  genvar p;
  genvar o;
  generate

    // Request exactly one output per VC
    for (i = 0; i < VCS; i = i + 1) begin : g_vc
      wire [`MAR_PORTS-1:0] port;

      assign port = sa_port[i*`MAR_PORTS+:`MAR_PORTS];

      always @(*) begin
        if (sa_request[i]) begin
          assume (port != {`MAR_PORTS{1'b0}});
          assume (at_most_one(port));
        end
      end

      // Check a grant answers a request that holds or wins a VC
      always @(posedge clk) begin
        if (rst_n) begin
          assert (!sa_grant[i] || sa_request[i]);
          assert (!sa_grant[i] || vc_active[i] || vca_grant[i]);
        end
      end
    end

    // Check one input per output and one output per input
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_port
      wire [`MAR_PORTS-1:0] won_at;

      for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_column
        assign won_at[o] = dut.out_select[o*`MAR_PORTS+p] && dut.used[p];
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (at_most_one(dut.out_select[p*`MAR_PORTS+:`MAR_PORTS]));
          assert (at_most_one(won_at));
          assert (at_most_one(sa_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC]));
          assert (at_most_one(sent_vc[p*`MAR_NUM_VC+:`MAR_NUM_VC]));
        end
      end
    end
  endgenerate

`ifdef WAIT
  localparam [5:0] WAIT_MAX = (`MAR_PORTS - 1) * `MAR_NUM_VC * (`MAR_NUM_VC + 1) / 2 + `MAR_NUM_VC - 1;

  // Watch one input VC, chosen during reset
  reg [4:0] watch_reg;
  reg [5:0] wait_reg;
  reg [VCS-1:0] waiting_reg;
  reg [VCS*`MAR_PORTS-1:0] port_reg;
  reg [VCS-1:0] lane_reg;
  reg last_valid_reg;
  reg [1:0] last_choice_reg;
  reg watch_request;
  reg watch_granted;
  reg [2:0] watch_port;
  reg [1:0] watch_vc;
  reg [3:0] input_mask;
  reg [3:0] choice_now;
  reg used_now;
  reg last_waiting;
  reg [`MAR_PORTS-1:0] last_port;
  reg [4:0] output_mask;
  reg [1:0] watch_position;
  reg [1:0] last_position;
  reg [2:0] output_ahead;
  reg [5:0] remaining;
  wire [3:0] input_mask_at[0:`MAR_PORTS-1];
  wire [4:0] output_mask_at[0:`MAR_PORTS-1];
  integer port_index;
  integer vc_index;

  // Count the requests that round robin can still serve before one index
  function automatic [2:0] ahead(input [4:0] rr_mask, input [2:0] index, input [2:0] size);
    integer n;
    begin
      ahead = 3'd0;
      for (n = 0; n < 5; n = n + 1) begin
        if ((n < size) && (rr_mask[index] ? (rr_mask[n] && (n < index)) : (rr_mask[n] || (n < index)))) begin
          ahead = ahead + 1'b1;
        end
      end
    end
  endfunction

  // Find the longest further wait when round robin at the input has this many VCs ahead.
  // Each VC from the watched one down to the first can be chosen in turn, each displacing
  // the last, and each chosen VC waits behind the other four inputs at its output.
  function automatic [5:0] fresh_wait(input [1:0] vcs_ahead);
    fresh_wait = (`MAR_PORTS - 1) * (vcs_ahead + 1) * (vcs_ahead + 2) / 2 + vcs_ahead;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= start_watch_vc;
    end
  end

  always @(*) begin
    assume (start_watch_vc < VCS);
  end

  // Keep a waiting request until its grant, as the input port does
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {VCS{1'b0}};
    end else begin
      waiting_reg <= sa_request & vc_active & ~sa_grant;
    end
    port_reg <= sa_port;
    lane_reg <= sa_lane;
  end

  generate
    for (i = 0; i < VCS; i = i + 1) begin : g_wait
      localparam IN_PORT = i / `MAR_NUM_VC;

      always @(*) begin
        assume (sa_rank[i*3+:3] == {vc_active[i], shared_key});
        assume (!(vc_active[i] && vca_grant[i]));
        if (sa_request[i] && (IN_PORT != `MAR_PORT_LOCAL)) begin
          assume (!sa_port[i*`MAR_PORTS+IN_PORT]);
        end
        if (rst_n && waiting_reg[i]) begin
          assume (sa_request[i] && vc_active[i]);
          assume (sa_port[i*`MAR_PORTS+:`MAR_PORTS] == port_reg[i*`MAR_PORTS+:`MAR_PORTS]);
          assume (sa_lane[i] == lane_reg[i]);
        end
      end
    end

    // Check every round-robin mask covers the requests above one index
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_mask
      assign input_mask_at[p] = dut.g_input[p].u_arb.u_rr.mask_reg;
      assign output_mask_at[p] = dut.g_output[p].u_arb.u_rr.mask_reg;

      always @(posedge clk) begin
        if (rst_n) begin
          assert ((input_mask_at[p] & ~(input_mask_at[p] >> 1)) == (input_mask_at[p] & 4'b1000));
          assert ((output_mask_at[p] & ~(output_mask_at[p] >> 1)) == (output_mask_at[p] & 5'b10000));
        end
      end
    end
  endgenerate

  // Select the watched request, its input arbiter and the output of the last choice
  always @(*) begin
    watch_port = watch_reg[4:2];
    watch_vc = watch_reg[1:0];
    watch_request = 1'b0;
    watch_granted = 1'b0;
    last_waiting = 1'b0;
    last_port = {`MAR_PORTS{1'b0}};
    input_mask = 4'd0;
    choice_now = 4'd0;
    used_now = 1'b0;
    output_mask = 5'd0;
    for (vc_index = 0; vc_index < VCS; vc_index = vc_index + 1) begin
      if (watch_reg == vc_index) begin
        watch_request = sa_request[vc_index] && vc_active[vc_index];
        watch_granted = sa_grant[vc_index];
      end
      if ((watch_port == vc_index / `MAR_NUM_VC) && (last_choice_reg == vc_index % `MAR_NUM_VC)) begin
        last_waiting = waiting_reg[vc_index];
        last_port = port_reg[vc_index*`MAR_PORTS+:`MAR_PORTS];
      end
    end
    for (port_index = 0; port_index < `MAR_PORTS; port_index = port_index + 1) begin
      if (watch_port == port_index) begin
        input_mask = input_mask_at[port_index];
        choice_now = dut.in_grant[port_index*`MAR_NUM_VC+:`MAR_NUM_VC];
        used_now = dut.used[port_index];
      end
      if (last_port[port_index]) begin
        output_mask = output_mask_at[port_index];
      end
    end
  end

  // Bound the further wait from the arbiter state
  always @(*) begin
    watch_position = ahead({1'b0, input_mask}, {1'b0, watch_vc}, 3'd4);
    last_position = ahead({1'b0, input_mask}, {1'b0, last_choice_reg}, 3'd4);
    output_ahead = ahead(output_mask, watch_port, 3'd5);
    if (!last_valid_reg) begin
      remaining = fresh_wait(watch_position);
    end else if (watch_position == 2'd0) begin
      remaining = {3'd0, output_ahead};
    end else begin
      remaining = output_ahead + (`MAR_PORTS - 1) * last_position + 1'b1 + fresh_wait(watch_position - 1'b1);
    end
  end

  // Count the cycles that the watched request waits, and keep the choice it waits behind
  always @(posedge clk) begin
    if (!rst_n || !watch_request || watch_granted) begin
      wait_reg <= 6'd0;
      last_valid_reg <= 1'b0;
    end else begin
      wait_reg <= wait_reg + 1'b1;
      last_valid_reg <= !used_now;
    end
    last_choice_reg <= choice_now[3] ? 2'd3 : choice_now[2] ? 2'd2 : choice_now[1] ? 2'd1 : 2'd0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (watch_reg < VCS);
      if (last_valid_reg) begin
        assert (last_waiting);
        assert (last_position <= watch_position);
        assert (waiting_reg[watch_reg]);
      end
      if (wait_reg != 6'd0) begin
        assert (waiting_reg[watch_reg]);
      end
      assert ({1'b0, wait_reg} + {1'b0, remaining} <= {1'b0, WAIT_MAX});
      assert (wait_reg <= WAIT_MAX);
    end
  end
`endif

endmodule

// Input port release proof harness

`include "mar_defs.vh"

module mar_rt_in_formal (
    input wire clk,

    input wire                  send,
    input wire [           3:0] send_length,
    input wire [`MAR_PORTS-1:0] send_port,
    input wire                  send_lane,
    input wire                  spec_ready_in,
    input wire                  vca_grant_in,
    input wire                  sa_grant_in,
    input wire                  credit_return,

    input wire [    `MAR_VC_W-1:0] start_watch_vc,
    input wire [`MAR_CREDIT_W-1:0] start_outstanding,
    input wire [`MAR_VC_DEPTH*4-1:0] start_ages
);

  localparam AGE_W = 4;
  localparam DEPTH = `MAR_VC_DEPTH;

  // Take a credit back on the wire within 8 cycles of its flit's switch grant, an upstream
  // that holds a credit for an open packet idle for at most 8 cycles, and the switch wait
  // that swa_wait proves.
  localparam [AGE_W-1:0] CREDIT_BOUND = 4'd8;
  localparam [AGE_W-1:0] UPSTREAM_BOUND = 4'd8;
  localparam [5:0] SWITCH_WAIT_MAX = 6'd43;

  // Bound the cycles between two flits of the held packet, and the cycles it holds its VC
  localparam [7:0] GAP_MAX = UPSTREAM_BOUND + 1 + SWITCH_WAIT_MAX;
  localparam [8:0] HOLD_MAX = (`MAR_PKT_FLITS + 1) * (GAP_MAX + 1);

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

  // Take the watched VC during reset and keep it
  reg [`MAR_VC_W-1:0] watch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= start_watch_vc;
    end
  end

  wire [`MAR_NUM_VC-1:0] watch_bit;

  assign watch_bit = 4'b0001 << watch_reg;

  // Send the packets of the watched VC from upstream
  reg [`MAR_CREDIT_W-1:0] up_credit_reg;
  reg open_reg;
  reg [3:0] left_reg;
  reg [AGE_W-1:0] up_idle_reg;
  reg [3:0] up_index_reg;
  wire [3:0] flit_index;
  wire s_flit_valid;
  wire s_flit_head;
  wire s_flit_tail;
  wire s_credit_valid;
  wire [`MAR_VC_W-1:0] s_credit_vc;
  wire credit_back;

  assign s_flit_valid = rst_n && send;
  assign s_flit_head = !open_reg;
  assign s_flit_tail = open_reg ? (left_reg == 4'd1) : (send_length == 4'd0);
  assign credit_back = s_credit_valid && (s_credit_vc == watch_reg);
  assign flit_index = open_reg ? up_index_reg : 4'd0;

  always @(*) begin
    assume (send_length <= `MAR_PKT_FLITS);
    if (send) begin
      assume (up_credit_reg != {`MAR_CREDIT_W{1'b0}});
    end
    if (rst_n && open_reg && (up_credit_reg != {`MAR_CREDIT_W{1'b0}}) && (up_idle_reg == UPSTREAM_BOUND)) begin
      assume (send);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      up_credit_reg <= DEPTH;
      open_reg <= 1'b0;
      left_reg <= 4'd0;
      up_idle_reg <= {AGE_W{1'b0}};
      up_index_reg <= 4'd0;
    end else begin
      up_credit_reg <= up_credit_reg - s_flit_valid + credit_back;
      if (s_flit_valid) begin
        open_reg <= !s_flit_tail;
        left_reg <= open_reg ? left_reg - 1'b1 : send_length;
        up_index_reg <= s_flit_tail ? 4'd0 : flit_index + 1'b1;
      end
      if (open_reg && (up_credit_reg != {`MAR_CREDIT_W{1'b0}}) && !send) begin
        up_idle_reg <= up_idle_reg + 1'b1;
      end else begin
        up_idle_reg <= {AGE_W{1'b0}};
      end
    end
  end

  // Drive the input port with the flit data cleared
  wire [`MAR_PORTS*`MAR_NUM_VC-1:0] credit_ok;
  wire [`MAR_NUM_VC*`MAR_PORTS-1:0] route_port;
  wire [`MAR_NUM_VC-1:0] cand_lane;
  wire [`MAR_NUM_VC-1:0] spec_ready;
  wire [`MAR_NUM_VC-1:0] vca_grant;
  wire [`MAR_NUM_VC-1:0] sa_grant;
  wire [`MAR_NUM_VC-1:0] vc_routing;
  wire [`MAR_NUM_VC-1:0] vc_active;
  wire [`MAR_NUM_VC-1:0] front_head;
  wire [`MAR_NUM_VC-1:0] front_tail;
  wire [`MAR_NUM_VC-1:0] sa_request;
  wire [`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port;
  wire [`MAR_NUM_VC-1:0] sa_lane;
  wire watch_routing;
  wire watch_active;
  wire watch_request;
  wire watch_front_tail;
  wire sent;
  reg [`MAR_CREDIT_W-1:0] outstanding_reg;

  assign route_port = {`MAR_NUM_VC{send_port}};
  assign cand_lane = {`MAR_NUM_VC{send_lane}};
  assign spec_ready = watch_bit & {`MAR_NUM_VC{spec_ready_in}};
  assign vca_grant = watch_bit & {`MAR_NUM_VC{vca_grant_in}};
  assign sa_grant = watch_bit & {`MAR_NUM_VC{sa_grant_in}};
  assign credit_ok = {(`MAR_PORTS * `MAR_NUM_VC) {outstanding_reg != DEPTH}};

  mar_rt_in #(
      .RANK_W(6)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mesh_time({`MAR_CYCLE_W{1'b0}}),
      .node_x({`MAR_COORD_W{1'b0}}),
      .node_y({`MAR_COORD_W{1'b0}}),
      .s_flit_valid(s_flit_valid),
      .s_flit_vc(watch_reg),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data({`MAR_FLIT_W{1'b0}}),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc(s_credit_vc),
      .credit_ok(credit_ok),
      .route_port(route_port),
      .cand_lane(cand_lane),
      .spec_ready(spec_ready),
      .vca_grant(vca_grant),
      .sa_grant(sa_grant),
      .vc_routing(vc_routing),
      .vc_active(vc_active),
      .vc_count(),
      .front_count(),
      .vc_out_port(),
      .front_set(),
      .front_mode(),
      .front_strict(),
      .front_path(),
      .front_straight(),
      .front_head(front_head),
      .front_tail(front_tail),
      .sa_request(sa_request),
      .sa_rank(),
      .sa_port(sa_port),
      .sa_lane(sa_lane),
      .read_data()
  );

  assign watch_routing = |(vc_routing & watch_bit);
  assign watch_active = |(vc_active & watch_bit);
  assign watch_request = |(sa_request & watch_bit);
  assign watch_front_tail = |(front_tail & watch_bit);
  assign sent = rst_n && sa_grant_in;

  // Allocate and grant the switch only as the allocators can
  always @(*) begin
    assume (at_most_one(send_port) && (send_port != {`MAR_PORTS{1'b0}}));
    if (vca_grant_in) begin
      assume (watch_routing);
    end
    if (sa_grant_in) begin
      assume (watch_request);
      assume (watch_active || vca_grant_in);
    end
  end

  // Model the held output VC downstream, from any legal state at allocation
  reg [AGE_W-1:0] age_reg[0:DEPTH-1];
  reg [`MAR_CREDIT_W-1:0] held_now;
  reg [AGE_W-1:0] age_now[0:DEPTH-1];
  integer slot;

  always @(*) begin
    held_now = vca_grant_in ? start_outstanding : outstanding_reg;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      age_now[slot] = vca_grant_in ? start_ages[slot*AGE_W+:AGE_W] : age_reg[slot];
    end
  end

  always @(*) begin
    if (vca_grant_in) begin
      assume (start_outstanding <= DEPTH);
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (slot < start_outstanding) begin
          assume (start_ages[slot*AGE_W+:AGE_W] != {AGE_W{1'b0}});
          assume (start_ages[slot*AGE_W+:AGE_W] <= CREDIT_BOUND);
        end
        if (slot + 1 < start_outstanding) begin
          assume (start_ages[slot*AGE_W+:AGE_W] > start_ages[(slot+1)*AGE_W+:AGE_W]);
        end
      end
    end
    if (sa_grant_in && !watch_active) begin
      assume (held_now != DEPTH);
    end
    if (credit_return) begin
      assume (held_now != {`MAR_CREDIT_W{1'b0}});
    end
    if (rst_n && (held_now != {`MAR_CREDIT_W{1'b0}}) && (age_now[0] == CREDIT_BOUND)) begin
      assume (credit_return);
    end
  end

  // Age the flits downstream and drop the oldest on a credit
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {`MAR_CREDIT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        age_reg[slot] <= {AGE_W{1'b0}};
      end
    end else begin
      outstanding_reg <= held_now - credit_return + sent;
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (credit_return) begin
          if (slot + 1 < held_now) begin
            age_reg[slot] <= age_now[slot+1] + 1'b1;
          end else if ((slot + 1 == held_now) && sent) begin
            age_reg[slot] <= 4'd1;
          end else begin
            age_reg[slot] <= {AGE_W{1'b0}};
          end
        end else begin
          if (slot < held_now) begin
            age_reg[slot] <= age_now[slot] + 1'b1;
          end else if ((slot == held_now) && sent) begin
            age_reg[slot] <= 4'd1;
          end else begin
            age_reg[slot] <= {AGE_W{1'b0}};
          end
        end
      end
    end
  end

  // Grant a waiting request within the switch allocator's bound
  reg [5:0] switch_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !(watch_active && watch_request) || sa_grant_in) begin
      switch_wait_reg <= 6'd0;
    end else begin
      switch_wait_reg <= switch_wait_reg + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && watch_active && watch_request && (switch_wait_reg == SWITCH_WAIT_MAX)) begin
      assume (sa_grant_in);
    end
  end

  // Count the cycles since the last flit left and since allocation
  reg [7:0] gap_reg;
  reg [8:0] hold_reg;

  always @(posedge clk) begin
    if (!rst_n || !watch_active || sent) begin
      gap_reg <= 8'd0;
    end else begin
      gap_reg <= gap_reg + 1'b1;
    end
    if (!rst_n || !watch_active) begin
      hold_reg <= 9'd0;
    end else begin
      hold_reg <= hold_reg + 1'b1;
    end
  end

  // Select the buffer state of the watched VC
  reg [1:0] state;
  reg [`MAR_CREDIT_W-1:0] count;
  reg [`MAR_SLOT_W-1:0] read_pointer;
  reg [`MAR_SLOT_W-1:0] write_pointer;
  reg [DEPTH-1:0] tail_bits;
  reg [`MAR_PORTS-1:0] out_port;
  reg [`MAR_SLOT_W-1:0] last_pointer;
  wire [1:0] state_at[0:`MAR_NUM_VC-1];
  wire [`MAR_CREDIT_W-1:0] count_at[0:`MAR_NUM_VC-1];
  wire [`MAR_SLOT_W-1:0] read_pointer_at[0:`MAR_NUM_VC-1];
  wire [`MAR_SLOT_W-1:0] write_pointer_at[0:`MAR_NUM_VC-1];
  wire [DEPTH-1:0] tail_bits_at[0:`MAR_NUM_VC-1];
  wire [`MAR_PORTS-1:0] out_port_at[0:`MAR_NUM_VC-1];
  integer vc_index;

  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      assign state_at[v] = dut.g_vc[v].state_reg;
      assign count_at[v] = dut.g_vc[v].count_reg;
      assign read_pointer_at[v] = dut.g_vc[v].read_pointer_reg;
      assign write_pointer_at[v] = dut.g_vc[v].write_pointer_reg;
      assign tail_bits_at[v] = dut.g_vc[v].tail_bits_reg;
      assign out_port_at[v] = dut.g_vc[v].out_port_reg;
    end
  endgenerate

  always @(*) begin
    state = 2'd0;
    count = {`MAR_CREDIT_W{1'b0}};
    read_pointer = {`MAR_SLOT_W{1'b0}};
    write_pointer = {`MAR_SLOT_W{1'b0}};
    tail_bits = {DEPTH{1'b0}};
    out_port = {`MAR_PORTS{1'b0}};
    for (vc_index = 0; vc_index < `MAR_NUM_VC; vc_index = vc_index + 1) begin
      if (watch_reg == vc_index) begin
        state = state_at[vc_index];
        count = count_at[vc_index];
        read_pointer = read_pointer_at[vc_index];
        write_pointer = write_pointer_at[vc_index];
        tail_bits = tail_bits_at[vc_index];
        out_port = out_port_at[vc_index];
      end
    end
    last_pointer = (write_pointer == {`MAR_SLOT_W{1'b0}}) ? DEPTH - 1 : write_pointer - 1'b1;
  end

  // Bound the cycles until the next flit leaves, from its arrival, its credit and the switch
  reg [AGE_W:0] arrival_wait;
  reg [AGE_W:0] credit_wait;
  reg [7:0] next_send;
  wire returning;

  assign returning = dut.g_credit_reg.credit_valid_reg && (dut.g_credit_reg.credit_vc_reg == watch_reg);

  always @(*) begin
    arrival_wait = (count != 0) ? 5'd0 : UPSTREAM_BOUND - up_idle_reg + 1'b1;
    credit_wait = (outstanding_reg != DEPTH) ? 5'd0 : CREDIT_BOUND - age_reg[0] + 1'b1;
    if (watch_request) begin
      next_send = SWITCH_WAIT_MAX - switch_wait_reg;
    end else begin
      next_send = ((arrival_wait > credit_wait) ? arrival_wait : credit_wait) + SWITCH_WAIT_MAX;
    end
  end

  // Number each buffered flit within its packet
  reg [3:0] index_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (s_flit_valid) begin
      index_reg[write_pointer] <= flit_index;
    end
  end

  // Count the flits of the held packet still to leave, up to its tail
  reg [3:0] packet_left;
  reg tail_found;
  reg [`MAR_SLOT_W-1:0] slot_at[0:DEPTH-1];
  integer distance;

  always @(*) begin
    tail_found = 1'b0;
    packet_left = count + (open_reg ? left_reg : 4'd0);
    for (distance = 0; distance < DEPTH; distance = distance + 1) begin
      slot_at[distance] = (read_pointer + distance >= DEPTH) ? read_pointer + distance - DEPTH : read_pointer + distance;
      if (!tail_found && (distance < count) && tail_bits[slot_at[distance]]) begin
        tail_found = 1'b1;
        packet_left = distance + 1;
      end
    end
  end

  // Check that a waiting request and a waiting head stay up until their grants
  reg request_waiting_reg;
  reg head_waiting_reg;
  reg [`MAR_PORTS-1:0] port_reg;
  reg lane_reg;
  reg [`MAR_PORTS-1:0] watch_sa_port;
  reg watch_sa_lane;
  integer select_index;

  always @(*) begin
    watch_sa_port = {`MAR_PORTS{1'b0}};
    watch_sa_lane = 1'b0;
    for (select_index = 0; select_index < `MAR_NUM_VC; select_index = select_index + 1) begin
      if (watch_reg == select_index) begin
        watch_sa_port = sa_port[select_index*`MAR_PORTS+:`MAR_PORTS];
        watch_sa_lane = sa_lane[select_index];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_waiting_reg <= 1'b0;
      head_waiting_reg <= 1'b0;
    end else begin
      request_waiting_reg <= watch_active && watch_request && !sa_grant_in;
      head_waiting_reg <= watch_routing && !vca_grant_in;
    end
    port_reg <= watch_sa_port;
    lane_reg <= watch_sa_lane;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (request_waiting_reg) begin
        assert (watch_active && watch_request);
        assert (watch_sa_port == port_reg);
        assert (watch_sa_lane == lane_reg);
      end
      if (head_waiting_reg) begin
        assert (watch_routing);
      end
    end
  end

  // Assert the strengthening invariants beside the bounds
  integer check_slot;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (outstanding_reg <= DEPTH);
      for (check_slot = 0; check_slot < DEPTH; check_slot = check_slot + 1) begin
        if (check_slot < outstanding_reg) begin
          assert (age_reg[check_slot] != {AGE_W{1'b0}});
          assert (age_reg[check_slot] <= CREDIT_BOUND);
        end
        if (check_slot + 1 < outstanding_reg) begin
          assert (age_reg[check_slot] > age_reg[check_slot+1]);
        end
      end
      assert (up_idle_reg <= UPSTREAM_BOUND);
      assert (switch_wait_reg <= SWITCH_WAIT_MAX);
      assert ((switch_wait_reg == 6'd0) || (watch_active && watch_request));
      assert (!dut.g_credit_reg.credit_valid_reg || (dut.g_credit_reg.credit_vc_reg == watch_reg));
      assert (up_credit_reg + count + returning == DEPTH);
      assert (count <= DEPTH);
      assert (read_pointer < DEPTH);
      assert (write_pointer < DEPTH);
      assert (write_pointer == ((read_pointer + count >= DEPTH) ? read_pointer + count - DEPTH : read_pointer + count));
      assert (state != 2'd3);
      assert ((state != 2'd0) || ((count == 0) && !open_reg));
      assert ((state != 2'd1) || (count != 0));
      assert ((count != 0) || (open_reg == (state == 2'd2)));
      assert ((count == 0) || (open_reg == !tail_bits[last_pointer]));
      assert ((count == 0) || (watch_front_tail == tail_bits[read_pointer]));
      assert (watch_active == (state == 2'd2));
      assert (!watch_active || (at_most_one(out_port) && (out_port != {`MAR_PORTS{1'b0}})));
      assert (!watch_active || (gap_reg + next_send <= GAP_MAX));
      assert (watch_active || (gap_reg == 8'd0));
      assert (open_reg ? ((up_index_reg != 4'd0) && (left_reg != 4'd0) && (up_index_reg + left_reg <= `MAR_PKT_FLITS + 1)) : (up_index_reg == 4'd0));
      assert ((count == 0) || (up_index_reg == (open_reg ? index_reg[last_pointer] + 1'b1 : 4'd0)));
      assert ((state != 2'd1) || (index_reg[read_pointer] == 4'd0));
      for (check_slot = 0; check_slot < DEPTH; check_slot = check_slot + 1) begin
        if (check_slot < count) begin
          assert (index_reg[slot_at[check_slot]] <= `MAR_PKT_FLITS);
        end
        if (check_slot + 1 < count) begin
          assert (index_reg[slot_at[check_slot+1]] == (tail_bits[slot_at[check_slot]] ? 4'd0 : index_reg[slot_at[check_slot]] + 1'b1));
        end
      end
      assert (!watch_active || ({2'b00, hold_reg} + next_send + (packet_left - 1'b1) * (GAP_MAX + 1) + 1'b1 <= HOLD_MAX));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (gap_reg <= GAP_MAX);
      assert (hold_reg <= HOLD_MAX);
    end
  end

endmodule

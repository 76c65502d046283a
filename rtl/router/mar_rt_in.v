// Router input port

`include "mar_defs.vh"

module mar_rt_in #(
    parameter RANK_W = 6,
    parameter CREDIT_REG = 1
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`MAR_CYCLE_W-1:0] mesh_time,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,

    input  wire                   s_flit_valid,
    input  wire [  `MAR_VC_W-1:0] s_flit_vc,
    input  wire                   s_flit_head,
    input  wire                   s_flit_tail,
    input  wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire                   s_credit_valid,
    output wire [  `MAR_VC_W-1:0] s_credit_vc,

    input wire [`MAR_PORTS*`MAR_NUM_VC-1:0] credit_ok,
    input wire [`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input wire [           `MAR_NUM_VC-1:0] cand_lane,
    input wire [           `MAR_NUM_VC-1:0] spec_ready,
    input wire [           `MAR_NUM_VC-1:0] vca_grant,
    input wire [           `MAR_NUM_VC-1:0] sa_grant,

    output wire [              `MAR_NUM_VC-1:0] vc_routing,
    output wire [              `MAR_NUM_VC-1:0] vc_active,
    output wire [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] vc_count,
    output wire [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] front_count,
    output wire [   `MAR_NUM_VC*`MAR_PORTS-1:0] vc_out_port,
    output wire [   `MAR_NUM_VC*`MAR_SET_W-1:0] front_set,
    output wire [  `MAR_NUM_VC*`MAR_MODE_W-1:0] front_mode,
    output wire [              `MAR_NUM_VC-1:0] front_strict,
    output wire [              `MAR_NUM_VC-1:0] front_path,
    output wire [            `MAR_NUM_VC*2-1:0] front_straight,
    output wire [              `MAR_NUM_VC-1:0] front_head,
    output wire [              `MAR_NUM_VC-1:0] front_tail,

    output wire [           `MAR_NUM_VC-1:0] sa_request,
    output wire [    `MAR_NUM_VC*RANK_W-1:0] sa_rank,
    output wire [`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    output wire [           `MAR_NUM_VC-1:0] sa_lane,

    output wire [`MAR_FLIT_W-1:0] read_data
);

  localparam KEY_W = RANK_W - 1;

  // High priority adds this many keys to the age key
  localparam [KEY_W-1:0] PRIO_BONUS = 2;

  localparam integer LAST_INDEX = `MAR_VC_DEPTH - 1;
  localparam [`MAR_SLOT_W-1:0] LAST_SLOT = LAST_INDEX[`MAR_SLOT_W-1:0];
  localparam [`MAR_CREDIT_W-1:0] ONE_FLIT = 1;

  // Buffer rows are {vc, slot}, so rows past the depth of a VC stay unused
  localparam ROW_W = `MAR_VC_W + `MAR_SLOT_W;
  localparam ROWS = 1 << ROW_W;

  // Head fields kept beside the buffer for the front copies
  localparam F_MODE = `MAR_SET_W;
  localparam F_STRICT = F_MODE + `MAR_MODE_W;
  localparam F_PATH = F_STRICT + 1;
  localparam F_PRIO = F_PATH + 1;
  localparam F_TIME = F_PRIO + 1;
  localparam F_STRAIGHT = F_TIME + `MAR_TIME_W;
  localparam FIELD_W = F_STRAIGHT + 2;

  localparam [1:0] VC_IDLE = 2'd0;
  localparam [1:0] VC_ROUTING = 2'd1;
  localparam [1:0] VC_ACTIVE = 2'd2;

  wire [    FIELD_W-1:0] link_fields;
  wire [`MAR_SLOT_W-1:0] write_pointer     [0:`MAR_NUM_VC-1];
  wire [`MAR_SLOT_W-1:0] read_pointer      [0:`MAR_NUM_VC-1];
  wire [            1:0] incoming_straight;

  // Flag an axis with two or more hops left
  function axis_straight;
    input [`MAR_COORD_W-1:0] here;
    input [`MAR_COORD_W-1:0] destination;
    begin
      axis_straight = ({1'b0, destination} > {1'b0, here} + 1'b1) ||
          ({1'b0, here} > {1'b0, destination} + 1'b1);
    end
  endfunction

  // Flag both axes, X in bit 0
  assign incoming_straight[0] = axis_straight(node_x, s_flit_data[`MAR_RT_DST_X]);
  assign incoming_straight[1] = axis_straight(node_y, s_flit_data[`MAR_RT_DST_Y]);

  // Take the router fields from the strobe field, never from the data field
  assign link_fields = {
    incoming_straight,
    s_flit_data[`MAR_RT_TIME],
    s_flit_data[`MAR_RT_PRIO],
    s_flit_data[`MAR_RT_PATH],
    s_flit_data[`MAR_RT_STRICT],
    s_flit_data[`MAR_RT_MODE],
    s_flit_data[`MAR_RT_SET]
  };

  genvar v;
  genvar o;
  genvar d;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      localparam [`MAR_VC_W-1:0] VC_ID = v;

      reg  [      FIELD_W-1:0] fields_reg         [0:`MAR_VC_DEPTH-1];
      wire [      FIELD_W-1:0] next_fields;
      wire [      FIELD_W-1:0] arriving_fields;
      reg  [`MAR_VC_DEPTH-1:0] head_bits_reg;
      reg  [`MAR_VC_DEPTH-1:0] tail_bits_reg;
      reg  [  `MAR_SLOT_W-1:0] write_pointer_reg;
      reg  [  `MAR_SLOT_W-1:0] read_pointer_reg;
      reg  [`MAR_CREDIT_W-1:0] count_reg;
      reg  [`MAR_CREDIT_W-1:0] count_next;
      reg  [`MAR_CREDIT_W-1:0] front_count_reg;
      reg                      front_closed_reg;
      reg  [`MAR_CREDIT_W-1:0] following_count;
      reg                      following_closed;
      wire [`MAR_CREDIT_W-1:0] kept_count;
      wire [`MAR_CREDIT_W-1:0] front_count_next;
      wire                     front_closed_next;
      wire                     joins_front;
      wire [     LAST_INDEX:1] tail_behind;
      reg  [              1:0] state_reg;
      reg  [              1:0] state_next;
      reg  [   `MAR_PORTS-1:0] out_port_reg;
      reg                      out_lane_reg;
      reg                      packet_prio_reg;
      reg  [  `MAR_TIME_W-1:0] packet_time_reg;
      reg  [        KEY_W-1:0] key_reg;
      wire [        KEY_W-1:0] key_next;
      wire [        KEY_W-1:0] held_key;
      wire [        KEY_W-1:0] arriving_key;
      wire [  `MAR_TIME_W-1:0] arriving_time;
      wire                     arriving_prio;
      wire                     arriving_head;
      wire                     new_head;
      reg  [   `MAR_SET_W-1:0] front_set_reg;
      reg  [  `MAR_MODE_W-1:0] front_mode_reg;
      reg                      front_strict_reg;
      reg                      front_path_reg;
      reg  [              1:0] front_straight_reg;
      reg                      front_head_reg;
      reg                      front_tail_reg;
      wire [  `MAR_SLOT_W-1:0] next_pointer;
      wire                     take_next;
      wire                     take_incoming;

      wire                     write;
      wire                     read;
      wire                     leaving_tail;
      wire [   `MAR_PORTS-1:0] credit_of_lane;
      wire                     out_credit;

      assign write = s_flit_valid && (s_flit_vc == VC_ID);
      assign read = sa_grant[v];
      assign leaving_tail = read && front_tail_reg;

      // Keep the head fields of every stored flit
      always @(posedge clk) begin
        if (write) begin
          fields_reg[write_pointer_reg] <= link_fields;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          head_bits_reg <= {`MAR_VC_DEPTH{1'b0}};
          tail_bits_reg <= {`MAR_VC_DEPTH{1'b0}};
        end else if (write) begin
          head_bits_reg[write_pointer_reg] <= s_flit_head;
          tail_bits_reg[write_pointer_reg] <= s_flit_tail;
        end
      end

      // Track occupancy
      always @(*) begin
        count_next = count_reg;
        if (write && !read) begin
          count_next = count_reg + 1'b1;
        end else if (read && !write) begin
          count_next = count_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg <= {`MAR_SLOT_W{1'b0}};
          read_pointer_reg <= {`MAR_SLOT_W{1'b0}};
          count_reg <= {`MAR_CREDIT_W{1'b0}};
        end else begin
          if (write) begin
            write_pointer_reg <= (write_pointer_reg == LAST_SLOT) ? {`MAR_SLOT_W{1'b0}} : write_pointer_reg + 1'b1;
          end
          if (read) begin
            read_pointer_reg <= next_pointer;
          end
          count_reg <= count_next;
        end
      end

      // Keep the front flit fields in flops, refilled from the field copies or the link
      assign next_pointer = (read_pointer_reg == LAST_SLOT) ? {`MAR_SLOT_W{1'b0}} : read_pointer_reg + 1'b1;
      assign take_next = read && (count_reg > ONE_FLIT);
      assign take_incoming = read ? (count_reg <= ONE_FLIT) : (count_reg == {`MAR_CREDIT_W{1'b0}});
      assign next_fields = fields_reg[next_pointer];
      assign arriving_fields = (count_reg > ONE_FLIT) ? next_fields : link_fields;

      always @(posedge clk) begin
        if (!rst_n) begin
          front_set_reg <= {`MAR_SET_W{1'b0}};
          front_mode_reg <= {`MAR_MODE_W{1'b0}};
          front_strict_reg <= 1'b0;
          front_path_reg <= 1'b0;
          front_straight_reg <= 2'b00;
          front_head_reg <= 1'b0;
          front_tail_reg <= 1'b0;
        end else if (take_next) begin
          front_set_reg <= next_fields[F_MODE-1:0];
          front_mode_reg <= next_fields[F_STRICT-1:F_MODE];
          front_strict_reg <= next_fields[F_STRICT];
          front_path_reg <= next_fields[F_PATH];
          front_straight_reg <= next_fields[FIELD_W-1:F_STRAIGHT];
          front_head_reg <= head_bits_reg[next_pointer];
          front_tail_reg <= tail_bits_reg[next_pointer];
        end else if (take_incoming) begin
          front_set_reg <= link_fields[F_MODE-1:0];
          front_mode_reg <= link_fields[F_STRICT-1:F_MODE];
          front_strict_reg <= link_fields[F_STRICT];
          front_path_reg <= link_fields[F_PATH];
          front_straight_reg <= incoming_straight;
          front_head_reg <= s_flit_head;
          front_tail_reg <= s_flit_tail;
        end
      end

      // Count the flits of the front packet still buffered, up to and including its tail
      assign joins_front = write && !front_closed_reg;
      assign kept_count  = front_count_reg + {{(`MAR_CREDIT_W - 1) {1'b0}}, joins_front};

      // Measure the packet behind the front tail from registers and the link, so that only
      // the final choice follows the grant. A tail among the buffered flits closes it, and
      // otherwise every buffered flit and the arriving one belong to it.
      for (d = 1; d < `MAR_VC_DEPTH; d = d + 1) begin : g_behind
        localparam [`MAR_SLOT_W-1:0] STEP = d;
        localparam [`MAR_CREDIT_W-1:0] STEP_COUNT = d;

        wire [`MAR_SLOT_W-1:0] slot;

        assign slot = (read_pointer_reg > LAST_SLOT - STEP) ? read_pointer_reg + STEP - LAST_SLOT - 1'b1 : read_pointer_reg + STEP;
        assign tail_behind[d] = (count_reg > STEP_COUNT) && tail_bits_reg[slot];
      end

      integer distance;

      always @(*) begin
        following_count  = count_reg - ONE_FLIT + {{(`MAR_CREDIT_W - 1) {1'b0}}, write};
        following_closed = write && s_flit_tail;
        for (distance = LAST_INDEX; distance > 0; distance = distance - 1) begin
          if (tail_behind[distance]) begin
            following_count  = distance[`MAR_CREDIT_W-1:0];
            following_closed = 1'b1;
          end
        end
      end

      assign front_count_next = leaving_tail ? following_count : (read ? kept_count - ONE_FLIT : kept_count);
      assign front_closed_next = leaving_tail ? following_closed : (front_closed_reg || (write && s_flit_tail));

      always @(posedge clk) begin
        if (!rst_n) begin
          front_count_reg  <= {`MAR_CREDIT_W{1'b0}};
          front_closed_reg <= 1'b0;
        end else begin
          front_count_reg  <= front_count_next;
          front_closed_reg <= front_closed_next;
        end
      end

      // Step packet state
      always @(*) begin
        state_next = state_reg;
        case (state_reg)
          VC_IDLE: begin
            if (write) begin
              state_next = VC_ROUTING;
            end
          end
          VC_ROUTING: begin
            if (leaving_tail) begin
              state_next = (count_next != {`MAR_CREDIT_W{1'b0}}) ? VC_ROUTING : VC_IDLE;
            end else if (vca_grant[v]) begin
              state_next = VC_ACTIVE;
            end
          end
          VC_ACTIVE: begin
            if (leaving_tail) begin
              state_next = (count_next != {`MAR_CREDIT_W{1'b0}}) ? VC_ROUTING : VC_IDLE;
            end
          end
          default: begin
            state_next = VC_IDLE;
          end
        endcase
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= VC_IDLE;
          out_port_reg <= {`MAR_PORTS{1'b0}};
          out_lane_reg <= 1'b0;
        end else begin
          state_reg <= state_next;
          if (vca_grant[v]) begin
            out_port_reg <= route_port[v*`MAR_PORTS+:`MAR_PORTS];
            out_lane_reg <= cand_lane[v];
          end
        end
      end

      // Find the head that would come to the front, from registers and the link only
      assign arriving_time = arriving_fields[F_STRAIGHT-1:F_TIME];
      assign arriving_prio = arriving_fields[F_PRIO];
      assign arriving_head = (count_reg > ONE_FLIT) ? head_bits_reg[next_pointer] : (write && s_flit_head);
      assign new_head = (take_next || take_incoming) && arriving_head;

      // Key both candidates ahead, so that only the final choice follows the grant
      mar_rt_age_key #(
          .KEY_W(KEY_W),
          .PRIO_BONUS(PRIO_BONUS)
      ) u_held_key (
          .mesh_time(mesh_time),
          .packet_time(packet_time_reg),
          .packet_prio(packet_prio_reg),
          .key(held_key)
      );

      mar_rt_age_key #(
          .KEY_W(KEY_W),
          .PRIO_BONUS(PRIO_BONUS)
      ) u_arriving_key (
          .mesh_time(mesh_time),
          .packet_time(arriving_time),
          .packet_prio(arriving_prio),
          .key(arriving_key)
      );

      assign key_next = new_head ? arriving_key : held_key;

      // Keep the injection time and priority of the packet at the front
      always @(posedge clk) begin
        if (!rst_n) begin
          packet_time_reg <= {`MAR_TIME_W{1'b0}};
          packet_prio_reg <= 1'b0;
          key_reg <= {KEY_W{1'b0}};
        end else begin
          if (new_head) begin
            packet_time_reg <= arriving_time;
            packet_prio_reg <= arriving_prio;
          end
          key_reg <= key_next;
        end
      end

      // Check credit of the allocated output VC
      for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_credit
        assign credit_of_lane[o] = credit_ok[o*`MAR_NUM_VC+{VC_ID[`MAR_VC_CLASS], out_lane_reg}];
      end
      assign out_credit = |(out_port_reg & credit_of_lane);

      // Request the switch
      assign sa_request[v] = (state_reg == VC_ACTIVE) ? ((count_reg != {`MAR_CREDIT_W{1'b0}}) && out_credit) : ((state_reg == VC_ROUTING) && spec_ready[v]);
      assign sa_rank[v*RANK_W+:RANK_W] = {state_reg == VC_ACTIVE, key_reg};
      assign sa_port[v*`MAR_PORTS+:`MAR_PORTS] = (state_reg == VC_ACTIVE) ? out_port_reg : route_port[v*`MAR_PORTS+:`MAR_PORTS];
      assign sa_lane[v] = (state_reg == VC_ACTIVE) ? out_lane_reg : cand_lane[v];

      // Expose state and front flit
      assign vc_routing[v] = state_reg == VC_ROUTING;
      assign vc_active[v] = state_reg == VC_ACTIVE;
      assign vc_count[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] = count_reg;
      assign front_count[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] = front_count_reg;
      assign vc_out_port[v*`MAR_PORTS+:`MAR_PORTS] = out_port_reg;
      assign front_set[v*`MAR_SET_W+:`MAR_SET_W] = front_set_reg;
      assign front_mode[v*`MAR_MODE_W+:`MAR_MODE_W] = front_mode_reg;
      assign front_strict[v] = front_strict_reg;
      assign front_path[v] = front_path_reg;
      assign front_head[v] = front_head_reg;
      assign front_tail[v] = front_tail_reg;

      assign write_pointer[v] = write_pointer_reg;

      // Drop the straight bits of class 0, which takes no report
      assign front_straight[v*2+:2] = VC_ID[`MAR_VC_CLASS] ? front_straight_reg : 2'b00;

      assign read_pointer[v] = read_pointer_reg;
    end
  endgenerate

  // Return credit
  reg                       grant_any;
  reg     [  `MAR_VC_W-1:0] grant_vc;
  reg     [`MAR_SLOT_W-1:0] grant_slot;
  integer                   k;

  always @(*) begin
    grant_any  = 1'b0;
    grant_vc   = {`MAR_VC_W{1'b0}};
    grant_slot = {`MAR_SLOT_W{1'b0}};
    for (k = 0; k < `MAR_NUM_VC; k = k + 1) begin
      if (sa_grant[k]) begin
        grant_any  = 1'b1;
        grant_vc   = k[`MAR_VC_W-1:0];
        grant_slot = read_pointer[k];
      end
    end
  end

  // Register the credit on the local port only. A mesh input hands the freed slot to its link
  // receiver in the grant cycle, because the receiver's credit count is the register there.
  generate
    if (CREDIT_REG) begin : g_credit_reg
      reg                 credit_valid_reg;
      reg [`MAR_VC_W-1:0] credit_vc_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_valid_reg <= 1'b0;
          credit_vc_reg <= {`MAR_VC_W{1'b0}};
        end else begin
          credit_valid_reg <= grant_any;
          credit_vc_reg <= grant_vc;
        end
      end

      assign s_credit_valid = credit_valid_reg;
      assign s_credit_vc = credit_vc_reg;
    end else begin : g_slot_freed
      assign s_credit_valid = grant_any;
      assign s_credit_vc = grant_vc;
    end
  endgenerate

  // Buffer the flits of all four VCs in one register file
  wire [ROW_W-1:0] write_row;
  wire [ROW_W-1:0] read_row;

  assign write_row = {s_flit_vc, write_pointer[s_flit_vc]};
  assign read_row  = {grant_vc, grant_slot};

  // Address the granted slot in stage 1, so that its flit is on read_data in stage 2
  mar_ram_tp #(
      .DEPTH (ROWS),
      .WIDTH (`MAR_FLIT_W),
      .ADDR_W(ROW_W)
  ) u_buffer (
      .clk       (clk),
      .write     (s_flit_valid),
      .write_addr(write_row),
      .write_data(s_flit_data),
      .read      (grant_any),
      .read_addr (read_row),
      .read_data (read_data)
  );

endmodule

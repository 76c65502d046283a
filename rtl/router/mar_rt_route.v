// Router route selection

`include "mar_defs.vh"

module mar_rt_route (
    input wire                     clk,
    input wire                     rst_n,
    input wire [ `MAR_COORD_W-1:0] node_x,
    input wire [ `MAR_COORD_W-1:0] node_y,
    input wire [`MAR_THRESH_W-1:0] cfg_threshold,

    input  wire [ `MAR_DIRS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] credit_count,
    input  wire [               `MAR_DIRS*`MAR_CONG_W-1:0] remote_measure,
    output wire [               `MAR_DIRS*`MAR_CONG_W-1:0] report_next,
    input  wire [              `MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input  wire [   `MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] vc_out_port,
    input  wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] front_count,

    input  wire [ `MAR_PORTS*`MAR_NUM_VC*`MAR_SET_W-1:0] front_set,
    input  wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_MODE_W-1:0] front_mode,
    input  wire [            `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input  wire [            `MAR_PORTS*`MAR_NUM_VC-1:0] front_path,
    // Class-0 heads take no report, so their straight bits go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `MAR_PORTS*`MAR_NUM_VC*2-1:0] front_straight,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ `MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,

    input  wire [`MAR_PORTS*`MAR_STRB_W-1:0] out_fields,
    output wire [ `MAR_PORTS*`MAR_SET_W-1:0] next_set
);

  localparam INPUT_VCS = `MAR_PORTS * `MAR_NUM_VC;
  localparam HELD_MAX = `MAR_PORTS * `MAR_LANES * `MAR_VC_DEPTH;
  localparam HELD_W = $clog2(HELD_MAX + 1);
  localparam MEASURE_W = HELD_W + 1;
  localparam FREE_PAD_W = MEASURE_W - `MAR_CLASS_CREDIT_W;
  localparam REPORT_PAD_W = MEASURE_W - `MAR_CONG_W;
  localparam PAIRS = 4;
  localparam VARIANTS = 4;
  localparam [`MAR_SET_W-1:0] Y_MASK = `MAR_SET_NORTH | `MAR_SET_SOUTH;
  localparam [`MAR_SET_W-1:0] X_MASK = `MAR_SET_EAST | `MAR_SET_WEST;

  wire        [  `MAR_CLASS_CREDIT_W-1:0] free               [2:`MAR_PORTS*2-1];
  wire signed [            MEASURE_W-1:0] measure            [2:`MAR_PORTS*2-1];
  wire signed [            MEASURE_W-1:0] far                [  1:`MAR_PORTS-1];

  reg         [                PAIRS-1:0] oe_x_req_reg;
  reg         [                PAIRS-1:0] dp_x_path0_req_reg;
  reg         [                PAIRS-1:0] dp_x_path1_req_reg;
  reg         [       PAIRS*VARIANTS-1:0] oe_x_rsp_reg;
  reg         [       PAIRS*VARIANTS-1:0] dp_x_path0_rsp_reg;
  reg         [       PAIRS*VARIANTS-1:0] dp_x_path1_rsp_reg;

  // Choose for one output pair: bit 0 takes X in odd-even mode, bit 1 sends a PATH 0 head
  // to X, bit 2 keeps a PATH 1 head on X. The free credits of the preferred output decide
  // whether to look at all, and the signed measures decide which output is better.
  function [2:0] pair_choice;
    input [`MAR_CLASS_CREDIT_W-1:0] free_x;
    input [`MAR_CLASS_CREDIT_W-1:0] free_y;
    input signed [MEASURE_W-1:0] measure_x;
    input signed [MEASURE_W-1:0] measure_y;
    input [`MAR_THRESH_W-1:0] threshold;
    begin
      pair_choice[0] = measure_x > measure_y;
      pair_choice[1] = (free_y < threshold) && (measure_x > measure_y);
      pair_choice[2] = !((free_x < threshold) && (measure_y > measure_x));
    end
  endfunction

  genvar o;
  genvar c;
  genvar k;
  genvar v;
  genvar i;
  generate

    // Measure every mesh output per class
    for (o = 1; o < `MAR_PORTS; o = o + 1) begin : g_out
      localparam integer OPPOSITE = ((o + 1) % `MAR_DIRS) + 1;

      wire signed [MEASURE_W-1:0] remote;
      wire [`MAR_CLASS_CREDIT_W-1:0] room;

      for (c = 0; c < 2; c = c + 1) begin : g_class
        wire [`MAR_CREDIT_W-1:0] credit_lane0;
        wire [`MAR_CREDIT_W-1:0] credit_lane1;
        reg [HELD_W-1:0] held;
        integer p;
        integer lane;
        integer index;

        assign credit_lane0 = credit_count[((o-1)*`MAR_NUM_VC+c*2)*`MAR_CREDIT_W+:`MAR_CREDIT_W];
        assign credit_lane1 = credit_count[((o-1)*`MAR_NUM_VC+c*2+1)*`MAR_CREDIT_W+:`MAR_CREDIT_W];
        assign free[o*2+c]  = {1'b0, credit_lane0} + {1'b0, credit_lane1};

        // Count the flits of packets already allocated to this output, never those queued
        // behind an allocated tail
        always @(*) begin
          held = {HELD_W{1'b0}};
          for (p = 0; p < `MAR_PORTS; p = p + 1) begin
            for (lane = 0; lane < 2; lane = lane + 1) begin
              index = p * `MAR_NUM_VC + c * 2 + lane;
              if (vc_active[index] && vc_out_port[index*`MAR_PORTS+o]) begin
                held = held + {{(HELD_W - `MAR_CREDIT_W) {1'b0}}, front_count[index*`MAR_CREDIT_W+:`MAR_CREDIT_W]};
              end
            end
          end
        end

        assign measure[o*2+c] = $signed({{FREE_PAD_W{1'b0}}, free[o*2+c]}) - $signed({1'b0, held});
      end

      // Take the neighbor's class-1 room beyond this output when it is smaller
      assign remote = $signed(
          {{REPORT_PAD_W{1'b0}}, remote_measure[(o-1)*`MAR_CONG_W+:`MAR_CONG_W]}
      );
      assign far[o] = (remote < measure[o*2+1]) ? remote : measure[o*2+1];

      // Report the class-1 room of this output, floored at zero, to the neighbor behind the
      // opposite input. The receiver of that input registers it in its reverse word, and
      // gives 16 in reset.
      assign room = (measure[o*2+1] > 0) ? measure[o*2+1][`MAR_CLASS_CREDIT_W-1:0] : {`MAR_CLASS_CREDIT_W{1'b0}};
      assign report_next[(OPPOSITE-1)*`MAR_CONG_W+:`MAR_CONG_W] = room;
    end

    // Register the choice for every output pair
    for (k = 0; k < PAIRS; k = k + 1) begin : g_pair
      localparam Y_PORT = (k >= 2) ? `MAR_PORT_SOUTH : `MAR_PORT_NORTH;
      localparam X_PORT = (k % 2 == 1) ? `MAR_PORT_WEST : `MAR_PORT_EAST;

      wire [2:0] req_choice;

      assign req_choice = pair_choice(
          free[X_PORT*2], free[Y_PORT*2], measure[X_PORT*2], measure[Y_PORT*2], cfg_threshold
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          oe_x_req_reg[k] <= 1'b0;
          dp_x_path0_req_reg[k] <= 1'b0;
          dp_x_path1_req_reg[k] <= 1'b1;
        end else begin
          oe_x_req_reg[k] <= req_choice[0];
          dp_x_path0_req_reg[k] <= req_choice[1];
          dp_x_path1_req_reg[k] <= req_choice[2];
        end
      end

      // Class 1 in four variants, with the report on X (bit 0) and on Y (bit 1) or without
      for (v = 0; v < VARIANTS; v = v + 1) begin : g_variant
        wire signed [MEASURE_W-1:0] measure_x;
        wire signed [MEASURE_W-1:0] measure_y;
        wire [2:0] rsp_choice;

        assign measure_x = (v % 2 == 1) ? far[X_PORT] : measure[X_PORT*2+1];
        assign measure_y = (v >= 2) ? far[Y_PORT] : measure[Y_PORT*2+1];
        assign rsp_choice = pair_choice(
            free[X_PORT*2+1], free[Y_PORT*2+1], measure_x, measure_y, cfg_threshold
        );

        always @(posedge clk) begin
          if (!rst_n) begin
            oe_x_rsp_reg[k*VARIANTS+v] <= 1'b0;
            dp_x_path0_rsp_reg[k*VARIANTS+v] <= 1'b0;
            dp_x_path1_rsp_reg[k*VARIANTS+v] <= 1'b1;
          end else begin
            oe_x_rsp_reg[k*VARIANTS+v] <= rsp_choice[0];
            dp_x_path0_rsp_reg[k*VARIANTS+v] <= rsp_choice[1];
            dp_x_path1_rsp_reg[k*VARIANTS+v] <= rsp_choice[2];
          end
        end
      end
    end

    // Select one output per head
    for (i = 0; i < INPUT_VCS; i = i + 1) begin : g_select
      localparam CLASS = (i >> 1) & 1;

      wire [`MAR_SET_W-1:0] route_set;
      wire [`MAR_MODE_W-1:0] mode;
      wire two_way;
      wire [1:0] pair;
      wire oe_x;
      wire dp_x_path0;
      wire dp_x_path1;
      reg pick_x;

      assign route_set = front_set[i*`MAR_SET_W+:`MAR_SET_W];
      assign mode = front_mode[i*`MAR_MODE_W+:`MAR_MODE_W];
      assign two_way = (|(route_set & Y_MASK)) && (|(route_set & X_MASK));
      assign pair = {route_set[`MAR_PORT_SOUTH], route_set[`MAR_PORT_WEST]};

      if (CLASS == 1) begin : g_rsp
        wire [3:0] variant;

        assign variant = {pair, front_straight[i*2+1], front_straight[i*2]};
        assign oe_x = oe_x_rsp_reg[variant];
        assign dp_x_path0 = dp_x_path0_rsp_reg[variant];
        assign dp_x_path1 = dp_x_path1_rsp_reg[variant];
      end else begin : g_req
        assign oe_x = oe_x_req_reg[pair];
        assign dp_x_path0 = dp_x_path0_req_reg[pair];
        assign dp_x_path1 = dp_x_path1_req_reg[pair];
      end

      always @(*) begin
        if (front_strict[i] || (mode == `MAR_MODE_XY)) begin
          pick_x = front_path[i];
        end else if (mode == `MAR_MODE_OE) begin
          pick_x = oe_x;
        end else if (front_path[i]) begin
          pick_x = dp_x_path1;
        end else begin
          pick_x = dp_x_path0;
        end
      end

      assign route_port[i*`MAR_PORTS+:`MAR_PORTS] = !two_way ? route_set : (pick_x ? (route_set & X_MASK) : (route_set & Y_MASK));
    end

    // Compute the next router's set
    for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_next
      wire [`MAR_COORD_W-1:0] next_x;
      wire [`MAR_COORD_W-1:0] next_y;
      // The flit is rebuilt around its strobe field so that the router field macros apply, and
      // the lookahead reads only the routing fields of it.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ `MAR_FLIT_W-1:0] head;
      /* verilator lint_on UNUSEDSIGNAL */

      assign head = {out_fields[o*`MAR_STRB_W+:`MAR_STRB_W], {`MAR_DATA_W{1'b0}}};
      assign next_x = (o == `MAR_PORT_EAST) ? node_x + 1'b1 : ((o == `MAR_PORT_WEST) ? node_x - 1'b1 : node_x);
      assign next_y = (o == `MAR_PORT_NORTH) ? node_y + 1'b1 : ((o == `MAR_PORT_SOUTH) ? node_y - 1'b1 : node_y);

      mar_route_set u_set (
          .mode(head[`MAR_RT_MODE]),
          .cur_x(next_x),
          .cur_y(next_y),
          .src_x(head[`MAR_RT_SRC_X]),
          .dst_x(head[`MAR_RT_DST_X]),
          .dst_y(head[`MAR_RT_DST_Y]),
          .route_set(next_set[o*`MAR_SET_W+:`MAR_SET_W])
      );
    end
  endgenerate

endmodule

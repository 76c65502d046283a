// Route selection cover points

`include "mar_defs.vh"

module mar_rt_route_cover_checker (
    input logic clk,
    input logic rst_n,

    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input logic [   `MAR_PORTS*`MAR_NUM_VC*`MAR_SET_W-1:0] front_set,
    input logic [  `MAR_PORTS*`MAR_NUM_VC*`MAR_MODE_W-1:0] front_mode,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input logic [              `MAR_PORTS*`MAR_NUM_VC-1:0] front_path,
    input logic [   `MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input logic [                      `MAR_THRESH_W-1:0] cfg_threshold,
    input logic [                `MAR_CLASS_CREDIT_W-1:0] free           [2:`MAR_PORTS*2-1]
);

  localparam logic [`MAR_SET_W-1:0] Y_MASK = `MAR_SET_NORTH | `MAR_SET_SOUTH;
  localparam logic [`MAR_SET_W-1:0] X_MASK = `MAR_SET_EAST | `MAR_SET_WEST;

  // Keep the free credits of the previous cycle, which the registered choice was made from
  logic [`MAR_CLASS_CREDIT_W-1:0] free_reg[2:`MAR_PORTS*2-1];
  logic [`MAR_THRESH_W-1:0] threshold_reg;

  always_ff @(posedge clk) begin
    free_reg <= free;
    threshold_reg <= cfg_threshold;
  end

  // Flag an output whose free credits in the class are below the threshold
  function automatic logic congested_at(int o, int cls,
                                        logic [`MAR_CLASS_CREDIT_W-1:0] frees[2:`MAR_PORTS*2-1],
                                        logic [`MAR_THRESH_W-1:0] threshold);
    return frees[o*2+cls] < threshold;
  endfunction

  genvar i;
  generate
    for (i = 0; i < `MAR_PORTS * `MAR_NUM_VC; i = i + 1) begin : g_vc
      localparam int CLASS = (i >> 1) & 1;

      wire [`MAR_SET_W-1:0] set = front_set[i*`MAR_SET_W+:`MAR_SET_W];
      wire [`MAR_PORTS-1:0] port = route_port[i*`MAR_PORTS+:`MAR_PORTS];
      wire two_way = |(set & Y_MASK) && |(set & X_MASK);
      wire [`MAR_PORTS-1:0] preferred = front_path[i] ? (set & X_MASK) : (set & Y_MASK);
      wire [`MAR_PORTS-1:0] other = front_path[i] ? (set & Y_MASK) : (set & X_MASK);
      wire allocated = vc_routing[i] && vca_grant[i] && two_way;
      wire loose_dual = !front_strict[i] && (front_mode[i*`MAR_MODE_W+:`MAR_MODE_W] == `MAR_MODE_DP);
      logic preferred_congested;
      logic other_congested;
      logic preferred_was_congested;

      always_comb begin
        preferred_congested = 1'b0;
        other_congested = 1'b0;
        preferred_was_congested = 1'b0;
        for (int o = 1; o < `MAR_PORTS; o++) begin
          if (preferred[o]) begin
            preferred_congested = congested_at(o, CLASS, free, cfg_threshold);
            preferred_was_congested = congested_at(o, CLASS, free_reg, threshold_reg);
          end
          if (other[o]) begin
            other_congested = congested_at(o, CLASS, free, cfg_threshold);
          end
        end
      end

      // Cover a strict head held to its congested axis, and fallback taken and refused
      c_strict_congested :
      cover property (@(posedge clk) disable iff (!rst_n)
        allocated && front_strict[i] && preferred_congested && !other_congested && (port == preferred));
      c_fallback_taken :
      cover property (@(posedge clk) disable iff (!rst_n) allocated && loose_dual && (port == other));
      c_fallback_refused :
      cover property (@(posedge clk) disable iff (!rst_n)
        allocated && loose_dual && preferred_was_congested && (port == preferred));
    end
  endgenerate

endmodule

bind mar_router mar_rt_route_cover_checker u_route_cover_checker (
    .*,
    .free(u_route.free)
);

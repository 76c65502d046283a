// Admissible output set

`include "mar_defs.vh"

module mar_route_set (
    input  wire [ `MAR_MODE_W-1:0] mode,
    input  wire [`MAR_COORD_W-1:0] cur_x,
    input  wire [`MAR_COORD_W-1:0] cur_y,
    input  wire [`MAR_COORD_W-1:0] src_x,
    input  wire [`MAR_COORD_W-1:0] dst_x,
    input  wire [`MAR_COORD_W-1:0] dst_y,
    output reg  [  `MAR_SET_W-1:0] route_set
);

  wire east_needed;
  wire west_needed;
  wire north_needed;
  wire south_needed;
  wire [`MAR_SET_W-1:0] vertical;
  wire cur_odd;
  wire dst_odd;
  wire one_column_left;

  assign east_needed = dst_x > cur_x;
  assign west_needed = dst_x < cur_x;
  assign north_needed = dst_y > cur_y;
  assign south_needed = dst_y < cur_y;
  assign vertical = north_needed ? `MAR_SET_NORTH : (south_needed ? `MAR_SET_SOUTH : {`MAR_SET_W{1'b0}});
  assign cur_odd = cur_x[0];
  assign dst_odd = dst_x[0];
  assign one_column_left = (dst_x - cur_x) == {{(`MAR_COORD_W - 1) {1'b0}}, 1'b1};

  always @(*) begin
    route_set = {`MAR_SET_W{1'b0}};

    // Same column or XY mode
    if (!east_needed && !west_needed) begin
      route_set = (north_needed || south_needed) ? vertical : `MAR_SET_LOCAL;
    end else if (mode == `MAR_MODE_XY) begin
      route_set = east_needed ? `MAR_SET_EAST : `MAR_SET_WEST;

      // Odd-even eastbound
    end else if (east_needed) begin
      if (!north_needed && !south_needed) begin
        route_set = `MAR_SET_EAST;
      end else begin
        if (cur_odd || (cur_x == src_x)) begin
          route_set = route_set | vertical;
        end
        if (dst_odd || !one_column_left) begin
          route_set = route_set | `MAR_SET_EAST;
        end
      end

      // Odd-even westbound
    end else begin
      route_set = `MAR_SET_WEST;
      if (!cur_odd) begin
        route_set = route_set | vertical;
      end
    end
  end

endmodule

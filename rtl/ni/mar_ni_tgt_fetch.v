// Two-lane fetch arbiter

module mar_ni_tgt_fetch (
    input wire clk,
    input wire rst_n,

    input  wire [1:0] request,
    output wire       issue,
    output wire       lane,
    output wire [1:0] landing
);

  reg issued_reg;
  reg issued_lane_reg;
  reg prefer_reg;

  // Take one read per cycle, alternating while both lanes ask
  assign lane = request[1] && (!request[0] || prefer_reg);
  assign issue = |request;

  // Mark the lane whose read data arrives this cycle
  assign landing[0] = issued_reg && (issued_lane_reg == 1'b0);
  assign landing[1] = issued_reg && (issued_lane_reg == 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
      issued_lane_reg <= 1'b0;
      prefer_reg <= 1'b0;
    end else begin
      issued_reg <= issue;
      if (issue) begin
        issued_lane_reg <= lane;
      end
      if (&request) begin
        prefer_reg <= !lane;
      end
    end
  end

endmodule

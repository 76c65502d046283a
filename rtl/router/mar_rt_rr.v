// Mask-based round-robin arbiter

module mar_rt_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [N-1:0] mask_reg;
  wire [N-1:0] masked;
  wire [N-1:0] masked_below;
  wire [N-1:0] request_below;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;
  wire [N-1:0] grant_below;

  assign masked = request & mask_reg;

  // Find the lowest request, preferring those above the last winner
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_bit
      if (i == 0) begin : g_first
        assign masked_below[i]  = 1'b0;
        assign request_below[i] = 1'b0;
        assign grant_below[i]   = 1'b0;
      end else begin : g_rest
        assign masked_below[i]  = |masked[i-1:0];
        assign request_below[i] = |request[i-1:0];
        assign grant_below[i]   = |grant[i-1:0];
      end
      assign masked_grant[i] = masked[i] && !masked_below[i];
      assign plain_grant[i]  = request[i] && !request_below[i];
    end
  endgenerate

  assign grant = (|masked) ? masked_grant : plain_grant;

  // Move the mask past the winner
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && (|request)) begin
      mask_reg <= grant_below;
    end
  end

endmodule

// Round-robin arbiter

module mar_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [  N-1:0] priority_reg;
  wire [2*N-1:0] doubled;
  wire [2*N-1:0] doubled_grant;
  wire [  N-1:0] masked;

  // Grant the first request at or after the priority pointer
  assign doubled       = {request, request};
  assign doubled_grant = doubled & ~(doubled -{{N{1'b0}}, priority_reg});
  assign grant         = doubled_grant[N-1:0] | doubled_grant[2*N-1:N];
  assign masked        = grant;

  // Rotate priority past the winner
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else if (advance && (|request)) begin
      priority_reg <= {masked[N-2:0], masked[N-1]};
    end
  end

endmodule

// Round-robin arbiter

module mar_rr_arb #(
    parameter N = 4,
    parameter INDEX_W = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] request,
    input  wire               advance,
    output wire [      N-1:0] grant,
    output reg  [INDEX_W-1:0] grant_index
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

  // Encode the winner
  always @(*) begin : grant_encode
    integer i;

    grant_index = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_index = i[INDEX_W-1:0];
      end
    end
  end

  // Rotate priority past the winner
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else if (advance && (|request)) begin
      priority_reg <= {masked[N-2:0], masked[N-1]};
    end
  end

endmodule

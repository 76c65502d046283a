// Ranked round-robin arbiter

module mar_rt_arb #(
    parameter N = 4,
    parameter RANK_W = 3
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [       N-1:0] request,
    input  wire [N*RANK_W-1:0] rank,
    input  wire                advance,
    output wire [       N-1:0] grant
);

  wire [N-1:0] top_rank;

  // Keep the requests that no other request outranks
  genvar i;
  genvar j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_request
      wire [N-1:0] beaten;

      for (j = 0; j < N; j = j + 1) begin : g_other
        if (j == i) begin : g_self
          assign beaten[j] = 1'b0;
        end else begin : g_compare
          assign beaten[j] = request[j] && (rank[j*RANK_W+:RANK_W] > rank[i*RANK_W+:RANK_W]);
        end
      end
      assign top_rank[i] = request[i] && !(|beaten);
    end
  endgenerate

  mar_rt_rr #(
      .N(N)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .request(top_rank),
      .advance(advance),
      .grant(grant)
  );

endmodule

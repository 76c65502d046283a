// Synchronizer cell

module mar_sync_cell #(
    parameter WIDTH       = 1,
    parameter STAGES      = 2,
    parameter RESET_VALUE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];
  integer index;

  // Sample and shift
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < STAGES; index = index + 1) begin
        stage_reg[index] <= RESET_VALUE[WIDTH-1:0];
      end
    end else begin
      stage_reg[0] <= d;
      for (index = 1; index < STAGES; index = index + 1) begin
        stage_reg[index] <= stage_reg[index-1];
      end
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule

// Reset synchronizer

module mar_rst_sync #(
    parameter STAGES = 3
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n,
    output wire rst_ahead_n
);

  reg last_stage_reg;

  // Clocks run during reset, so the raw reset is sampled like any other input and
  // held low long enough to fill the chain.
  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(STAGES - 1),
      .RESET_VALUE(0)
  ) u_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (rst_in_n),
      .q    (rst_ahead_n)
  );

  // Keep the last stage out of the cell
  // A block that needs a copy of the synchronized reset at its own flop registers rst_ahead_n,
  // and that flop then equals rst_out_n in every cycle.
  always @(posedge clk) begin
    last_stage_reg <= rst_ahead_n;
  end

  assign rst_out_n = last_stage_reg;

endmodule

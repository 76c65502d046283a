// Reset synchronizer

module mar_rst_sync #(
    parameter STAGES = 3
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // Clocks run during reset, so the raw reset is sampled like any other input and
  // held low long enough to fill the chain.
  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(0)
  ) u_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (rst_in_n),
      .q    (rst_out_n)
  );

endmodule

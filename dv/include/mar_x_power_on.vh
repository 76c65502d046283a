// Power-on clocks and resets

  localparam MESH_HALF = 1176;
  localparam TILE_HALF = 1503;
  localparam RESET_CYCLES = 16;

  // Clocks and raw resets
  reg clk;
  reg tile_clk;
  reg mesh_raw_rst_n;
  reg tile_rst_n;
  wire rst_n;
  wire rst_ahead_n;

  initial clk = 1'b0;
  always #(MESH_HALF) clk = ~clk;

  initial tile_clk = 1'b0;
  always #(TILE_HALF) tile_clk = ~tile_clk;

  mar_rst_sync u_mesh_rst (
      .clk(clk),
      .rst_in_n(mesh_raw_rst_n),
      .rst_out_n(rst_n),
      .rst_ahead_n(rst_ahead_n)
  );

  // Hold both resets for the minimum, counted in the slower tile clock
  task release_resets;
    begin
      mesh_raw_rst_n = 1'b0;
      tile_rst_n = 1'b0;
      repeat (RESET_CYCLES) @(posedge tile_clk);
      @(negedge tile_clk);
      mesh_raw_rst_n = 1'b1;
      tile_rst_n = 1'b1;
    end
  endtask

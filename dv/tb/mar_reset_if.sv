// Clock and reset controls

interface mar_reset_if (
    input logic mesh_clk
);

  logic mesh_rst_n;
  logic mesh_domain_rst_n;
  logic [63:0] tile_rst_n;
  logic [63:0] irq;

endinterface

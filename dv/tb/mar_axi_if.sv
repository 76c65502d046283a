// AXI4 port signals

interface mar_axi_if #(
    parameter int ID_W = 8
) (
    input logic clk
);

  logic [ID_W-1:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic [3:0] awregion;
  logic awvalid;
  logic awready;

  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;

  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  logic [ID_W-1:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic [3:0] arregion;
  logic arvalid;
  logic arready;

  logic [ID_W-1:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Tile reset, for the memory model
  logic rst_n;

  // Tile reset after a three-stage synchronizer, as the tile domain sees it, and the same one
  // stage earlier, which a driver acting on a clock edge reads to see the reset of the cycle
  // it drives
  logic domain_rst_n;
  logic domain_rst_early_n;

endinterface

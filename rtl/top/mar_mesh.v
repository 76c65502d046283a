// Mesh top level

`include "mar_defs.vh"

module mar_mesh #(
    parameter MESH_X = 6,
    parameter MESH_Y = 6
) (
    input wire mesh_clk,
    input wire mesh_rst_n,
    input wire [MESH_X*MESH_Y-1:0] tile_clk,
    input wire [MESH_X*MESH_Y-1:0] tile_rst_n,
    input wire [(MESH_X*MESH_Y)*`MAR_AXI_ID_W-1:0] s_axi_awid,
    input wire [(MESH_X*MESH_Y)*`MAR_ADDR_W-1:0] s_axi_awaddr,
    input wire [(MESH_X*MESH_Y)*`MAR_LEN_W-1:0] s_axi_awlen,
    input wire [(MESH_X*MESH_Y)*`MAR_SIZE_W-1:0] s_axi_awsize,
    input wire [(MESH_X*MESH_Y)*`MAR_BURST_W-1:0] s_axi_awburst,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_awlock,
    input wire [(MESH_X*MESH_Y)*`MAR_CACHE_W-1:0] s_axi_awcache,
    input wire [(MESH_X*MESH_Y)*`MAR_PROT_W-1:0] s_axi_awprot,
    input wire [(MESH_X*MESH_Y)*`MAR_QOS_W-1:0] s_axi_awqos,
    input wire [(MESH_X*MESH_Y)*`MAR_REGION_W-1:0] s_axi_awregion,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_awvalid,
    output wire [(MESH_X*MESH_Y)-1:0] s_axi_awready,
    input wire [(MESH_X*MESH_Y)*`MAR_AXI_DATA_W-1:0] s_axi_wdata,
    input wire [(MESH_X*MESH_Y)*`MAR_AXI_STRB_W-1:0] s_axi_wstrb,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_wlast,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_wvalid,
    output wire [(MESH_X*MESH_Y)-1:0] s_axi_wready,
    output wire [(MESH_X*MESH_Y)*`MAR_AXI_ID_W-1:0] s_axi_bid,
    output wire [(MESH_X*MESH_Y)*`MAR_RESP_W-1:0] s_axi_bresp,
    output wire [(MESH_X*MESH_Y)-1:0] s_axi_bvalid,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_bready,
    input wire [(MESH_X*MESH_Y)*`MAR_AXI_ID_W-1:0] s_axi_arid,
    input wire [(MESH_X*MESH_Y)*`MAR_ADDR_W-1:0] s_axi_araddr,
    input wire [(MESH_X*MESH_Y)*`MAR_LEN_W-1:0] s_axi_arlen,
    input wire [(MESH_X*MESH_Y)*`MAR_SIZE_W-1:0] s_axi_arsize,
    input wire [(MESH_X*MESH_Y)*`MAR_BURST_W-1:0] s_axi_arburst,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_arlock,
    input wire [(MESH_X*MESH_Y)*`MAR_CACHE_W-1:0] s_axi_arcache,
    input wire [(MESH_X*MESH_Y)*`MAR_PROT_W-1:0] s_axi_arprot,
    input wire [(MESH_X*MESH_Y)*`MAR_QOS_W-1:0] s_axi_arqos,
    input wire [(MESH_X*MESH_Y)*`MAR_REGION_W-1:0] s_axi_arregion,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_arvalid,
    output wire [(MESH_X*MESH_Y)-1:0] s_axi_arready,
    output wire [(MESH_X*MESH_Y)*`MAR_AXI_ID_W-1:0] s_axi_rid,
    output wire [(MESH_X*MESH_Y)*`MAR_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [(MESH_X*MESH_Y)*`MAR_RESP_W-1:0] s_axi_rresp,
    output wire [(MESH_X*MESH_Y)-1:0] s_axi_rlast,
    output wire [(MESH_X*MESH_Y)-1:0] s_axi_rvalid,
    input wire [(MESH_X*MESH_Y)-1:0] s_axi_rready,
    output wire [(MESH_X*MESH_Y)*`MAR_M_ID_W-1:0] m_axi_awid,
    output wire [(MESH_X*MESH_Y)*`MAR_ADDR_W-1:0] m_axi_awaddr,
    output wire [(MESH_X*MESH_Y)*`MAR_LEN_W-1:0] m_axi_awlen,
    output wire [(MESH_X*MESH_Y)*`MAR_SIZE_W-1:0] m_axi_awsize,
    output wire [(MESH_X*MESH_Y)*`MAR_BURST_W-1:0] m_axi_awburst,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_awlock,
    output wire [(MESH_X*MESH_Y)*`MAR_CACHE_W-1:0] m_axi_awcache,
    output wire [(MESH_X*MESH_Y)*`MAR_PROT_W-1:0] m_axi_awprot,
    output wire [(MESH_X*MESH_Y)*`MAR_QOS_W-1:0] m_axi_awqos,
    output wire [(MESH_X*MESH_Y)*`MAR_REGION_W-1:0] m_axi_awregion,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_awvalid,
    input wire [(MESH_X*MESH_Y)-1:0] m_axi_awready,
    output wire [(MESH_X*MESH_Y)*`MAR_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [(MESH_X*MESH_Y)*`MAR_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_wlast,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_wvalid,
    input wire [(MESH_X*MESH_Y)-1:0] m_axi_wready,
    input wire [(MESH_X*MESH_Y)*`MAR_M_ID_W-1:0] m_axi_bid,
    input wire [(MESH_X*MESH_Y)*`MAR_RESP_W-1:0] m_axi_bresp,
    input wire [(MESH_X*MESH_Y)-1:0] m_axi_bvalid,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_bready,
    output wire [(MESH_X*MESH_Y)*`MAR_M_ID_W-1:0] m_axi_arid,
    output wire [(MESH_X*MESH_Y)*`MAR_ADDR_W-1:0] m_axi_araddr,
    output wire [(MESH_X*MESH_Y)*`MAR_LEN_W-1:0] m_axi_arlen,
    output wire [(MESH_X*MESH_Y)*`MAR_SIZE_W-1:0] m_axi_arsize,
    output wire [(MESH_X*MESH_Y)*`MAR_BURST_W-1:0] m_axi_arburst,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_arlock,
    output wire [(MESH_X*MESH_Y)*`MAR_CACHE_W-1:0] m_axi_arcache,
    output wire [(MESH_X*MESH_Y)*`MAR_PROT_W-1:0] m_axi_arprot,
    output wire [(MESH_X*MESH_Y)*`MAR_QOS_W-1:0] m_axi_arqos,
    output wire [(MESH_X*MESH_Y)*`MAR_REGION_W-1:0] m_axi_arregion,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_arvalid,
    input wire [(MESH_X*MESH_Y)-1:0] m_axi_arready,
    input wire [(MESH_X*MESH_Y)*`MAR_M_ID_W-1:0] m_axi_rid,
    input wire [(MESH_X*MESH_Y)*`MAR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [(MESH_X*MESH_Y)*`MAR_RESP_W-1:0] m_axi_rresp,
    input wire [(MESH_X*MESH_Y)-1:0] m_axi_rlast,
    input wire [(MESH_X*MESH_Y)-1:0] m_axi_rvalid,
    output wire [(MESH_X*MESH_Y)-1:0] m_axi_rready,
    input wire [(MESH_X*MESH_Y)-1:0] s_apb_psel,
    input wire [(MESH_X*MESH_Y)-1:0] s_apb_penable,
    input wire [(MESH_X*MESH_Y)-1:0] s_apb_pwrite,
    input wire [(MESH_X*MESH_Y)*`MAR_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [(MESH_X*MESH_Y)*`MAR_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [(MESH_X*MESH_Y)*`MAR_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [(MESH_X*MESH_Y)*3-1:0] s_apb_pprot,
    output wire [(MESH_X*MESH_Y)*`MAR_APB_DATA_W-1:0] s_apb_prdata,
    output wire [(MESH_X*MESH_Y)-1:0] s_apb_pready,
    output wire [(MESH_X*MESH_Y)-1:0] s_apb_pslverr,
    output wire [(MESH_X*MESH_Y)-1:0] irq
);

  localparam NODES = MESH_X * MESH_Y;
  localparam LINKS = NODES * `MAR_DIRS;

  wire rst_n;
  wire rst_ahead_n;

  // Words leaving each node, indexed node * 4 + direction
  wire [LINKS*`MAR_FWD_W-1:0] out_word;
  wire [LINKS*`MAR_REV_W-1:0] out_reverse;

  // Words entering each node
  wire [LINKS*`MAR_FWD_W-1:0] in_word;
  wire [LINKS*`MAR_REV_W-1:0] in_reverse;

  // Synchronize the mesh reset once for every node
  mar_rst_sync u_rst_sync (
      .clk(mesh_clk),
      .rst_in_n(mesh_rst_n),
      .rst_out_n(rst_n),
      .rst_ahead_n(rst_ahead_n)
  );

  genvar x;
  genvar y;
  genvar dir;
  generate
    for (y = 0; y < MESH_Y; y = y + 1) begin : g_row
      for (x = 0; x < MESH_X; x = x + 1) begin : g_col

        localparam [`MAR_COORD_W-1:0] COLUMN = x;
        localparam [`MAR_COORD_W-1:0] ROW = y;

        // Connect each direction to the neighbor or tie it off at the edge
        for (dir = 0; dir < `MAR_DIRS; dir = dir + 1) begin : g_dir
          localparam integer NX = (dir == `MAR_DIR_EAST) ? x + 1 : ((dir == `MAR_DIR_WEST) ? x - 1 : x);
          localparam integer NY = (dir == `MAR_DIR_NORTH) ? y + 1 : ((dir == `MAR_DIR_SOUTH) ? y - 1 : y);
          localparam integer OPPOSITE = (dir + 2) % `MAR_DIRS;
          localparam integer HERE = (y * MESH_X + x) * `MAR_DIRS + dir;
          localparam integer THERE = (NY * MESH_X + NX) * `MAR_DIRS + OPPOSITE;
          if (NX >= 0 && NX < MESH_X && NY >= 0 && NY < MESH_Y) begin : g_link
            mar_link_channel u_channel (
                .s_link_word(out_word[THERE*`MAR_FWD_W+:`MAR_FWD_W]),
                .s_link_reverse(in_reverse[THERE*`MAR_REV_W+:`MAR_REV_W]),
                .m_link_word(in_word[HERE*`MAR_FWD_W+:`MAR_FWD_W]),
                .m_link_reverse(out_reverse[HERE*`MAR_REV_W+:`MAR_REV_W])
            );
          end else begin : g_edge
            assign in_word[HERE*`MAR_FWD_W+:`MAR_FWD_W] = {`MAR_FWD_W{1'b0}};
            assign in_reverse[HERE*`MAR_REV_W+:`MAR_REV_W] = {`MAR_REV_W{1'b0}};
          end
        end

        // Node
        mar_node #(
            .MESH_X(MESH_X),
            .MESH_Y(MESH_Y)
        ) u_node (
            .clk(mesh_clk),
            .rst_n(rst_n),
            .rst_ahead_n(rst_ahead_n),
            .node_x(COLUMN),
            .node_y(ROW),
            .tile_clk(tile_clk[y*MESH_X+x]),
            .tile_rst_n(tile_rst_n[y*MESH_X+x]),
            .s_axi_awid(s_axi_awid[(y*MESH_X+x)*`MAR_AXI_ID_W+:`MAR_AXI_ID_W]),
            .s_axi_awaddr(s_axi_awaddr[(y*MESH_X+x)*`MAR_ADDR_W+:`MAR_ADDR_W]),
            .s_axi_awlen(s_axi_awlen[(y*MESH_X+x)*`MAR_LEN_W+:`MAR_LEN_W]),
            .s_axi_awsize(s_axi_awsize[(y*MESH_X+x)*`MAR_SIZE_W+:`MAR_SIZE_W]),
            .s_axi_awburst(s_axi_awburst[(y*MESH_X+x)*`MAR_BURST_W+:`MAR_BURST_W]),
            .s_axi_awlock(s_axi_awlock[(y*MESH_X+x)]),
            .s_axi_awcache(s_axi_awcache[(y*MESH_X+x)*`MAR_CACHE_W+:`MAR_CACHE_W]),
            .s_axi_awprot(s_axi_awprot[(y*MESH_X+x)*`MAR_PROT_W+:`MAR_PROT_W]),
            .s_axi_awqos(s_axi_awqos[(y*MESH_X+x)*`MAR_QOS_W+:`MAR_QOS_W]),
            .s_axi_awregion(s_axi_awregion[(y*MESH_X+x)*`MAR_REGION_W+:`MAR_REGION_W]),
            .s_axi_awvalid(s_axi_awvalid[(y*MESH_X+x)]),
            .s_axi_awready(s_axi_awready[(y*MESH_X+x)]),
            .s_axi_wdata(s_axi_wdata[(y*MESH_X+x)*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W]),
            .s_axi_wstrb(s_axi_wstrb[(y*MESH_X+x)*`MAR_AXI_STRB_W+:`MAR_AXI_STRB_W]),
            .s_axi_wlast(s_axi_wlast[(y*MESH_X+x)]),
            .s_axi_wvalid(s_axi_wvalid[(y*MESH_X+x)]),
            .s_axi_wready(s_axi_wready[(y*MESH_X+x)]),
            .s_axi_bid(s_axi_bid[(y*MESH_X+x)*`MAR_AXI_ID_W+:`MAR_AXI_ID_W]),
            .s_axi_bresp(s_axi_bresp[(y*MESH_X+x)*`MAR_RESP_W+:`MAR_RESP_W]),
            .s_axi_bvalid(s_axi_bvalid[(y*MESH_X+x)]),
            .s_axi_bready(s_axi_bready[(y*MESH_X+x)]),
            .s_axi_arid(s_axi_arid[(y*MESH_X+x)*`MAR_AXI_ID_W+:`MAR_AXI_ID_W]),
            .s_axi_araddr(s_axi_araddr[(y*MESH_X+x)*`MAR_ADDR_W+:`MAR_ADDR_W]),
            .s_axi_arlen(s_axi_arlen[(y*MESH_X+x)*`MAR_LEN_W+:`MAR_LEN_W]),
            .s_axi_arsize(s_axi_arsize[(y*MESH_X+x)*`MAR_SIZE_W+:`MAR_SIZE_W]),
            .s_axi_arburst(s_axi_arburst[(y*MESH_X+x)*`MAR_BURST_W+:`MAR_BURST_W]),
            .s_axi_arlock(s_axi_arlock[(y*MESH_X+x)]),
            .s_axi_arcache(s_axi_arcache[(y*MESH_X+x)*`MAR_CACHE_W+:`MAR_CACHE_W]),
            .s_axi_arprot(s_axi_arprot[(y*MESH_X+x)*`MAR_PROT_W+:`MAR_PROT_W]),
            .s_axi_arqos(s_axi_arqos[(y*MESH_X+x)*`MAR_QOS_W+:`MAR_QOS_W]),
            .s_axi_arregion(s_axi_arregion[(y*MESH_X+x)*`MAR_REGION_W+:`MAR_REGION_W]),
            .s_axi_arvalid(s_axi_arvalid[(y*MESH_X+x)]),
            .s_axi_arready(s_axi_arready[(y*MESH_X+x)]),
            .s_axi_rid(s_axi_rid[(y*MESH_X+x)*`MAR_AXI_ID_W+:`MAR_AXI_ID_W]),
            .s_axi_rdata(s_axi_rdata[(y*MESH_X+x)*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W]),
            .s_axi_rresp(s_axi_rresp[(y*MESH_X+x)*`MAR_RESP_W+:`MAR_RESP_W]),
            .s_axi_rlast(s_axi_rlast[(y*MESH_X+x)]),
            .s_axi_rvalid(s_axi_rvalid[(y*MESH_X+x)]),
            .s_axi_rready(s_axi_rready[(y*MESH_X+x)]),
            .m_axi_awid(m_axi_awid[(y*MESH_X+x)*`MAR_M_ID_W+:`MAR_M_ID_W]),
            .m_axi_awaddr(m_axi_awaddr[(y*MESH_X+x)*`MAR_ADDR_W+:`MAR_ADDR_W]),
            .m_axi_awlen(m_axi_awlen[(y*MESH_X+x)*`MAR_LEN_W+:`MAR_LEN_W]),
            .m_axi_awsize(m_axi_awsize[(y*MESH_X+x)*`MAR_SIZE_W+:`MAR_SIZE_W]),
            .m_axi_awburst(m_axi_awburst[(y*MESH_X+x)*`MAR_BURST_W+:`MAR_BURST_W]),
            .m_axi_awlock(m_axi_awlock[(y*MESH_X+x)]),
            .m_axi_awcache(m_axi_awcache[(y*MESH_X+x)*`MAR_CACHE_W+:`MAR_CACHE_W]),
            .m_axi_awprot(m_axi_awprot[(y*MESH_X+x)*`MAR_PROT_W+:`MAR_PROT_W]),
            .m_axi_awqos(m_axi_awqos[(y*MESH_X+x)*`MAR_QOS_W+:`MAR_QOS_W]),
            .m_axi_awregion(m_axi_awregion[(y*MESH_X+x)*`MAR_REGION_W+:`MAR_REGION_W]),
            .m_axi_awvalid(m_axi_awvalid[(y*MESH_X+x)]),
            .m_axi_awready(m_axi_awready[(y*MESH_X+x)]),
            .m_axi_wdata(m_axi_wdata[(y*MESH_X+x)*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W]),
            .m_axi_wstrb(m_axi_wstrb[(y*MESH_X+x)*`MAR_AXI_STRB_W+:`MAR_AXI_STRB_W]),
            .m_axi_wlast(m_axi_wlast[(y*MESH_X+x)]),
            .m_axi_wvalid(m_axi_wvalid[(y*MESH_X+x)]),
            .m_axi_wready(m_axi_wready[(y*MESH_X+x)]),
            .m_axi_bid(m_axi_bid[(y*MESH_X+x)*`MAR_M_ID_W+:`MAR_M_ID_W]),
            .m_axi_bresp(m_axi_bresp[(y*MESH_X+x)*`MAR_RESP_W+:`MAR_RESP_W]),
            .m_axi_bvalid(m_axi_bvalid[(y*MESH_X+x)]),
            .m_axi_bready(m_axi_bready[(y*MESH_X+x)]),
            .m_axi_arid(m_axi_arid[(y*MESH_X+x)*`MAR_M_ID_W+:`MAR_M_ID_W]),
            .m_axi_araddr(m_axi_araddr[(y*MESH_X+x)*`MAR_ADDR_W+:`MAR_ADDR_W]),
            .m_axi_arlen(m_axi_arlen[(y*MESH_X+x)*`MAR_LEN_W+:`MAR_LEN_W]),
            .m_axi_arsize(m_axi_arsize[(y*MESH_X+x)*`MAR_SIZE_W+:`MAR_SIZE_W]),
            .m_axi_arburst(m_axi_arburst[(y*MESH_X+x)*`MAR_BURST_W+:`MAR_BURST_W]),
            .m_axi_arlock(m_axi_arlock[(y*MESH_X+x)]),
            .m_axi_arcache(m_axi_arcache[(y*MESH_X+x)*`MAR_CACHE_W+:`MAR_CACHE_W]),
            .m_axi_arprot(m_axi_arprot[(y*MESH_X+x)*`MAR_PROT_W+:`MAR_PROT_W]),
            .m_axi_arqos(m_axi_arqos[(y*MESH_X+x)*`MAR_QOS_W+:`MAR_QOS_W]),
            .m_axi_arregion(m_axi_arregion[(y*MESH_X+x)*`MAR_REGION_W+:`MAR_REGION_W]),
            .m_axi_arvalid(m_axi_arvalid[(y*MESH_X+x)]),
            .m_axi_arready(m_axi_arready[(y*MESH_X+x)]),
            .m_axi_rid(m_axi_rid[(y*MESH_X+x)*`MAR_M_ID_W+:`MAR_M_ID_W]),
            .m_axi_rdata(m_axi_rdata[(y*MESH_X+x)*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W]),
            .m_axi_rresp(m_axi_rresp[(y*MESH_X+x)*`MAR_RESP_W+:`MAR_RESP_W]),
            .m_axi_rlast(m_axi_rlast[(y*MESH_X+x)]),
            .m_axi_rvalid(m_axi_rvalid[(y*MESH_X+x)]),
            .m_axi_rready(m_axi_rready[(y*MESH_X+x)]),
            .s_apb_psel(s_apb_psel[(y*MESH_X+x)]),
            .s_apb_penable(s_apb_penable[(y*MESH_X+x)]),
            .s_apb_pwrite(s_apb_pwrite[(y*MESH_X+x)]),
            .s_apb_paddr(s_apb_paddr[(y*MESH_X+x)*`MAR_APB_ADDR_W+:`MAR_APB_ADDR_W]),
            .s_apb_pwdata(s_apb_pwdata[(y*MESH_X+x)*`MAR_APB_DATA_W+:`MAR_APB_DATA_W]),
            .s_apb_pstrb(s_apb_pstrb[(y*MESH_X+x)*`MAR_APB_DATA_W/8+:`MAR_APB_DATA_W/8]),
            .s_apb_pprot(s_apb_pprot[(y*MESH_X+x)*3+:3]),
            .s_apb_prdata(s_apb_prdata[(y*MESH_X+x)*`MAR_APB_DATA_W+:`MAR_APB_DATA_W]),
            .s_apb_pready(s_apb_pready[(y*MESH_X+x)]),
            .s_apb_pslverr(s_apb_pslverr[(y*MESH_X+x)]),
            .irq(irq[y*MESH_X+x]),
            .s_link_word(in_word[(y*MESH_X+x)*`MAR_DIRS*`MAR_FWD_W+:`MAR_DIRS*`MAR_FWD_W]),
            .s_link_reverse(out_reverse[(y*MESH_X+x)*`MAR_DIRS*`MAR_REV_W+:`MAR_DIRS*`MAR_REV_W]),
            .m_link_word(out_word[(y*MESH_X+x)*`MAR_DIRS*`MAR_FWD_W+:`MAR_DIRS*`MAR_FWD_W]),
            .m_link_reverse(in_reverse[(y*MESH_X+x)*`MAR_DIRS*`MAR_REV_W+:`MAR_DIRS*`MAR_REV_W])
        );
      end
    end
  endgenerate

endmodule

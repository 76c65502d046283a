// Mesh testbench top

`timescale 1ps / 1ps
`include "mar_defs.vh"
`include "mar_axi_checker.sv"

module mar_tb_top;
  import mar_tb_pkg::*;

  parameter int MESH_X = 3;
  parameter int MESH_Y = 3;
  localparam int NODES = MESH_X * MESH_Y;
  localparam int MESH_PERIOD = 2353;

  logic mesh_clk;
  logic [NODES-1:0] tile_clk;
  logic [NODES-1:0] irq;
  logic [NODES*`MAR_AXI_ID_W-1:0] s_axi_awid;
  logic [NODES*`MAR_ADDR_W-1:0] s_axi_awaddr;
  logic [NODES*`MAR_LEN_W-1:0] s_axi_awlen;
  logic [NODES*`MAR_SIZE_W-1:0] s_axi_awsize;
  logic [NODES*`MAR_BURST_W-1:0] s_axi_awburst;
  logic [NODES-1:0] s_axi_awlock;
  logic [NODES*`MAR_CACHE_W-1:0] s_axi_awcache;
  logic [NODES*`MAR_PROT_W-1:0] s_axi_awprot;
  logic [NODES*`MAR_QOS_W-1:0] s_axi_awqos;
  logic [NODES*`MAR_REGION_W-1:0] s_axi_awregion;
  logic [NODES-1:0] s_axi_awvalid;
  logic [NODES*`MAR_AXI_DATA_W-1:0] s_axi_wdata;
  logic [NODES*`MAR_AXI_STRB_W-1:0] s_axi_wstrb;
  logic [NODES-1:0] s_axi_wlast;
  logic [NODES-1:0] s_axi_wvalid;
  logic [NODES-1:0] s_axi_bready;
  logic [NODES*`MAR_AXI_ID_W-1:0] s_axi_arid;
  logic [NODES*`MAR_ADDR_W-1:0] s_axi_araddr;
  logic [NODES*`MAR_LEN_W-1:0] s_axi_arlen;
  logic [NODES*`MAR_SIZE_W-1:0] s_axi_arsize;
  logic [NODES*`MAR_BURST_W-1:0] s_axi_arburst;
  logic [NODES-1:0] s_axi_arlock;
  logic [NODES*`MAR_CACHE_W-1:0] s_axi_arcache;
  logic [NODES*`MAR_PROT_W-1:0] s_axi_arprot;
  logic [NODES*`MAR_QOS_W-1:0] s_axi_arqos;
  logic [NODES*`MAR_REGION_W-1:0] s_axi_arregion;
  logic [NODES-1:0] s_axi_arvalid;
  logic [NODES-1:0] s_axi_rready;
  logic [NODES-1:0] s_axi_awready;
  logic [NODES-1:0] s_axi_wready;
  logic [NODES*`MAR_AXI_ID_W-1:0] s_axi_bid;
  logic [NODES*`MAR_RESP_W-1:0] s_axi_bresp;
  logic [NODES-1:0] s_axi_bvalid;
  logic [NODES-1:0] s_axi_arready;
  logic [NODES*`MAR_AXI_ID_W-1:0] s_axi_rid;
  logic [NODES*`MAR_AXI_DATA_W-1:0] s_axi_rdata;
  logic [NODES*`MAR_RESP_W-1:0] s_axi_rresp;
  logic [NODES-1:0] s_axi_rlast;
  logic [NODES-1:0] s_axi_rvalid;
  logic [NODES*`MAR_M_ID_W-1:0] m_axi_awid;
  logic [NODES*`MAR_ADDR_W-1:0] m_axi_awaddr;
  logic [NODES*`MAR_LEN_W-1:0] m_axi_awlen;
  logic [NODES*`MAR_SIZE_W-1:0] m_axi_awsize;
  logic [NODES*`MAR_BURST_W-1:0] m_axi_awburst;
  logic [NODES-1:0] m_axi_awlock;
  logic [NODES*`MAR_CACHE_W-1:0] m_axi_awcache;
  logic [NODES*`MAR_PROT_W-1:0] m_axi_awprot;
  logic [NODES*`MAR_QOS_W-1:0] m_axi_awqos;
  logic [NODES*`MAR_REGION_W-1:0] m_axi_awregion;
  logic [NODES-1:0] m_axi_awvalid;
  logic [NODES*`MAR_AXI_DATA_W-1:0] m_axi_wdata;
  logic [NODES*`MAR_AXI_STRB_W-1:0] m_axi_wstrb;
  logic [NODES-1:0] m_axi_wlast;
  logic [NODES-1:0] m_axi_wvalid;
  logic [NODES-1:0] m_axi_bready;
  logic [NODES*`MAR_M_ID_W-1:0] m_axi_arid;
  logic [NODES*`MAR_ADDR_W-1:0] m_axi_araddr;
  logic [NODES*`MAR_LEN_W-1:0] m_axi_arlen;
  logic [NODES*`MAR_SIZE_W-1:0] m_axi_arsize;
  logic [NODES*`MAR_BURST_W-1:0] m_axi_arburst;
  logic [NODES-1:0] m_axi_arlock;
  logic [NODES*`MAR_CACHE_W-1:0] m_axi_arcache;
  logic [NODES*`MAR_PROT_W-1:0] m_axi_arprot;
  logic [NODES*`MAR_QOS_W-1:0] m_axi_arqos;
  logic [NODES*`MAR_REGION_W-1:0] m_axi_arregion;
  logic [NODES-1:0] m_axi_arvalid;
  logic [NODES-1:0] m_axi_rready;
  logic [NODES-1:0] m_axi_awready;
  logic [NODES-1:0] m_axi_wready;
  logic [NODES*`MAR_M_ID_W-1:0] m_axi_bid;
  logic [NODES*`MAR_RESP_W-1:0] m_axi_bresp;
  logic [NODES-1:0] m_axi_bvalid;
  logic [NODES-1:0] m_axi_arready;
  logic [NODES*`MAR_M_ID_W-1:0] m_axi_rid;
  logic [NODES*`MAR_AXI_DATA_W-1:0] m_axi_rdata;
  logic [NODES*`MAR_RESP_W-1:0] m_axi_rresp;
  logic [NODES-1:0] m_axi_rlast;
  logic [NODES-1:0] m_axi_rvalid;
  logic [NODES-1:0] s_apb_psel;
  logic [NODES-1:0] s_apb_penable;
  logic [NODES-1:0] s_apb_pwrite;
  logic [NODES*`MAR_APB_ADDR_W-1:0] s_apb_paddr;
  logic [NODES*`MAR_APB_DATA_W-1:0] s_apb_pwdata;
  logic [NODES*4-1:0] s_apb_pstrb;
  logic [NODES*3-1:0] s_apb_pprot;
  logic [NODES*`MAR_APB_DATA_W-1:0] s_apb_prdata;
  logic [NODES-1:0] s_apb_pready;
  logic [NODES-1:0] s_apb_pslverr;

  mar_reset_if resets (.mesh_clk(mesh_clk));

  virtual mar_axi_if #(.ID_W(8)) manager_ports[NODES];
  virtual mar_axi_if #(.ID_W(14)) memory_ports[NODES];
  virtual mar_apb_if register_ports[NODES];

  // Drive the mesh clock
  initial begin
    mesh_clk = 1'b0;
    forever begin
      #(MESH_PERIOD / 2) mesh_clk = 1'b1;
      #(MESH_PERIOD - MESH_PERIOD / 2) mesh_clk = 1'b0;
    end
  end

  // Drive tile clocks, TILE_RATIO times the mesh period, each with its own phase
  genvar tile;
  generate
    for (tile = 0; tile < NODES; tile++) begin : g_tile
      mar_axi_if #(.ID_W(8)) s_axi (.clk(tile_clk[tile]));
      mar_axi_if #(.ID_W(14)) m_axi (.clk(tile_clk[tile]));
      mar_apb_if apb (.clk(mesh_clk));

      initial begin
        real ratio;
        int period;
        int phase;
        if (!$value$plusargs("TILE_RATIO=%f", ratio)) ratio = 1.0;
        period = int'(MESH_PERIOD * ratio);
        phase = (tile * 397 + 211) % period;
        tile_clk[tile] = 1'b0;
        #(phase);
        forever begin
          #(period / 2) tile_clk[tile] = 1'b1;
          #(period - period / 2) tile_clk[tile] = 1'b0;
        end
      end

      assign s_axi.rst_n = resets.tile_rst_n[tile];
      assign m_axi.rst_n = resets.tile_rst_n[tile];

      // Take the tile reset through three stages for the master, which shares it
      logic [2:0] tile_reset_chain;

      always @(posedge tile_clk[tile]) begin
        tile_reset_chain <= {tile_reset_chain[1:0], resets.tile_rst_n[tile]};
      end

      assign s_axi.domain_rst_n = tile_reset_chain[2];
      assign s_axi.domain_rst_early_n = tile_reset_chain[1];
      assign m_axi.domain_rst_n = tile_reset_chain[2];
      assign m_axi.domain_rst_early_n = tile_reset_chain[1];

      // Check the AXI rules on both ports of every tile
      mar_axi_checker #(
          .ID_W(8),
          .MANAGER_PORT(0)
      ) u_s_axi_checker (
          .port(s_axi),
          .mesh_rst_n(resets.mesh_rst_n),
          .tile(tile)
      );

      mar_axi_checker #(
          .ID_W(14),
          .MANAGER_PORT(1)
      ) u_m_axi_checker (
          .port(m_axi),
          .mesh_rst_n(resets.mesh_rst_n),
          .tile(tile)
      );

      assign s_axi_awid[tile*`MAR_AXI_ID_W+:`MAR_AXI_ID_W] = s_axi.awid;
      assign s_axi_awaddr[tile*`MAR_ADDR_W+:`MAR_ADDR_W] = s_axi.awaddr;
      assign s_axi_awlen[tile*`MAR_LEN_W+:`MAR_LEN_W] = s_axi.awlen;
      assign s_axi_awsize[tile*`MAR_SIZE_W+:`MAR_SIZE_W] = s_axi.awsize;
      assign s_axi_awburst[tile*`MAR_BURST_W+:`MAR_BURST_W] = s_axi.awburst;
      assign s_axi_awlock[tile] = s_axi.awlock;
      assign s_axi_awcache[tile*`MAR_CACHE_W+:`MAR_CACHE_W] = s_axi.awcache;
      assign s_axi_awprot[tile*`MAR_PROT_W+:`MAR_PROT_W] = s_axi.awprot;
      assign s_axi_awqos[tile*`MAR_QOS_W+:`MAR_QOS_W] = s_axi.awqos;
      assign s_axi_awregion[tile*`MAR_REGION_W+:`MAR_REGION_W] = s_axi.awregion;
      assign s_axi_awvalid[tile] = s_axi.awvalid;
      assign s_axi_wdata[tile*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W] = s_axi.wdata;
      assign s_axi_wstrb[tile*`MAR_AXI_STRB_W+:`MAR_AXI_STRB_W] = s_axi.wstrb;
      assign s_axi_wlast[tile] = s_axi.wlast;
      assign s_axi_wvalid[tile] = s_axi.wvalid;
      assign s_axi_bready[tile] = s_axi.bready;
      assign s_axi_arid[tile*`MAR_AXI_ID_W+:`MAR_AXI_ID_W] = s_axi.arid;
      assign s_axi_araddr[tile*`MAR_ADDR_W+:`MAR_ADDR_W] = s_axi.araddr;
      assign s_axi_arlen[tile*`MAR_LEN_W+:`MAR_LEN_W] = s_axi.arlen;
      assign s_axi_arsize[tile*`MAR_SIZE_W+:`MAR_SIZE_W] = s_axi.arsize;
      assign s_axi_arburst[tile*`MAR_BURST_W+:`MAR_BURST_W] = s_axi.arburst;
      assign s_axi_arlock[tile] = s_axi.arlock;
      assign s_axi_arcache[tile*`MAR_CACHE_W+:`MAR_CACHE_W] = s_axi.arcache;
      assign s_axi_arprot[tile*`MAR_PROT_W+:`MAR_PROT_W] = s_axi.arprot;
      assign s_axi_arqos[tile*`MAR_QOS_W+:`MAR_QOS_W] = s_axi.arqos;
      assign s_axi_arregion[tile*`MAR_REGION_W+:`MAR_REGION_W] = s_axi.arregion;
      assign s_axi_arvalid[tile] = s_axi.arvalid;
      assign s_axi_rready[tile] = s_axi.rready;
      assign s_axi.awready = s_axi_awready[tile];
      assign s_axi.wready = s_axi_wready[tile];
      assign s_axi.bid = s_axi_bid[tile*`MAR_AXI_ID_W+:`MAR_AXI_ID_W];
      assign s_axi.bresp = s_axi_bresp[tile*`MAR_RESP_W+:`MAR_RESP_W];
      assign s_axi.bvalid = s_axi_bvalid[tile];
      assign s_axi.arready = s_axi_arready[tile];
      assign s_axi.rid = s_axi_rid[tile*`MAR_AXI_ID_W+:`MAR_AXI_ID_W];
      assign s_axi.rdata = s_axi_rdata[tile*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W];
      assign s_axi.rresp = s_axi_rresp[tile*`MAR_RESP_W+:`MAR_RESP_W];
      assign s_axi.rlast = s_axi_rlast[tile];
      assign s_axi.rvalid = s_axi_rvalid[tile];
      assign m_axi.awid = m_axi_awid[tile*`MAR_M_ID_W+:`MAR_M_ID_W];
      assign m_axi.awaddr = m_axi_awaddr[tile*`MAR_ADDR_W+:`MAR_ADDR_W];
      assign m_axi.awlen = m_axi_awlen[tile*`MAR_LEN_W+:`MAR_LEN_W];
      assign m_axi.awsize = m_axi_awsize[tile*`MAR_SIZE_W+:`MAR_SIZE_W];
      assign m_axi.awburst = m_axi_awburst[tile*`MAR_BURST_W+:`MAR_BURST_W];
      assign m_axi.awlock = m_axi_awlock[tile];
      assign m_axi.awcache = m_axi_awcache[tile*`MAR_CACHE_W+:`MAR_CACHE_W];
      assign m_axi.awprot = m_axi_awprot[tile*`MAR_PROT_W+:`MAR_PROT_W];
      assign m_axi.awqos = m_axi_awqos[tile*`MAR_QOS_W+:`MAR_QOS_W];
      assign m_axi.awregion = m_axi_awregion[tile*`MAR_REGION_W+:`MAR_REGION_W];
      assign m_axi.awvalid = m_axi_awvalid[tile];
      assign m_axi.wdata = m_axi_wdata[tile*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W];
      assign m_axi.wstrb = m_axi_wstrb[tile*`MAR_AXI_STRB_W+:`MAR_AXI_STRB_W];
      assign m_axi.wlast = m_axi_wlast[tile];
      assign m_axi.wvalid = m_axi_wvalid[tile];
      assign m_axi.bready = m_axi_bready[tile];
      assign m_axi.arid = m_axi_arid[tile*`MAR_M_ID_W+:`MAR_M_ID_W];
      assign m_axi.araddr = m_axi_araddr[tile*`MAR_ADDR_W+:`MAR_ADDR_W];
      assign m_axi.arlen = m_axi_arlen[tile*`MAR_LEN_W+:`MAR_LEN_W];
      assign m_axi.arsize = m_axi_arsize[tile*`MAR_SIZE_W+:`MAR_SIZE_W];
      assign m_axi.arburst = m_axi_arburst[tile*`MAR_BURST_W+:`MAR_BURST_W];
      assign m_axi.arlock = m_axi_arlock[tile];
      assign m_axi.arcache = m_axi_arcache[tile*`MAR_CACHE_W+:`MAR_CACHE_W];
      assign m_axi.arprot = m_axi_arprot[tile*`MAR_PROT_W+:`MAR_PROT_W];
      assign m_axi.arqos = m_axi_arqos[tile*`MAR_QOS_W+:`MAR_QOS_W];
      assign m_axi.arregion = m_axi_arregion[tile*`MAR_REGION_W+:`MAR_REGION_W];
      assign m_axi.arvalid = m_axi_arvalid[tile];
      assign m_axi.rready = m_axi_rready[tile];
      assign m_axi_awready[tile] = m_axi.awready;
      assign m_axi_wready[tile] = m_axi.wready;
      assign m_axi_bid[tile*`MAR_M_ID_W+:`MAR_M_ID_W] = m_axi.bid;
      assign m_axi_bresp[tile*`MAR_RESP_W+:`MAR_RESP_W] = m_axi.bresp;
      assign m_axi_bvalid[tile] = m_axi.bvalid;
      assign m_axi_arready[tile] = m_axi.arready;
      assign m_axi_rid[tile*`MAR_M_ID_W+:`MAR_M_ID_W] = m_axi.rid;
      assign m_axi_rdata[tile*`MAR_AXI_DATA_W+:`MAR_AXI_DATA_W] = m_axi.rdata;
      assign m_axi_rresp[tile*`MAR_RESP_W+:`MAR_RESP_W] = m_axi.rresp;
      assign m_axi_rlast[tile] = m_axi.rlast;
      assign m_axi_rvalid[tile] = m_axi.rvalid;
      assign s_apb_psel[tile] = apb.psel;
      assign s_apb_penable[tile] = apb.penable;
      assign s_apb_pwrite[tile] = apb.pwrite;
      assign s_apb_paddr[tile*`MAR_APB_ADDR_W+:`MAR_APB_ADDR_W] = apb.paddr;
      assign s_apb_pwdata[tile*`MAR_APB_DATA_W+:`MAR_APB_DATA_W] = apb.pwdata;
      assign s_apb_pstrb[tile*4+:4] = apb.pstrb;
      assign s_apb_pprot[tile*3+:3] = apb.pprot;
      assign apb.prdata = s_apb_prdata[tile*`MAR_APB_DATA_W+:`MAR_APB_DATA_W];
      assign apb.pready = s_apb_pready[tile];
      assign apb.pslverr = s_apb_pslverr[tile];

      initial begin
        manager_ports[tile] = s_axi;
        memory_ports[tile] = m_axi;
        register_ports[tile] = apb;
      end
    end
  endgenerate

  // Design under test
  mar_mesh #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_mesh (
      .mesh_clk(mesh_clk),
      .mesh_rst_n(resets.mesh_rst_n),
      .tile_clk(tile_clk),
      .tile_rst_n(resets.tile_rst_n[NODES-1:0]),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_awready(s_axi_awready),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awready(m_axi_awready),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  assign resets.irq = 64'(irq);

  // Take the mesh reset through three stages, so that the tests know in which cycles the
  // mesh domain is in reset by the specification's synchronizer timing
  logic [2:0] mesh_reset_chain;

  always @(posedge mesh_clk) begin
    mesh_reset_chain <= {mesh_reset_chain[1:0], resets.mesh_rst_n};
  end

  assign resets.mesh_domain_rst_n = mesh_reset_chain[2];

  // Count mesh cycles for the probes
  always @(posedge mesh_clk) mar_probe::mesh_cycle <= mar_probe::mesh_cycle + 1;

  // Hold the bound assertions off until the first reset has reached every flop.
  // Flops start from random values, so nothing holds before the synchronized resets assert.
  initial begin
    $assertoff;
    wait (u_mesh.rst_n === 1'b0);
    repeat (16) @(posedge mesh_clk);
    $asserton;
  end

  // End a hung test as a failure
  string test_name = "smoke_rw";
  initial begin
    longint limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 400000;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("LABEL=%s", test_name));
    wait (mar_probe::mesh_cycle >= limit);
    $display("FAIL %s: watchdog expired after %0d mesh cycles", test_name, limit);
    $finish;
  end

  // Build the environment and run the named test
  initial begin
    mar_env env;
    mar_tests tests;
    string label;
    void'($value$plusargs("ERROR_PRINTS=%d", mar_log::print_limit));
    mar_probe::mesh_x = MESH_X;
    mar_probe::mesh_y = MESH_Y;
    void'($value$plusargs("TEST=%s", test_name));
    #1;
    env = new(MESH_X, MESH_Y, resets);
    for (int index = 0; index < NODES; index++) begin
      env.managers[index] = new(index, manager_ports[index], env.model);
      env.memories[index] = new(index, memory_ports[index], env.model);
      env.apbs[index] = new(index, register_ports[index]);
    end
    tests = new(env);
    if ($value$plusargs("LABEL=%s", label)) tests.label = label;
    tests.run(test_name);
    $finish;
  end

endmodule

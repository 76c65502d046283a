// Clock crossings of one tile

`include "mar_defs.vh"

module mar_cdc (
    input wire clk,
    input wire rst_n,
    input wire tile_clk,
    input wire tile_rst_n,
    output wire tile_isolated,
    input wire ni_drained,
    input wire [`MAR_AXI_ID_W-1:0] s_axi_awid,
    input wire [`MAR_ADDR_W-1:0] s_axi_awaddr,
    input wire [`MAR_LEN_W-1:0] s_axi_awlen,
    input wire [`MAR_SIZE_W-1:0] s_axi_awsize,
    input wire [`MAR_BURST_W-1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [`MAR_CACHE_W-1:0] s_axi_awcache,
    input wire [`MAR_PROT_W-1:0] s_axi_awprot,
    input wire [`MAR_QOS_W-1:0] s_axi_awqos,
    input wire [`MAR_REGION_W-1:0] s_axi_awregion,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [`MAR_AXI_DATA_W-1:0] s_axi_wdata,
    input wire [`MAR_AXI_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [`MAR_AXI_ID_W-1:0] s_axi_bid,
    output wire [`MAR_RESP_W-1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [`MAR_AXI_ID_W-1:0] s_axi_arid,
    input wire [`MAR_ADDR_W-1:0] s_axi_araddr,
    input wire [`MAR_LEN_W-1:0] s_axi_arlen,
    input wire [`MAR_SIZE_W-1:0] s_axi_arsize,
    input wire [`MAR_BURST_W-1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [`MAR_CACHE_W-1:0] s_axi_arcache,
    input wire [`MAR_PROT_W-1:0] s_axi_arprot,
    input wire [`MAR_QOS_W-1:0] s_axi_arqos,
    input wire [`MAR_REGION_W-1:0] s_axi_arregion,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [`MAR_AXI_ID_W-1:0] s_axi_rid,
    output wire [`MAR_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [`MAR_RESP_W-1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    output wire [`MAR_M_ID_W-1:0] m_axi_awid,
    output wire [`MAR_ADDR_W-1:0] m_axi_awaddr,
    output wire [`MAR_LEN_W-1:0] m_axi_awlen,
    output wire [`MAR_SIZE_W-1:0] m_axi_awsize,
    output wire [`MAR_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [`MAR_CACHE_W-1:0] m_axi_awcache,
    output wire [`MAR_PROT_W-1:0] m_axi_awprot,
    output wire [`MAR_QOS_W-1:0] m_axi_awqos,
    output wire [`MAR_REGION_W-1:0] m_axi_awregion,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`MAR_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`MAR_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`MAR_M_ID_W-1:0] m_axi_bid,
    input wire [`MAR_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`MAR_M_ID_W-1:0] m_axi_arid,
    output wire [`MAR_ADDR_W-1:0] m_axi_araddr,
    output wire [`MAR_LEN_W-1:0] m_axi_arlen,
    output wire [`MAR_SIZE_W-1:0] m_axi_arsize,
    output wire [`MAR_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [`MAR_CACHE_W-1:0] m_axi_arcache,
    output wire [`MAR_PROT_W-1:0] m_axi_arprot,
    output wire [`MAR_QOS_W-1:0] m_axi_arqos,
    output wire [`MAR_REGION_W-1:0] m_axi_arregion,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`MAR_M_ID_W-1:0] m_axi_rid,
    input wire [`MAR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`MAR_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    output wire [`MAR_AXI_ID_W-1:0] m_req_awid,
    output wire [`MAR_ADDR_W-1:0] m_req_awaddr,
    output wire [`MAR_LEN_W-1:0] m_req_awlen,
    output wire [`MAR_SIZE_W-1:0] m_req_awsize,
    output wire [`MAR_BURST_W-1:0] m_req_awburst,
    output wire m_req_awlock,
    output wire [`MAR_CACHE_W-1:0] m_req_awcache,
    output wire [`MAR_PROT_W-1:0] m_req_awprot,
    output wire [`MAR_QOS_W-1:0] m_req_awqos,
    output wire [`MAR_REGION_W-1:0] m_req_awregion,
    output wire m_req_awvalid,
    input wire m_req_awready,
    output wire [`MAR_AXI_DATA_W-1:0] m_req_wdata,
    output wire [`MAR_AXI_STRB_W-1:0] m_req_wstrb,
    output wire m_req_wlast,
    output wire m_req_wvalid,
    input wire m_req_wready,
    input wire [`MAR_AXI_ID_W-1:0] m_req_bid,
    input wire [`MAR_RESP_W-1:0] m_req_bresp,
    input wire m_req_bvalid,
    output wire m_req_bready,
    output wire [`MAR_AXI_ID_W-1:0] m_req_arid,
    output wire [`MAR_ADDR_W-1:0] m_req_araddr,
    output wire [`MAR_LEN_W-1:0] m_req_arlen,
    output wire [`MAR_SIZE_W-1:0] m_req_arsize,
    output wire [`MAR_BURST_W-1:0] m_req_arburst,
    output wire m_req_arlock,
    output wire [`MAR_CACHE_W-1:0] m_req_arcache,
    output wire [`MAR_PROT_W-1:0] m_req_arprot,
    output wire [`MAR_QOS_W-1:0] m_req_arqos,
    output wire [`MAR_REGION_W-1:0] m_req_arregion,
    output wire m_req_arvalid,
    input wire m_req_arready,
    input wire [`MAR_AXI_ID_W-1:0] m_req_rid,
    input wire [`MAR_AXI_DATA_W-1:0] m_req_rdata,
    input wire [`MAR_RESP_W-1:0] m_req_rresp,
    input wire m_req_rlast,
    input wire m_req_rvalid,
    output wire m_req_rready,
    input wire [`MAR_M_ID_W-1:0] s_tgt_awid,
    input wire [`MAR_ADDR_W-1:0] s_tgt_awaddr,
    input wire [`MAR_LEN_W-1:0] s_tgt_awlen,
    input wire [`MAR_SIZE_W-1:0] s_tgt_awsize,
    input wire [`MAR_BURST_W-1:0] s_tgt_awburst,
    input wire s_tgt_awlock,
    input wire [`MAR_CACHE_W-1:0] s_tgt_awcache,
    input wire [`MAR_PROT_W-1:0] s_tgt_awprot,
    input wire [`MAR_QOS_W-1:0] s_tgt_awqos,
    input wire [`MAR_REGION_W-1:0] s_tgt_awregion,
    input wire s_tgt_awvalid,
    output wire s_tgt_awready,
    input wire [`MAR_AXI_DATA_W-1:0] s_tgt_wdata,
    input wire [`MAR_AXI_STRB_W-1:0] s_tgt_wstrb,
    input wire s_tgt_wlast,
    input wire s_tgt_wvalid,
    output wire s_tgt_wready,
    output wire [`MAR_M_ID_W-1:0] s_tgt_bid,
    output wire [`MAR_RESP_W-1:0] s_tgt_bresp,
    output wire s_tgt_bvalid,
    input wire s_tgt_bready,
    input wire [`MAR_M_ID_W-1:0] s_tgt_arid,
    input wire [`MAR_ADDR_W-1:0] s_tgt_araddr,
    input wire [`MAR_LEN_W-1:0] s_tgt_arlen,
    input wire [`MAR_SIZE_W-1:0] s_tgt_arsize,
    input wire [`MAR_BURST_W-1:0] s_tgt_arburst,
    input wire s_tgt_arlock,
    input wire [`MAR_CACHE_W-1:0] s_tgt_arcache,
    input wire [`MAR_PROT_W-1:0] s_tgt_arprot,
    input wire [`MAR_QOS_W-1:0] s_tgt_arqos,
    input wire [`MAR_REGION_W-1:0] s_tgt_arregion,
    input wire s_tgt_arvalid,
    output wire s_tgt_arready,
    output wire [`MAR_M_ID_W-1:0] s_tgt_rid,
    output wire [`MAR_AXI_DATA_W-1:0] s_tgt_rdata,
    output wire [`MAR_RESP_W-1:0] s_tgt_rresp,
    output wire s_tgt_rlast,
    output wire s_tgt_rvalid,
    input wire s_tgt_rready
);

  localparam AS_W = `MAR_AXI_ID_W + `MAR_ADDR_W + `MAR_LEN_W + `MAR_SIZE_W + `MAR_BURST_W + 1 +
      `MAR_CACHE_W + `MAR_PROT_W + `MAR_QOS_W + `MAR_REGION_W;
  localparam AM_W = AS_W - `MAR_AXI_ID_W + `MAR_M_ID_W;
  localparam W_W = `MAR_AXI_DATA_W + `MAR_AXI_STRB_W + 1;
  localparam BM_W = `MAR_M_ID_W + `MAR_RESP_W;
  localparam RM_W = `MAR_M_ID_W + `MAR_AXI_DATA_W + `MAR_RESP_W + 1;
  localparam SUB_CHANNELS = 5;
  localparam CHANNELS = 10;

  // Resets seen in each domain
  wire tile_reset_n;
  wire tile_up_mesh;
  // The crossings take both resets from the last synchronizer stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire tile_reset_ahead_n;
  wire tile_up_mesh_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mesh_up;
  wire mesh_running;
  wire tile_down;
  wire isolated_tile;
  wire tile_port_open;
  reg tile_isolated_reg;
  reg closed_seen_reg;
  reg tile_up_last_reg;
  wire crossing_clean;
  wire [CHANNELS-1:0] mesh_open;
  wire [CHANNELS-1:0] tile_open;
  wire [CHANNELS-1:0] mesh_frozen;
  wire [CHANNELS-1:0] tile_frozen;

  // Manager crossings
  wire maw_s_ready;
  wire maw_m_valid;
  wire maw_m_ready;
  wire [AM_W-1:0] maw_m_data;
  wire mw_s_ready;
  wire mw_m_valid;
  wire mw_m_ready;
  wire [W_W-1:0] mw_m_data;
  wire mar_s_ready;
  wire mar_m_valid;
  wire mar_m_ready;
  wire [AM_W-1:0] mar_m_data;
  wire mb_s_valid;
  wire mb_s_ready;
  wire [BM_W-1:0] mb_s_data;
  wire mb_m_valid;
  wire [BM_W-1:0] mb_m_data;
  wire mr_s_valid;
  wire mr_s_ready;
  wire [RM_W-1:0] mr_s_data;
  wire mr_m_valid;
  wire [RM_W-1:0] mr_m_data;

  // Synchronize the tile reset in its own clock
  mar_rst_sync u_tile_rst_sync (
      .clk(tile_clk),
      .rst_in_n(tile_rst_n),
      .rst_out_n(tile_reset_n),
      .rst_ahead_n(tile_reset_ahead_n)
  );

  // See the raw tile reset in the mesh clock, so isolation does not wait for the tile clock
  mar_rst_sync u_tile_rst_mesh (
      .clk(clk),
      .rst_in_n(tile_rst_n),
      .rst_out_n(tile_up_mesh),
      .rst_ahead_n(tile_up_mesh_ahead)
  );

  // See the mesh reset and isolation in the tile clock
  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(0)
  ) u_mesh_up_sync (
      .clk(tile_clk),
      .rst_n(tile_reset_n),
      .d(rst_n),
      .q(mesh_up)
  );

  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1)
  ) u_isolated_sync (
      .clk(tile_clk),
      .rst_n(tile_reset_n),
      .d(tile_isolated_reg),
      .q(isolated_tile)
  );

  // Also take a frozen crossing half as a reset of the other domain. The freeze is held until
  // it is acknowledged, so a reset too short for the direct synchronizer is still seen.
  assign mesh_running = mesh_up && !(|tile_frozen);
  assign tile_down = !tile_up_mesh || (|mesh_frozen);

  // Isolate the tile until its crossing has closed and reopened and no old work is left
  // A mesh reset loads the tile reset state, so a mesh reset alone leaves the flag clear.
  assign crossing_clean = &mesh_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_isolated_reg <= tile_down;
    end else if (tile_down) begin
      tile_isolated_reg <= 1'b1;
    end else if (closed_seen_reg && crossing_clean && ni_drained) begin
      tile_isolated_reg <= 1'b0;
    end
  end

  // Require the crossing to freeze after each new tile reset, so a short reset cannot end the
  // isolation before the FIFO handshakes have started
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_up_last_reg <= tile_up_mesh;
      closed_seen_reg  <= tile_up_mesh || (|mesh_frozen);
    end else begin
      tile_up_last_reg <= tile_up_mesh;
      if (|mesh_frozen) begin
        closed_seen_reg <= 1'b1;
      end else if (!tile_up_mesh && tile_up_last_reg) begin
        closed_seen_reg <= 1'b0;
      end
    end
  end

  assign tile_isolated  = tile_isolated_reg;

  // Open the subordinate port only when both domains and every crossing half are up
  assign tile_port_open = tile_reset_n && mesh_running && !isolated_tile && (&tile_open);

  mar_cdc_sub #(
      .CHANNELS(SUB_CHANNELS)
  ) u_sub (
      .clk(clk),
      .rst_n(rst_n),
      .tile_clk(tile_clk),
      .tile_rst_n(tile_reset_n),
      .mesh_running(mesh_running),
      .port_open(tile_port_open),
      .tile_isolated(tile_isolated_reg),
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
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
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
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_req_awid(m_req_awid),
      .m_req_awaddr(m_req_awaddr),
      .m_req_awlen(m_req_awlen),
      .m_req_awsize(m_req_awsize),
      .m_req_awburst(m_req_awburst),
      .m_req_awlock(m_req_awlock),
      .m_req_awcache(m_req_awcache),
      .m_req_awprot(m_req_awprot),
      .m_req_awqos(m_req_awqos),
      .m_req_awregion(m_req_awregion),
      .m_req_awvalid(m_req_awvalid),
      .m_req_awready(m_req_awready),
      .m_req_wdata(m_req_wdata),
      .m_req_wstrb(m_req_wstrb),
      .m_req_wlast(m_req_wlast),
      .m_req_wvalid(m_req_wvalid),
      .m_req_wready(m_req_wready),
      .m_req_bid(m_req_bid),
      .m_req_bresp(m_req_bresp),
      .m_req_bvalid(m_req_bvalid),
      .m_req_bready(m_req_bready),
      .m_req_arid(m_req_arid),
      .m_req_araddr(m_req_araddr),
      .m_req_arlen(m_req_arlen),
      .m_req_arsize(m_req_arsize),
      .m_req_arburst(m_req_arburst),
      .m_req_arlock(m_req_arlock),
      .m_req_arcache(m_req_arcache),
      .m_req_arprot(m_req_arprot),
      .m_req_arqos(m_req_arqos),
      .m_req_arregion(m_req_arregion),
      .m_req_arvalid(m_req_arvalid),
      .m_req_arready(m_req_arready),
      .m_req_rid(m_req_rid),
      .m_req_rdata(m_req_rdata),
      .m_req_rresp(m_req_rresp),
      .m_req_rlast(m_req_rlast),
      .m_req_rvalid(m_req_rvalid),
      .m_req_rready(m_req_rready),
      .tile_frozen(tile_frozen[SUB_CHANNELS-1:0]),
      .tile_open(tile_open[SUB_CHANNELS-1:0]),
      .mesh_frozen(mesh_frozen[SUB_CHANNELS-1:0]),
      .mesh_open(mesh_open[SUB_CHANNELS-1:0])
  );

  // Manager AW
  assign s_tgt_awready = maw_s_ready && !tile_isolated_reg;

  mar_cdc_fifo #(
      .WIDTH(AM_W)
  ) u_m_aw (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .s_valid(s_tgt_awvalid && !tile_isolated_reg),
      .s_ready(maw_s_ready),
      .s_data({
        s_tgt_awid,
        s_tgt_awaddr,
        s_tgt_awlen,
        s_tgt_awsize,
        s_tgt_awburst,
        s_tgt_awlock,
        s_tgt_awcache,
        s_tgt_awprot,
        s_tgt_awqos,
        s_tgt_awregion
      }),
      .wr_frozen(mesh_frozen[5]),
      .wr_open(mesh_open[5]),
      .rd_clk(tile_clk),
      .rd_rst_n(tile_reset_n),
      .m_valid(maw_m_valid),
      .m_ready(maw_m_ready),
      .m_data(maw_m_data),
      .rd_frozen(tile_frozen[5]),
      .rd_open(tile_open[5])
  );

  // Manager W
  assign s_tgt_wready = mw_s_ready && !tile_isolated_reg;

  mar_cdc_fifo #(
      .WIDTH(W_W)
  ) u_m_w (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .s_valid(s_tgt_wvalid && !tile_isolated_reg),
      .s_ready(mw_s_ready),
      .s_data({s_tgt_wdata, s_tgt_wstrb, s_tgt_wlast}),
      .wr_frozen(mesh_frozen[6]),
      .wr_open(mesh_open[6]),
      .rd_clk(tile_clk),
      .rd_rst_n(tile_reset_n),
      .m_valid(mw_m_valid),
      .m_ready(mw_m_ready),
      .m_data(mw_m_data),
      .rd_frozen(tile_frozen[6]),
      .rd_open(tile_open[6])
  );

  // Manager AR
  assign s_tgt_arready = mar_s_ready && !tile_isolated_reg;

  mar_cdc_fifo #(
      .WIDTH(AM_W)
  ) u_m_ar (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .s_valid(s_tgt_arvalid && !tile_isolated_reg),
      .s_ready(mar_s_ready),
      .s_data({
        s_tgt_arid,
        s_tgt_araddr,
        s_tgt_arlen,
        s_tgt_arsize,
        s_tgt_arburst,
        s_tgt_arlock,
        s_tgt_arcache,
        s_tgt_arprot,
        s_tgt_arqos,
        s_tgt_arregion
      }),
      .wr_frozen(mesh_frozen[7]),
      .wr_open(mesh_open[7]),
      .rd_clk(tile_clk),
      .rd_rst_n(tile_reset_n),
      .m_valid(mar_m_valid),
      .m_ready(mar_m_ready),
      .m_data(mar_m_data),
      .rd_frozen(tile_frozen[7]),
      .rd_open(tile_open[7])
  );

  // Manager B
  mar_cdc_fifo #(
      .WIDTH(BM_W)
  ) u_m_b (
      .wr_clk(tile_clk),
      .wr_rst_n(tile_reset_n),
      .s_valid(mb_s_valid),
      .s_ready(mb_s_ready),
      .s_data(mb_s_data),
      .wr_frozen(tile_frozen[8]),
      .wr_open(tile_open[8]),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .m_valid(mb_m_valid),
      .m_ready(s_tgt_bready && !tile_isolated_reg),
      .m_data(mb_m_data),
      .rd_frozen(mesh_frozen[8]),
      .rd_open(mesh_open[8])
  );

  assign s_tgt_bvalid = mb_m_valid && !tile_isolated_reg;
  assign {s_tgt_bid, s_tgt_bresp} = mb_m_data;

  // Manager R
  mar_cdc_fifo #(
      .WIDTH(RM_W)
  ) u_m_r (
      .wr_clk(tile_clk),
      .wr_rst_n(tile_reset_n),
      .s_valid(mr_s_valid),
      .s_ready(mr_s_ready),
      .s_data(mr_s_data),
      .wr_frozen(tile_frozen[9]),
      .wr_open(tile_open[9]),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .m_valid(mr_m_valid),
      .m_ready(s_tgt_rready && !tile_isolated_reg),
      .m_data(mr_m_data),
      .rd_frozen(mesh_frozen[9]),
      .rd_open(mesh_open[9])
  );

  assign s_tgt_rvalid = mr_m_valid && !tile_isolated_reg;
  assign {s_tgt_rid, s_tgt_rdata, s_tgt_rresp, s_tgt_rlast} = mr_m_data;

  // Manager port stage and mesh reset record
  mar_cdc_mgr u_mgr (
      .clk(tile_clk),
      .rst_n(tile_reset_n),
      .mesh_running(mesh_running),
      .s_aw_valid(maw_m_valid),
      .s_aw_ready(maw_m_ready),
      .s_aw_data(maw_m_data),
      .s_w_valid(mw_m_valid),
      .s_w_ready(mw_m_ready),
      .s_w_data(mw_m_data),
      .s_ar_valid(mar_m_valid),
      .s_ar_ready(mar_m_ready),
      .s_ar_data(mar_m_data),
      .m_b_valid(mb_s_valid),
      .m_b_ready(mb_s_ready),
      .m_b_data(mb_s_data),
      .m_r_valid(mr_s_valid),
      .m_r_ready(mr_s_ready),
      .m_r_data(mr_s_data),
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
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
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
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

endmodule

// Subordinate port crossings

`include "mar_defs.vh"

module mar_cdc_sub #(
    parameter CHANNELS = 5
) (
    input wire clk,
    input wire rst_n,
    input wire tile_clk,
    input wire tile_rst_n,
    input wire mesh_running,
    input wire port_open,
    input wire tile_isolated,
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
    output wire [CHANNELS-1:0] tile_frozen,
    output wire [CHANNELS-1:0] tile_open,
    output wire [CHANNELS-1:0] mesh_frozen,
    output wire [CHANNELS-1:0] mesh_open
);

  localparam AS_W = `MAR_AXI_ID_W + `MAR_ADDR_W + `MAR_LEN_W + `MAR_SIZE_W + `MAR_BURST_W + 1 +
      `MAR_CACHE_W + `MAR_PROT_W + `MAR_QOS_W + `MAR_REGION_W;
  localparam W_W = `MAR_AXI_DATA_W + `MAR_AXI_STRB_W + 1;
  localparam BS_W = `MAR_AXI_ID_W + `MAR_RESP_W;
  localparam RS_W = `MAR_AXI_ID_W + `MAR_AXI_DATA_W + `MAR_RESP_W + 1;
  localparam OWED_W = 9;

  // Subordinate port record
  reg drop_reg;
  reg [OWED_W-1:0] w_owed_reg;
  reg [OWED_W-1:0] w_owed_next;
  wire w_owed;
  wire w_allowed;
  wire aw_handshake;
  wire wlast_handshake;

  // FIFO handshakes
  wire saw_s_ready;
  wire saw_m_valid;
  wire [AS_W-1:0] saw_m_data;
  wire sw_s_ready;
  wire sw_m_valid;
  wire [W_W-1:0] sw_m_data;
  wire sar_s_ready;
  wire sar_m_valid;
  wire [AS_W-1:0] sar_m_data;
  wire sb_s_ready;
  wire sb_m_valid;
  wire sb_m_ready;
  reg sb_hold_valid_reg;
  reg [BS_W-1:0] sb_hold_reg;
  wire [BS_W-1:0] sb_m_data;
  wire sr_s_ready;
  wire sr_m_valid;
  wire sr_m_ready;
  reg sr_hold_valid_reg;
  reg [RS_W-1:0] sr_hold_reg;
  wire [RS_W-1:0] sr_m_data;

  // Count W bursts owed against accepted AWs
  // A W beat is taken only for an AW already taken, or taken in the same cycle. Beats taken
  // ahead of their AW could be lost in a mesh reset that leaves nothing owed, and the AW would
  // then be paired with the next burst's beats.
  assign w_owed = w_owed_reg != {OWED_W{1'b0}};
  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign w_allowed = w_owed || aw_handshake;
  assign wlast_handshake = s_axi_wvalid && s_axi_wready && s_axi_wlast;

  always @(*) begin
    w_owed_next = w_owed_reg;
    if (aw_handshake && !wlast_handshake) begin
      w_owed_next = w_owed_reg + 1'b1;
    end else if (wlast_handshake && !aw_handshake) begin
      w_owed_next = w_owed_reg - 1'b1;
    end
  end

  // Drop the rest of every burst that was open when the mesh reset
  always @(posedge tile_clk) begin
    if (!tile_rst_n) begin
      w_owed_reg <= {OWED_W{1'b0}};
      drop_reg   <= 1'b0;
    end else begin
      w_owed_reg <= w_owed_next;
      drop_reg   <= !mesh_running || (drop_reg && (w_owed_next != {OWED_W{1'b0}}));
    end
  end

  // Subordinate port ready
  // While dropping, the owed W beats are taken without a push and no AW is taken.
  assign s_axi_awready = port_open && !drop_reg && saw_s_ready;
  assign s_axi_wready  = port_open && (drop_reg ? w_owed : w_allowed && sw_s_ready);
  assign s_axi_arready = port_open && sar_s_ready;

  // Subordinate AW
  mar_cdc_fifo #(
      .WIDTH(AS_W)
  ) u_s_aw (
      .wr_clk(tile_clk),
      .wr_rst_n(tile_rst_n),
      .s_valid(s_axi_awvalid && port_open && !drop_reg),
      .s_ready(saw_s_ready),
      .s_data({
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awlock,
        s_axi_awcache,
        s_axi_awprot,
        s_axi_awqos,
        s_axi_awregion
      }),
      .wr_frozen(tile_frozen[0]),
      .wr_open(tile_open[0]),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .m_valid(saw_m_valid),
      .m_ready(m_req_awready && !tile_isolated),
      .m_data(saw_m_data),
      .rd_frozen(mesh_frozen[0]),
      .rd_open(mesh_open[0])
  );

  assign m_req_awvalid = saw_m_valid && !tile_isolated;
  assign {m_req_awid, m_req_awaddr, m_req_awlen, m_req_awsize, m_req_awburst, m_req_awlock,
          m_req_awcache, m_req_awprot, m_req_awqos, m_req_awregion} = saw_m_data;

  // Subordinate W
  mar_cdc_fifo #(
      .WIDTH(W_W)
  ) u_s_w (
      .wr_clk(tile_clk),
      .wr_rst_n(tile_rst_n),
      .s_valid(s_axi_wvalid && port_open && !drop_reg && w_allowed),
      .s_ready(sw_s_ready),
      .s_data({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .wr_frozen(tile_frozen[1]),
      .wr_open(tile_open[1]),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .m_valid(sw_m_valid),
      .m_ready(m_req_wready && !tile_isolated),
      .m_data(sw_m_data),
      .rd_frozen(mesh_frozen[1]),
      .rd_open(mesh_open[1])
  );

  assign m_req_wvalid = sw_m_valid && !tile_isolated;
  assign {m_req_wdata, m_req_wstrb, m_req_wlast} = sw_m_data;

  // Subordinate AR
  mar_cdc_fifo #(
      .WIDTH(AS_W)
  ) u_s_ar (
      .wr_clk(tile_clk),
      .wr_rst_n(tile_rst_n),
      .s_valid(s_axi_arvalid && port_open),
      .s_ready(sar_s_ready),
      .s_data({
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_arlock,
        s_axi_arcache,
        s_axi_arprot,
        s_axi_arqos,
        s_axi_arregion
      }),
      .wr_frozen(tile_frozen[2]),
      .wr_open(tile_open[2]),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .m_valid(sar_m_valid),
      .m_ready(m_req_arready && !tile_isolated),
      .m_data(sar_m_data),
      .rd_frozen(mesh_frozen[2]),
      .rd_open(mesh_open[2])
  );

  assign m_req_arvalid = sar_m_valid && !tile_isolated;
  assign {m_req_arid, m_req_araddr, m_req_arlen, m_req_arsize, m_req_arburst, m_req_arlock,
          m_req_arcache, m_req_arprot, m_req_arqos, m_req_arregion} = sar_m_data;

  // Subordinate B
  // An isolated tile gets no response from before its reset, so they are taken and dropped.
  assign m_req_bready = rst_n && (tile_isolated || sb_s_ready);

  mar_cdc_fifo #(
      .WIDTH(BS_W)
  ) u_s_b (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .s_valid(m_req_bvalid && !tile_isolated),
      .s_ready(sb_s_ready),
      .s_data({m_req_bid, m_req_bresp}),
      .wr_frozen(mesh_frozen[3]),
      .wr_open(mesh_open[3]),
      .rd_clk(tile_clk),
      .rd_rst_n(tile_rst_n),
      .m_valid(sb_m_valid),
      .m_ready(sb_m_ready),
      .m_data(sb_m_data),
      .rd_frozen(tile_frozen[3]),
      .rd_open(tile_open[3])
  );

  // Hold a presented B through a mesh reset, which closes the FIFO behind it
  assign sb_m_ready = !sb_hold_valid_reg || s_axi_bready;

  always @(posedge tile_clk) begin
    if (!tile_rst_n) begin
      sb_hold_valid_reg <= 1'b0;
    end else if (sb_m_valid && sb_m_ready) begin
      sb_hold_valid_reg <= 1'b1;
    end else if (s_axi_bready) begin
      sb_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge tile_clk) begin
    if (sb_m_valid && sb_m_ready) begin
      sb_hold_reg <= sb_m_data;
    end
  end

  assign s_axi_bvalid = sb_hold_valid_reg;
  assign {s_axi_bid, s_axi_bresp} = sb_hold_reg;

  // Subordinate R
  assign m_req_rready = rst_n && (tile_isolated || sr_s_ready);

  mar_cdc_fifo #(
      .WIDTH(RS_W)
  ) u_s_r (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .s_valid(m_req_rvalid && !tile_isolated),
      .s_ready(sr_s_ready),
      .s_data({m_req_rid, m_req_rdata, m_req_rresp, m_req_rlast}),
      .wr_frozen(mesh_frozen[4]),
      .wr_open(mesh_open[4]),
      .rd_clk(tile_clk),
      .rd_rst_n(tile_rst_n),
      .m_valid(sr_m_valid),
      .m_ready(sr_m_ready),
      .m_data(sr_m_data),
      .rd_frozen(tile_frozen[4]),
      .rd_open(tile_open[4])
  );

  // Hold a presented R beat the same way
  assign sr_m_ready = !sr_hold_valid_reg || s_axi_rready;

  always @(posedge tile_clk) begin
    if (!tile_rst_n) begin
      sr_hold_valid_reg <= 1'b0;
    end else if (sr_m_valid && sr_m_ready) begin
      sr_hold_valid_reg <= 1'b1;
    end else if (s_axi_rready) begin
      sr_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge tile_clk) begin
    if (sr_m_valid && sr_m_ready) begin
      sr_hold_reg <= sr_m_data;
    end
  end

  assign s_axi_rvalid = sr_hold_valid_reg;
  assign {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast} = sr_hold_reg;

endmodule

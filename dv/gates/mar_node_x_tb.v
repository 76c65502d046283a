// Gate-level node power-on from unknown state

`timescale 1ps / 1ps
`include "mar_defs.vh"

module mar_node_x_tb;

`include "mar_x_power_on.vh"

  localparam CHECK_CYCLES = 200;
  localparam NODE_X = 1;
  localparam NODE_Y = 1;
  // Every bit of the link words counts, because the neighbour decodes idle words too
  localparam CONTROLS = 17 + `MAR_DIRS * (`MAR_FWD_W + `MAR_REV_W);

  // APB port, idle until the final register reads
  reg s_apb_psel;
  reg s_apb_penable;
  reg [`MAR_APB_ADDR_W-1:0] s_apb_paddr;
  wire [`MAR_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  // Control outputs
  wire irq;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [`MAR_DIRS*`MAR_REV_W-1:0] s_link_reverse;
  wire [`MAR_DIRS*`MAR_FWD_W-1:0] m_link_word;
  wire [CONTROLS-1:0] controls;

  integer errors;
  integer checks;
  reg checking;
  reg started_unknown;
  reg [`MAR_APB_DATA_W-1:0] read_data;

  mar_node #(
      .MESH_X(2),
      .MESH_Y(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_ahead_n(rst_ahead_n),
      .node_x(NODE_X[`MAR_COORD_W-1:0]),
      .node_y(NODE_Y[`MAR_COORD_W-1:0]),
      .tile_clk(tile_clk),
      .tile_rst_n(tile_rst_n),
      .s_axi_awid(8'd0),
      .s_axi_awaddr(40'd0),
      .s_axi_awlen(8'd0),
      .s_axi_awsize(3'd4),
      .s_axi_awburst(`MAR_BURST_INCR),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(128'd0),
      .s_axi_wstrb(16'd0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(),
      .s_axi_bresp(),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(1'b1),
      .s_axi_arid(8'd0),
      .s_axi_araddr(40'd0),
      .s_axi_arlen(8'd0),
      .s_axi_arsize(3'd4),
      .s_axi_arburst(`MAR_BURST_INCR),
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_arregion(4'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(),
      .s_axi_rdata(),
      .s_axi_rresp(),
      .s_axi_rlast(),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(1'b1),
      .m_axi_awid(),
      .m_axi_awaddr(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awlock(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awqos(),
      .m_axi_awregion(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wlast(),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid(14'd0),
      .m_axi_bresp(2'd0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(),
      .m_axi_araddr(),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_arregion(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid(14'd0),
      .m_axi_rdata(128'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(32'd0),
      .s_apb_pstrb(4'd0),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .s_link_word({(`MAR_DIRS * `MAR_FWD_W) {1'b0}}),
      .s_link_reverse(s_link_reverse),
      .m_link_word(m_link_word),
      .m_link_reverse({(`MAR_DIRS * `MAR_REV_W) {1'b0}})
  );

  // Include the local link between router and interface, which has no port of its own
  assign controls = {
    irq,
    s_apb_pready,
    s_apb_pslverr,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_link_reverse,
    m_link_word,
    dut.inj_valid,
    dut.inj_credit_valid,
    dut.ej_valid,
    dut.ej_credit_valid
  };

  // Note whether the outputs start unknown, which shows that no flop was initialized
  initial begin
    started_unknown = 1'b0;
    @(posedge clk);
    #1 started_unknown = (^controls === 1'bx);
  end

  // Check every control output on both clocks once the resets are released
  always @(posedge clk) begin
    if (checking) begin
      checks = checks + 1;
      if (^controls === 1'bx) begin
        if (errors < 10) begin
          $display("ERROR %0t: control output unknown in the mesh clock: %b", $time, controls);
        end
        errors = errors + 1;
      end
    end
  end

  always @(posedge tile_clk) begin
    if (checking) begin
      checks = checks + 1;
      if (^controls === 1'bx) begin
        if (errors < 10) begin
          $display("ERROR %0t: control output unknown in the tile clock: %b", $time, controls);
        end
        errors = errors + 1;
      end
    end
  end

  // Read one register over APB and wait for the completion
  task apb_read(input [`MAR_APB_ADDR_W-1:0] address, output [`MAR_APB_DATA_W-1:0] data);
    integer cycles;
    begin
      @(negedge clk);
      s_apb_psel = 1'b1;
      s_apb_paddr = address;
      @(negedge clk);
      s_apb_penable = 1'b1;
      cycles = 0;
      @(posedge clk);
      while (s_apb_pready !== 1'b1 && cycles < 32) begin
        @(posedge clk);
        cycles = cycles + 1;
      end
      data = s_apb_prdata;
      if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0) begin
        $display("ERROR %0t: read of 0x%h ended with pready %b and pslverr %b", $time, address, s_apb_pready,
                 s_apb_pslverr);
        errors = errors + 1;
      end
      @(negedge clk);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    checking = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_paddr = {`MAR_APB_ADDR_W{1'b0}};
    $display("node_x: gate-level node (%0d,%0d) of a 2x2 mesh, power-on from X", NODE_X, NODE_Y);

    release_resets;
    $display("node_x: resets released at %0t ps", $time);
    if (!started_unknown) begin
      $display("ERROR: control outputs were known at the first edge, so the start was not unknown");
      errors = errors + 1;
    end

    // Check from the first mesh cycle after release with every input idle
    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    $display("node_x: %0d idle mesh cycles checked, %0d errors", CHECK_CYCLES, errors);

    // Show the node is alive by reading its identity and coordinates
    apb_read(`MAR_REG_ID, read_data);
    if (read_data !== `MAR_ID_VALUE) begin
      $display("ERROR: ID reads 0x%h, expected 0x%h", read_data, `MAR_ID_VALUE);
      errors = errors + 1;
    end
    apb_read(`MAR_REG_NODE, read_data);
    if (read_data !== ((NODE_Y << 8) | NODE_X)) begin
      $display("ERROR: NODE reads 0x%h, expected 0x%h", read_data, (NODE_Y << 8) | NODE_X);
      errors = errors + 1;
    end
    repeat (16) @(posedge clk);

    $display("node_x: %0d clock edges checked", checks);
    if (errors == 0) begin
      $display("PASS node_x.power_on_from_x");
    end else begin
      $display("FAIL node_x.power_on_from_x: %0d errors", errors);
    end
    $finish;
  end

endmodule

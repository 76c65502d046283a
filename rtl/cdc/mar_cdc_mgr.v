// Tile-side manager stage of the crossing

`include "mar_defs.vh"

module mar_cdc_mgr #(
    parameter A_W = `MAR_M_ID_W + `MAR_ADDR_W + `MAR_LEN_W + `MAR_SIZE_W + `MAR_BURST_W + 1 +
        `MAR_CACHE_W + `MAR_PROT_W + `MAR_QOS_W + `MAR_REGION_W,
    parameter W_W = `MAR_AXI_DATA_W + `MAR_AXI_STRB_W + 1,
    parameter B_W = `MAR_M_ID_W + `MAR_RESP_W,
    parameter R_W = `MAR_M_ID_W + `MAR_AXI_DATA_W + `MAR_RESP_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire mesh_running,
    input wire s_aw_valid,
    output wire s_aw_ready,
    input wire [A_W-1:0] s_aw_data,
    input wire s_w_valid,
    output wire s_w_ready,
    input wire [W_W-1:0] s_w_data,
    input wire s_ar_valid,
    output wire s_ar_ready,
    input wire [A_W-1:0] s_ar_data,
    output wire m_b_valid,
    input wire m_b_ready,
    output wire [B_W-1:0] m_b_data,
    output wire m_r_valid,
    input wire m_r_ready,
    output wire [R_W-1:0] m_r_data,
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
    output wire m_axi_rready
);

  localparam LEN_LSB = `MAR_SIZE_W + `MAR_BURST_W + 1 + `MAR_CACHE_W + `MAR_PROT_W +
      `MAR_QOS_W + `MAR_REGION_W;
  localparam OWED_DEPTH = `MAR_CDC_DEPTH;
  localparam OWED_COUNT_W = `MAR_CDC_PTR_W;
  localparam OUTSTANDING_W = 8;

  // Presented transfers, held stable until accepted
  reg aw_hold_valid_reg;
  reg [A_W-1:0] aw_hold_reg;
  reg w_hold_valid_reg;
  reg [W_W-1:0] w_hold_reg;
  reg ar_hold_valid_reg;
  reg [A_W-1:0] ar_hold_reg;

  // Record kept through a mesh reset
  reg recover_reg;
  reg [`MAR_LEN_W-1:0] w_loaded_reg;
  reg [OUTSTANDING_W-1:0] b_owed_reg;
  reg [OUTSTANDING_W-1:0] r_owed_reg;

  wire aw_take;
  wire aw_load;
  wire w_take;
  wire w_load;
  wire ar_take;
  wire ar_load;
  wire owed_push_ready;
  wire owed_valid;
  wire [`MAR_LEN_W-1:0] owed_len;
  wire owed_pop;
  wire [OWED_COUNT_W-1:0] owed_level;
  wire w_last_loaded;
  wire [W_W-1:0] w_source;
  wire b_take;
  wire r_take;
  wire done;

  // Handshakes on the manager port
  assign aw_take = aw_hold_valid_reg && m_axi_awready;
  assign w_take = w_hold_valid_reg && m_axi_wready;
  assign ar_take = ar_hold_valid_reg && m_axi_arready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign r_take = m_axi_rvalid && m_axi_rready;

  // Load a new AW only when its burst can be recorded as owed
  assign aw_load = !recover_reg && s_aw_valid && owed_push_ready &&
      (!aw_hold_valid_reg || m_axi_awready);
  assign s_aw_ready = aw_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_valid_reg <= 1'b0;
    end else if (aw_load) begin
      aw_hold_valid_reg <= 1'b1;
    end else if (aw_take) begin
      aw_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_hold_reg <= s_aw_data;
    end
  end

  // W bursts owed, one entry per AW presented
  mar_fifo #(
      .WIDTH  (`MAR_LEN_W),
      .DEPTH  (OWED_DEPTH),
      .COUNT_W(OWED_COUNT_W)
  ) u_owed (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(aw_load),
      .s_ready(owed_push_ready),
      .s_data(s_aw_data[LEN_LSB+:`MAR_LEN_W]),
      .m_valid(owed_valid),
      .m_ready(owed_pop),
      .m_data(owed_len),
      .level(owed_level)
  );

  // Finish owed bursts with zero-strobe beats after a mesh reset
  assign w_last_loaded = w_loaded_reg == owed_len;
  assign w_source = recover_reg ? {{(`MAR_AXI_DATA_W + `MAR_AXI_STRB_W) {1'b0}}, w_last_loaded} :
      s_w_data;
  assign w_load = owed_valid && (recover_reg || s_w_valid) && (!w_hold_valid_reg || m_axi_wready);
  assign s_w_ready = w_load && !recover_reg;
  assign owed_pop = w_load && w_last_loaded;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_loaded_reg <= {`MAR_LEN_W{1'b0}};
    end else if (owed_pop) begin
      w_loaded_reg <= {`MAR_LEN_W{1'b0}};
    end else if (w_load) begin
      w_loaded_reg <= w_loaded_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_hold_valid_reg <= 1'b0;
    end else if (w_load) begin
      w_hold_valid_reg <= 1'b1;
    end else if (w_take) begin
      w_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_hold_reg <= w_source;
    end
  end

  // AR stage
  assign ar_load = !recover_reg && s_ar_valid && (!ar_hold_valid_reg || m_axi_arready);
  assign s_ar_ready = ar_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_hold_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_hold_valid_reg <= 1'b1;
    end else if (ar_take) begin
      ar_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_hold_reg <= s_ar_data;
    end
  end

  // Count responses owed by the memory
  always @(posedge clk) begin
    if (!rst_n) begin
      b_owed_reg <= {OUTSTANDING_W{1'b0}};
      r_owed_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (aw_take && !b_take) begin
        b_owed_reg <= b_owed_reg + 1'b1;
      end else if (b_take && !aw_take) begin
        b_owed_reg <= b_owed_reg - 1'b1;
      end
      if (ar_take && !(r_take && m_axi_rlast)) begin
        r_owed_reg <= r_owed_reg + 1'b1;
      end else if (r_take && m_axi_rlast && !ar_take) begin
        r_owed_reg <= r_owed_reg - 1'b1;
      end
    end
  end

  // Recover after a mesh reset
  // Old responses are absorbed and no new request passes until every owed transfer is done,
  // because a reused ID would otherwise match an old response.
  assign done = !aw_hold_valid_reg && !ar_hold_valid_reg && !w_hold_valid_reg &&
      (owed_level == {OWED_COUNT_W{1'b0}}) && (b_owed_reg == {OUTSTANDING_W{1'b0}}) &&
      (r_owed_reg == {OUTSTANDING_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      recover_reg <= 1'b1;
    end else if (!mesh_running) begin
      recover_reg <= 1'b1;
    end else if (done) begin
      recover_reg <= 1'b0;
    end
  end

  // Responses toward the mesh
  assign m_axi_bready = rst_n && (recover_reg || m_b_ready);
  assign m_b_valid = !recover_reg && m_axi_bvalid;
  assign m_b_data = {m_axi_bid, m_axi_bresp};
  assign m_axi_rready = rst_n && (recover_reg || m_r_ready);
  assign m_r_valid = !recover_reg && m_axi_rvalid;
  assign m_r_data = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};

  // Manager port
  assign m_axi_awvalid = aw_hold_valid_reg;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
          m_axi_awcache, m_axi_awprot, m_axi_awqos, m_axi_awregion} = aw_hold_reg;
  assign m_axi_wvalid = w_hold_valid_reg;
  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_hold_reg;
  assign m_axi_arvalid = ar_hold_valid_reg;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
          m_axi_arcache, m_axi_arprot, m_axi_arqos, m_axi_arregion} = ar_hold_reg;

endmodule

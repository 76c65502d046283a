// Clock crossing checker

`include "mar_defs.vh"

module mar_cdc_checker #(
    parameter AM_W = `MAR_M_ID_W + `MAR_ADDR_W + `MAR_LEN_W + `MAR_SIZE_W + `MAR_BURST_W + 1 +
        `MAR_CACHE_W + `MAR_PROT_W + `MAR_QOS_W +
    `MAR_REGION_W
) (
    input logic clk,
    input logic rst_n,
    input logic tile_clk,
    input logic tile_reset_n,
    input logic mesh_up,
    input logic tile_isolated,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic s_axi_arready,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [`MAR_AXI_ID_W+`MAR_RESP_W-1:0] s_axi_b_payload,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [`MAR_AXI_ID_W+`MAR_AXI_DATA_W+`MAR_RESP_W:0] s_axi_r_payload,
    input logic [AM_W-1:0] m_axi_aw_payload,
    input logic [AM_W-1:0] m_axi_ar_payload,
    input logic [`MAR_M_ID_W-1:0] m_axi_awid,
    input logic [`MAR_ADDR_W-1:0] m_axi_awaddr,
    input logic [`MAR_LEN_W-1:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`MAR_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`MAR_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bready,
    input logic [`MAR_M_ID_W-1:0] m_axi_arid,
    input logic [`MAR_ADDR_W-1:0] m_axi_araddr,
    input logic [`MAR_LEN_W-1:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rready,
    input logic m_req_awvalid,
    input logic m_req_wvalid,
    input logic m_req_arvalid,
    input logic m_req_bready,
    input logic m_req_rready,
    input logic s_tgt_awready,
    input logic s_tgt_wready,
    input logic s_tgt_arready,
    input logic s_tgt_bvalid,
    input logic s_tgt_rvalid
);

  // Start checking once each domain has been through reset, because the design's flops
  // start random. These flags are the only state here with an initial value.
  /* verilator lint_off PROCASSINIT */
  logic mesh_started = 1'b0;
  logic tile_started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) mesh_started <= 1'b1;
  end

  always @(posedge tile_clk) begin
    if (!tile_reset_n) tile_started <= 1'b1;
  end

  // Subordinate port closed in either reset
  s_axi_closed_in_reset :
  assert property (@(posedge tile_clk) disable iff (!tile_started) (!tile_reset_n || !mesh_up) |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready);
  s_axi_no_response_in_reset :
  assert property (@(posedge tile_clk) disable iff (!tile_started) (!tile_reset_n && $past(
      !tile_reset_n
  )) |-> !s_axi_bvalid && !s_axi_rvalid);

  // Count AWs and W bursts taken on the subordinate port
  int s_aw_taken;
  int s_w_bursts;

  always @(posedge tile_clk) begin
    if (!tile_reset_n) begin
      s_aw_taken <= 0;
      s_w_bursts <= 0;
    end else begin
      s_aw_taken <= s_aw_taken + int'(s_axi_awvalid && s_axi_awready);
      s_w_bursts <= s_w_bursts + int'(s_axi_wvalid && s_axi_wready && s_axi_wlast);
    end
  end

  // A W beat is taken only for an AW taken before or in the same cycle
  s_axi_w_after_aw :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (s_axi_wvalid && s_axi_wready) |-> (s_aw_taken + int'(s_axi_awvalid && s_axi_awready)) > s_w_bursts);

  // Manager port holds every presented transfer until it is taken, through a mesh reset too
  m_axi_aw_payload_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (m_axi_awvalid && !m_axi_awready) |=> m_axi_awvalid && $stable(
      m_axi_aw_payload
  ));
  m_axi_ar_payload_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (m_axi_arvalid && !m_axi_arready) |=> m_axi_arvalid && $stable(
      m_axi_ar_payload
  ));

  // Count AWs and W bursts on the manager port
  int aw_taken;
  int w_bursts;

  always @(posedge tile_clk) begin
    if (!tile_reset_n) begin
      aw_taken <= 0;
      w_bursts <= 0;
    end else begin
      aw_taken <= aw_taken + int'(m_axi_awvalid && m_axi_awready);
      w_bursts <= w_bursts + int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  // A W beat needs its AW presented or taken
  m_axi_w_after_aw :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      m_axi_wvalid |-> (aw_taken + int'(m_axi_awvalid)) > w_bursts);

  m_axi_aw_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (m_axi_awvalid && !m_axi_awready) |=>
      m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  m_axi_w_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (m_axi_wvalid && !m_axi_wready) |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  m_axi_ar_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (m_axi_arvalid && !m_axi_arready) |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // Manager port quiet in tile reset
  m_axi_quiet_in_reset :
  assert property (@(posedge tile_clk) disable iff (!tile_started) (!tile_reset_n && $past(
      !tile_reset_n
  )) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready);

  // Isolated tile: nothing toward the request side or from the target side
  isolated_closed :
  assert property (@(posedge clk) disable iff (!mesh_started) tile_isolated |->
      !m_req_awvalid && !m_req_wvalid && !m_req_arvalid && !s_tgt_awready &&
      !s_tgt_wready && !s_tgt_arready && !s_tgt_bvalid && !s_tgt_rvalid);

  // Mesh side quiet in mesh reset
  mesh_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!mesh_started) (!rst_n && $past(
      !rst_n
  )) |-> !m_req_awvalid && !m_req_wvalid && !m_req_arvalid && !m_req_bready && !m_req_rready &&
      !s_tgt_awready && !s_tgt_wready && !s_tgt_arready && !s_tgt_bvalid && !s_tgt_rvalid);

  // Isolation follows a tile reset
  isolated_in_tile_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !mesh_started || !tile_started) $fell(
      tile_reset_n
  ) |-> ##[0:8] tile_isolated);

  // Responses to the tile held until taken, through a mesh reset too
  s_axi_b_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (s_axi_bvalid && !s_axi_bready) |=> s_axi_bvalid);
  s_axi_r_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (s_axi_rvalid && !s_axi_rready) |=> s_axi_rvalid);
  s_axi_b_payload_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (s_axi_bvalid && !s_axi_bready) |=> $stable(
      s_axi_b_payload
  ));
  s_axi_r_payload_stable :
  assert property (@(posedge tile_clk) disable iff (!tile_reset_n || !tile_started)
      (s_axi_rvalid && !s_axi_rready) |=> $stable(
      s_axi_r_payload
  ));

  // Cover the interesting cases
  cover_isolation :
  cover property (@(posedge clk) $fell(tile_isolated));
  cover_w_before_aw :
  cover property (@(posedge tile_clk) m_axi_wvalid && m_axi_wready && m_axi_awvalid && !m_axi_awready);
  cover_zero_strobe_beat :
  cover property (@(posedge tile_clk) m_axi_wvalid && m_axi_wready && (m_axi_wstrb == '0));

endmodule

bind mar_cdc mar_cdc_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tile_clk(tile_clk),
    .tile_reset_n(tile_reset_n),
    .mesh_up(mesh_up),
    .tile_isolated(tile_isolated),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_b_payload({s_axi_bid, s_axi_bresp}),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_r_payload({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}),
    .m_axi_aw_payload({
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awlock,
      m_axi_awcache,
      m_axi_awprot,
      m_axi_awqos,
      m_axi_awregion
    }),
    .m_axi_ar_payload({
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arlock,
      m_axi_arcache,
      m_axi_arprot,
      m_axi_arqos,
      m_axi_arregion
    }),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready(m_axi_rready),
    .m_req_awvalid(m_req_awvalid),
    .m_req_wvalid(m_req_wvalid),
    .m_req_arvalid(m_req_arvalid),
    .m_req_bready(m_req_bready),
    .m_req_rready(m_req_rready),
    .s_tgt_awready(s_tgt_awready),
    .s_tgt_wready(s_tgt_wready),
    .s_tgt_arready(s_tgt_arready),
    .s_tgt_bvalid(s_tgt_bvalid),
    .s_tgt_rvalid(s_tgt_rvalid)
);

// Mesh node

`include "mar_defs.vh"

module mar_node #(
    parameter MESH_X = 6,
    parameter MESH_Y = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire tile_clk,
    input wire tile_rst_n,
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
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`MAR_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`MAR_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`MAR_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [3-1:0] s_apb_pprot,
    output wire [`MAR_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,
    input wire [`MAR_DIRS*`MAR_FWD_W-1:0] s_link_word,
    output wire [`MAR_DIRS*`MAR_REV_W-1:0] s_link_reverse,
    output wire [`MAR_DIRS*`MAR_FWD_W-1:0] m_link_word,
    input wire [`MAR_DIRS*`MAR_REV_W-1:0] m_link_reverse
);

  wire [`MAR_THRESH_W-1:0] cfg_threshold;
  wire inj_valid;
  wire [`MAR_VC_W-1:0] inj_vc;
  wire inj_head;
  wire inj_tail;
  wire [`MAR_FLIT_W-1:0] inj_data;
  wire inj_credit_valid;
  wire [`MAR_VC_W-1:0] inj_credit_vc;
  wire ej_valid;
  wire [`MAR_VC_W-1:0] ej_vc;
  wire ej_head;
  wire ej_tail;
  wire [`MAR_FLIT_W-1:0] ej_data;
  wire ej_credit_valid;
  wire [`MAR_VC_W-1:0] ej_credit_vc;
  wire [`MAR_DIRS-1:0] mesh_edge;
  wire [`MAR_LINK_FAIL_W-1:0] cfg_link_fail_threshold;
  wire [`MAR_DIRS-1:0] cfg_inject_arm;
  wire [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_a;
  wire [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_b;
  wire cfg_inject_two;

  // Hold the link controls idle, with no injection armed and the reset failure threshold
  assign cfg_link_fail_threshold = `MAR_LINK_FAIL_RESET;
  assign cfg_inject_arm = {`MAR_DIRS{1'b0}};
  assign cfg_inject_bit_a = {`MAR_FWD_BIT_W{1'b0}};
  assign cfg_inject_bit_b = {`MAR_FWD_BIT_W{1'b0}};
  assign cfg_inject_two = 1'b0;

  // The link events have no register block to go to yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_DIRS-1:0] link_word_corrected;
  wire [`MAR_DIRS-1:0] link_replay_requested;
  wire [`MAR_DIRS-1:0] link_word_uncorrectable;
  wire [`MAR_DIRS-1:0] link_failed;
  wire [`MAR_DIRS-1:0] link_fail_event;
  wire [`MAR_DIRS*`MAR_LINK_SEQ_W-1:0] link_expected_seq;
  wire [`MAR_DIRS-1:0] link_inject_done;
  wire [`MAR_DIRS-1:0] link_reverse_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [`MAR_COORD_W-1:0] LAST_X = MESH_X - 1;
  localparam [`MAR_COORD_W-1:0] LAST_Y = MESH_Y - 1;

  // Mark the outputs that leave the mesh
  assign mesh_edge[`MAR_DIR_NORTH] = node_y == LAST_Y;
  assign mesh_edge[`MAR_DIR_EAST]  = node_x == LAST_X;
  assign mesh_edge[`MAR_DIR_SOUTH] = node_y == {`MAR_COORD_W{1'b0}};
  assign mesh_edge[`MAR_DIR_WEST]  = node_x == {`MAR_COORD_W{1'b0}};

  // Router, local port first
  mar_router u_router (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .mesh_edge(mesh_edge),
      .cfg_threshold(cfg_threshold),
      .s_flit_valid(inj_valid),
      .s_flit_vc(inj_vc),
      .s_flit_head(inj_head),
      .s_flit_tail(inj_tail),
      .s_flit_data(inj_data),
      .s_credit_valid(inj_credit_valid),
      .s_credit_vc(inj_credit_vc),
      .m_flit_valid(ej_valid),
      .m_flit_vc(ej_vc),
      .m_flit_head(ej_head),
      .m_flit_tail(ej_tail),
      .m_flit_data(ej_data),
      .m_credit_valid(ej_credit_valid),
      .m_credit_vc(ej_credit_vc),
      .s_link_word(s_link_word),
      .s_link_reverse(s_link_reverse),
      .m_link_word(m_link_word),
      .m_link_reverse(m_link_reverse),
      .cfg_link_fail_threshold(cfg_link_fail_threshold),
      .cfg_inject_arm(cfg_inject_arm),
      .cfg_inject_bit_a(cfg_inject_bit_a),
      .cfg_inject_bit_b(cfg_inject_bit_b),
      .cfg_inject_two(cfg_inject_two),
      .link_word_corrected(link_word_corrected),
      .link_replay_requested(link_replay_requested),
      .link_word_uncorrectable(link_word_uncorrectable),
      .link_failed(link_failed),
      .link_fail_event(link_fail_event),
      .link_expected_seq(link_expected_seq),
      .link_inject_done(link_inject_done),
      .link_reverse_uncorrectable(link_reverse_uncorrectable)
  );

  // Network interface
  mar_ni #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_ni (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .tile_clk(tile_clk),
      .tile_rst_n(tile_rst_n),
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
      .m_axi_rready(m_axi_rready),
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
      .irq(irq),
      .cfg_threshold(cfg_threshold),
      .m_flit_valid(inj_valid),
      .m_flit_vc(inj_vc),
      .m_flit_head(inj_head),
      .m_flit_tail(inj_tail),
      .m_flit_data(inj_data),
      .m_credit_valid(inj_credit_valid),
      .m_credit_vc(inj_credit_vc),
      .s_flit_valid(ej_valid),
      .s_flit_vc(ej_vc),
      .s_flit_head(ej_head),
      .s_flit_tail(ej_tail),
      .s_flit_data(ej_data),
      .s_credit_valid(ej_credit_valid),
      .s_credit_vc(ej_credit_vc)
  );

endmodule

// Network interface of one tile

`include "mar_defs.vh"

module mar_ni #(
    parameter MESH_X = 6,
    parameter MESH_Y = 6
) (
    input wire clk,
    input wire rst_n,
    input wire rst_ahead_n,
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
    input wire [2:0] s_apb_pprot,
    output wire [`MAR_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,
    output wire [`MAR_THRESH_W-1:0] cfg_threshold,
    output wire m_flit_valid,
    output wire [`MAR_VC_W-1:0] m_flit_vc,
    output wire m_flit_head,
    output wire m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input wire m_credit_valid,
    input wire [`MAR_VC_W-1:0] m_credit_vc,
    input wire s_flit_valid,
    input wire [`MAR_VC_W-1:0] s_flit_vc,
    input wire s_flit_head,
    input wire s_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire s_credit_valid,
    output wire [`MAR_VC_W-1:0] s_credit_vc,
    input wire [`MAR_DIRS-1:0] link_word_corrected,
    input wire [`MAR_DIRS-1:0] link_replay_requested,
    input wire [`MAR_DIRS-1:0] link_word_uncorrectable,
    input wire [`MAR_DIRS-1:0] link_failed,
    input wire [`MAR_DIRS-1:0] link_fail_event,
    input wire [`MAR_DIRS*`MAR_LINK_SEQ_W-1:0] link_expected_seq,
    input wire [`MAR_DIRS-1:0] link_inject_done,
    input wire [`MAR_DIRS-1:0] link_reverse_uncorrectable,
    output wire [`MAR_LINK_FAIL_W-1:0] cfg_link_fail_threshold,
    output wire [`MAR_DIRS-1:0] cfg_inject_arm,
    output wire [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_a,
    output wire [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_b,
    output wire cfg_inject_two
);

  // Mesh side of the subordinate port
  wire [`MAR_AXI_ID_W-1:0] req_axi_awid;
  wire [`MAR_ADDR_W-1:0] req_axi_awaddr;
  wire [`MAR_LEN_W-1:0] req_axi_awlen;
  wire [`MAR_SIZE_W-1:0] req_axi_awsize;
  wire [`MAR_BURST_W-1:0] req_axi_awburst;
  wire req_axi_awlock;
  wire [`MAR_CACHE_W-1:0] req_axi_awcache;
  wire [`MAR_PROT_W-1:0] req_axi_awprot;
  wire [`MAR_QOS_W-1:0] req_axi_awqos;
  wire [`MAR_REGION_W-1:0] req_axi_awregion;
  wire req_axi_awvalid;
  wire req_axi_awready;
  wire [`MAR_AXI_DATA_W-1:0] req_axi_wdata;
  wire [`MAR_AXI_STRB_W-1:0] req_axi_wstrb;
  wire req_axi_wlast;
  wire req_axi_wvalid;
  wire req_axi_wready;
  wire [`MAR_AXI_ID_W-1:0] req_axi_bid;
  wire [`MAR_RESP_W-1:0] req_axi_bresp;
  wire req_axi_bvalid;
  wire req_axi_bready;
  wire [`MAR_AXI_ID_W-1:0] req_axi_arid;
  wire [`MAR_ADDR_W-1:0] req_axi_araddr;
  wire [`MAR_LEN_W-1:0] req_axi_arlen;
  wire [`MAR_SIZE_W-1:0] req_axi_arsize;
  wire [`MAR_BURST_W-1:0] req_axi_arburst;
  wire req_axi_arlock;
  wire [`MAR_CACHE_W-1:0] req_axi_arcache;
  wire [`MAR_PROT_W-1:0] req_axi_arprot;
  wire [`MAR_QOS_W-1:0] req_axi_arqos;
  wire [`MAR_REGION_W-1:0] req_axi_arregion;
  wire req_axi_arvalid;
  wire req_axi_arready;
  wire [`MAR_AXI_ID_W-1:0] req_axi_rid;
  wire [`MAR_AXI_DATA_W-1:0] req_axi_rdata;
  wire [`MAR_RESP_W-1:0] req_axi_rresp;
  wire req_axi_rlast;
  wire req_axi_rvalid;
  wire req_axi_rready;

  // Mesh side of the manager port
  wire [`MAR_M_ID_W-1:0] tgt_axi_awid;
  wire [`MAR_ADDR_W-1:0] tgt_axi_awaddr;
  wire [`MAR_LEN_W-1:0] tgt_axi_awlen;
  wire [`MAR_SIZE_W-1:0] tgt_axi_awsize;
  wire [`MAR_BURST_W-1:0] tgt_axi_awburst;
  wire tgt_axi_awlock;
  wire [`MAR_CACHE_W-1:0] tgt_axi_awcache;
  wire [`MAR_PROT_W-1:0] tgt_axi_awprot;
  wire [`MAR_QOS_W-1:0] tgt_axi_awqos;
  wire [`MAR_REGION_W-1:0] tgt_axi_awregion;
  wire tgt_axi_awvalid;
  wire tgt_axi_awready;
  wire [`MAR_AXI_DATA_W-1:0] tgt_axi_wdata;
  wire [`MAR_AXI_STRB_W-1:0] tgt_axi_wstrb;
  wire tgt_axi_wlast;
  wire tgt_axi_wvalid;
  wire tgt_axi_wready;
  wire [`MAR_M_ID_W-1:0] tgt_axi_bid;
  wire [`MAR_RESP_W-1:0] tgt_axi_bresp;
  wire tgt_axi_bvalid;
  wire tgt_axi_bready;
  wire [`MAR_M_ID_W-1:0] tgt_axi_arid;
  wire [`MAR_ADDR_W-1:0] tgt_axi_araddr;
  wire [`MAR_LEN_W-1:0] tgt_axi_arlen;
  wire [`MAR_SIZE_W-1:0] tgt_axi_arsize;
  wire [`MAR_BURST_W-1:0] tgt_axi_arburst;
  wire tgt_axi_arlock;
  wire [`MAR_CACHE_W-1:0] tgt_axi_arcache;
  wire [`MAR_PROT_W-1:0] tgt_axi_arprot;
  wire [`MAR_QOS_W-1:0] tgt_axi_arqos;
  wire [`MAR_REGION_W-1:0] tgt_axi_arregion;
  wire tgt_axi_arvalid;
  wire tgt_axi_arready;
  wire [`MAR_M_ID_W-1:0] tgt_axi_rid;
  wire [`MAR_AXI_DATA_W-1:0] tgt_axi_rdata;
  wire [`MAR_RESP_W-1:0] tgt_axi_rresp;
  wire tgt_axi_rlast;
  wire tgt_axi_rvalid;
  wire tgt_axi_rready;

  // Configuration
  wire [`MAR_MODE_W-1:0] cfg_mode;
  wire cfg_tile_win_en;
  wire [`MAR_ADDR_W-1:0] cfg_tile_base;
  wire [5:0] cfg_tile_shift;
  wire cfg_ilv_en;
  wire [`MAR_ADDR_W-1:0] cfg_ilv_base;
  wire [5:0] cfg_ilv_shift;
  wire [4*`MAR_NODE_W-1:0] cfg_ilv_tiles;
  wire [1:0] cfg_ilv_count;
  wire [`MAR_QOS_W-1:0] cfg_qos_level;
  wire cfg_rd_reg_en;
  wire [7:0] cfg_rd_reg_rate;
  wire [11:0] cfg_rd_reg_depth;
  wire cfg_wr_reg_en;
  wire [7:0] cfg_wr_reg_rate;
  wire [11:0] cfg_wr_reg_depth;
  wire cfg_pending;
  wire req_idle;
  wire tgt_memory_clear;
  wire tile_isolated;

  // Error log events
  wire err_valid;
  wire err_write;
  wire [`MAR_RESP_W-1:0] err_resp;
  wire [`MAR_ADDR_W-1:0] err_addr;
  wire [`MAR_AXI_ID_W-1:0] err_id;
  wire [`MAR_NODE_W-1:0] err_node;

  // QoS
  wire [`MAR_QOS_W-1:0] qos_ar_qos;
  wire qos_ar_prio;
  wire [`MAR_QOS_W-1:0] qos_aw_qos;
  wire qos_aw_prio;
  wire qos_rd_charge_valid;
  wire [`MAR_FLITS_W-1:0] qos_rd_charge_flits;
  wire qos_wr_charge_valid;
  wire [`MAR_FLITS_W-1:0] qos_wr_charge_flits;
  wire qos_rd_allow;
  wire qos_wr_allow;

  // Flits between the units and the local link
  wire [`MAR_LANES-1:0] inj_req_valid;
  wire [`MAR_LANES-1:0] inj_req_head;
  wire [`MAR_LANES-1:0] inj_req_tail;
  wire [`MAR_LANES*`MAR_FLIT_W-1:0] inj_req_data;
  wire [`MAR_LANES-1:0] inj_req_ready;
  wire [`MAR_LANES*`MAR_CREDIT_W-1:0] inj_req_credit;
  wire inj_rsp_valid;
  wire inj_rsp_lane;
  wire inj_rsp_head;
  wire inj_rsp_tail;
  wire [`MAR_FLIT_W-1:0] inj_rsp_data;
  wire inj_rsp_ready;
  wire [1:0] inj_rsp_credit;
  wire ej_req_valid;
  wire ej_req_lane;
  wire ej_req_head;
  wire ej_req_tail;
  wire [`MAR_FLIT_W-1:0] ej_req_data;
  wire ej_req_credit_valid;
  wire ej_req_credit_lane;
  wire ej_rsp_valid;
  wire ej_rsp_lane;
  wire ej_rsp_head;
  wire ej_rsp_tail;
  wire [`MAR_FLIT_W-1:0] ej_rsp_data;
  wire ej_rsp_credit_valid;
  wire ej_rsp_credit_lane;

  // Clock crossings
  mar_cdc u_cdc (
      .clk(clk),
      .rst_n(rst_n),
      .tile_clk(tile_clk),
      .tile_rst_n(tile_rst_n),
      .tile_isolated(tile_isolated),
      .ni_drained(req_idle && tgt_memory_clear),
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
      .m_req_awid(req_axi_awid),
      .m_req_awaddr(req_axi_awaddr),
      .m_req_awlen(req_axi_awlen),
      .m_req_awsize(req_axi_awsize),
      .m_req_awburst(req_axi_awburst),
      .m_req_awlock(req_axi_awlock),
      .m_req_awcache(req_axi_awcache),
      .m_req_awprot(req_axi_awprot),
      .m_req_awqos(req_axi_awqos),
      .m_req_awregion(req_axi_awregion),
      .m_req_awvalid(req_axi_awvalid),
      .m_req_awready(req_axi_awready),
      .m_req_wdata(req_axi_wdata),
      .m_req_wstrb(req_axi_wstrb),
      .m_req_wlast(req_axi_wlast),
      .m_req_wvalid(req_axi_wvalid),
      .m_req_wready(req_axi_wready),
      .m_req_bid(req_axi_bid),
      .m_req_bresp(req_axi_bresp),
      .m_req_bvalid(req_axi_bvalid),
      .m_req_bready(req_axi_bready),
      .m_req_arid(req_axi_arid),
      .m_req_araddr(req_axi_araddr),
      .m_req_arlen(req_axi_arlen),
      .m_req_arsize(req_axi_arsize),
      .m_req_arburst(req_axi_arburst),
      .m_req_arlock(req_axi_arlock),
      .m_req_arcache(req_axi_arcache),
      .m_req_arprot(req_axi_arprot),
      .m_req_arqos(req_axi_arqos),
      .m_req_arregion(req_axi_arregion),
      .m_req_arvalid(req_axi_arvalid),
      .m_req_arready(req_axi_arready),
      .m_req_rid(req_axi_rid),
      .m_req_rdata(req_axi_rdata),
      .m_req_rresp(req_axi_rresp),
      .m_req_rlast(req_axi_rlast),
      .m_req_rvalid(req_axi_rvalid),
      .m_req_rready(req_axi_rready),
      .s_tgt_awid(tgt_axi_awid),
      .s_tgt_awaddr(tgt_axi_awaddr),
      .s_tgt_awlen(tgt_axi_awlen),
      .s_tgt_awsize(tgt_axi_awsize),
      .s_tgt_awburst(tgt_axi_awburst),
      .s_tgt_awlock(tgt_axi_awlock),
      .s_tgt_awcache(tgt_axi_awcache),
      .s_tgt_awprot(tgt_axi_awprot),
      .s_tgt_awqos(tgt_axi_awqos),
      .s_tgt_awregion(tgt_axi_awregion),
      .s_tgt_awvalid(tgt_axi_awvalid),
      .s_tgt_awready(tgt_axi_awready),
      .s_tgt_wdata(tgt_axi_wdata),
      .s_tgt_wstrb(tgt_axi_wstrb),
      .s_tgt_wlast(tgt_axi_wlast),
      .s_tgt_wvalid(tgt_axi_wvalid),
      .s_tgt_wready(tgt_axi_wready),
      .s_tgt_bid(tgt_axi_bid),
      .s_tgt_bresp(tgt_axi_bresp),
      .s_tgt_bvalid(tgt_axi_bvalid),
      .s_tgt_bready(tgt_axi_bready),
      .s_tgt_arid(tgt_axi_arid),
      .s_tgt_araddr(tgt_axi_araddr),
      .s_tgt_arlen(tgt_axi_arlen),
      .s_tgt_arsize(tgt_axi_arsize),
      .s_tgt_arburst(tgt_axi_arburst),
      .s_tgt_arlock(tgt_axi_arlock),
      .s_tgt_arcache(tgt_axi_arcache),
      .s_tgt_arprot(tgt_axi_arprot),
      .s_tgt_arqos(tgt_axi_arqos),
      .s_tgt_arregion(tgt_axi_arregion),
      .s_tgt_arvalid(tgt_axi_arvalid),
      .s_tgt_arready(tgt_axi_arready),
      .s_tgt_rid(tgt_axi_rid),
      .s_tgt_rdata(tgt_axi_rdata),
      .s_tgt_rresp(tgt_axi_rresp),
      .s_tgt_rlast(tgt_axi_rlast),
      .s_tgt_rvalid(tgt_axi_rvalid),
      .s_tgt_rready(tgt_axi_rready)
  );

  // Registers
  mar_regs #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rst_ahead_n(rst_ahead_n),
      .node_x(node_x),
      .node_y(node_y),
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
      .cfg_mode(cfg_mode),
      .cfg_threshold(cfg_threshold),
      .cfg_tile_win_en(cfg_tile_win_en),
      .cfg_tile_base(cfg_tile_base),
      .cfg_tile_shift(cfg_tile_shift),
      .cfg_ilv_en(cfg_ilv_en),
      .cfg_ilv_base(cfg_ilv_base),
      .cfg_ilv_shift(cfg_ilv_shift),
      .cfg_ilv_tiles(cfg_ilv_tiles),
      .cfg_ilv_count(cfg_ilv_count),
      .cfg_qos_level(cfg_qos_level),
      .cfg_rd_reg_en(cfg_rd_reg_en),
      .cfg_rd_reg_rate(cfg_rd_reg_rate),
      .cfg_rd_reg_depth(cfg_rd_reg_depth),
      .cfg_wr_reg_en(cfg_wr_reg_en),
      .cfg_wr_reg_rate(cfg_wr_reg_rate),
      .cfg_wr_reg_depth(cfg_wr_reg_depth),
      .cfg_pending(cfg_pending),
      .ni_idle(req_idle),
      .tile_isolated(tile_isolated),
      .err_valid(err_valid),
      .err_write(err_write),
      .err_resp(err_resp),
      .err_addr(err_addr),
      .err_id(err_id),
      .err_node(err_node),
      .inj_valid(m_flit_valid),
      .inj_class(m_flit_vc[`MAR_VC_CLASS]),
      .inj_head(m_flit_head),
      .ej_valid(s_flit_valid),
      .ej_class(s_flit_vc[`MAR_VC_CLASS]),
      .ej_head(s_flit_head),
      .link_word_corrected(link_word_corrected),
      .link_replay_requested(link_replay_requested),
      .link_word_uncorrectable(link_word_uncorrectable),
      .link_failed(link_failed),
      .link_fail_event(link_fail_event),
      .link_expected_seq(link_expected_seq),
      .link_inject_done(link_inject_done),
      .link_reverse_uncorrectable(link_reverse_uncorrectable),
      .cfg_link_fail_threshold(cfg_link_fail_threshold),
      .cfg_inject_arm(cfg_inject_arm),
      .cfg_inject_bit_a(cfg_inject_bit_a),
      .cfg_inject_bit_b(cfg_inject_bit_b),
      .cfg_inject_two(cfg_inject_two)
  );

  // Priority and injection regulators
  mar_qos u_qos (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_qos_level(cfg_qos_level),
      .cfg_rd_reg_en(cfg_rd_reg_en),
      .cfg_rd_reg_rate(cfg_rd_reg_rate),
      .cfg_rd_reg_depth(cfg_rd_reg_depth),
      .cfg_wr_reg_en(cfg_wr_reg_en),
      .cfg_wr_reg_rate(cfg_wr_reg_rate),
      .cfg_wr_reg_depth(cfg_wr_reg_depth),
      .ar_qos(qos_ar_qos),
      .ar_prio(qos_ar_prio),
      .aw_qos(qos_aw_qos),
      .aw_prio(qos_aw_prio),
      .rd_charge_valid(qos_rd_charge_valid),
      .rd_charge_flits(qos_rd_charge_flits),
      .wr_charge_valid(qos_wr_charge_valid),
      .wr_charge_flits(qos_wr_charge_flits),
      .rd_allow(qos_rd_allow),
      .wr_allow(qos_wr_allow)
  );

  // Between the request side and the reorder buffer
  wire rd_issue_valid;
  wire [`MAR_FLITS_W-1:0] rd_issue_slots;
  wire [`MAR_RID_W-1:0] rd_issue_rid;
  wire [`MAR_AXI_ID_W-1:0] rd_issue_id;
  wire [`MAR_OST_W-1:0] rd_issue_entry;
  wire [$clog2(`MAR_PKT_BYTES)-1:0] rd_issue_addr;
  wire [`MAR_LEN_W-1:0] rd_issue_len;
  wire [`MAR_SIZE_W-1:0] rd_issue_size;
  wire rd_issue_fixed;
  wire rd_issue_last;
  wire [`MAR_FLITS_W-1:0] rd_want_slots;
  wire [`MAR_FLITS_W-1:0] rob_slot_run;
  wire rob_handle_ready;
  wire [`MAR_ROB_SLOT_W-1:0] rob_next_handle;
  wire rsp_land_valid;
  wire rsp_land_write;
  wire [`MAR_OST_W-1:0] rsp_land_entry;
  wire [`MAR_RESP_W-1:0] rsp_land_resp;
  wire rd_release_valid;
  wire [`MAR_OST_W-1:0] rd_release_entry;
  wire req_b_valid;
  wire [`MAR_AXI_ID_W-1:0] req_b_id;
  wire [`MAR_RESP_W-1:0] req_b_resp;
  wire req_b_ready;

  // Request side
  mar_ni_req #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .cfg_mode(cfg_mode),
      .cfg_tile_win_en(cfg_tile_win_en),
      .cfg_tile_base(cfg_tile_base),
      .cfg_tile_shift(cfg_tile_shift),
      .cfg_ilv_en(cfg_ilv_en),
      .cfg_ilv_base(cfg_ilv_base),
      .cfg_ilv_shift(cfg_ilv_shift),
      .cfg_ilv_tiles(cfg_ilv_tiles),
      .cfg_ilv_count(cfg_ilv_count),
      .cfg_pending(cfg_pending),
      .req_idle(req_idle),
      .tile_isolated(tile_isolated),
      .s_axi_awid(req_axi_awid),
      .s_axi_awaddr(req_axi_awaddr),
      .s_axi_awlen(req_axi_awlen),
      .s_axi_awsize(req_axi_awsize),
      .s_axi_awburst(req_axi_awburst),
      .s_axi_awlock(req_axi_awlock),
      .s_axi_awcache(req_axi_awcache),
      .s_axi_awprot(req_axi_awprot),
      .s_axi_awqos(req_axi_awqos),
      .s_axi_awregion(req_axi_awregion),
      .s_axi_awvalid(req_axi_awvalid),
      .s_axi_awready(req_axi_awready),
      .s_axi_wdata(req_axi_wdata),
      .s_axi_wstrb(req_axi_wstrb),
      .s_axi_wlast(req_axi_wlast),
      .s_axi_wvalid(req_axi_wvalid),
      .s_axi_wready(req_axi_wready),
      .s_axi_arid(req_axi_arid),
      .s_axi_araddr(req_axi_araddr),
      .s_axi_arlen(req_axi_arlen),
      .s_axi_arsize(req_axi_arsize),
      .s_axi_arburst(req_axi_arburst),
      .s_axi_arlock(req_axi_arlock),
      .s_axi_arcache(req_axi_arcache),
      .s_axi_arprot(req_axi_arprot),
      .s_axi_arqos(req_axi_arqos),
      .s_axi_arregion(req_axi_arregion),
      .s_axi_arvalid(req_axi_arvalid),
      .s_axi_arready(req_axi_arready),
      .qos_ar_qos(qos_ar_qos),
      .qos_ar_prio(qos_ar_prio),
      .qos_aw_qos(qos_aw_qos),
      .qos_aw_prio(qos_aw_prio),
      .qos_rd_charge_valid(qos_rd_charge_valid),
      .qos_rd_charge_flits(qos_rd_charge_flits),
      .qos_wr_charge_valid(qos_wr_charge_valid),
      .qos_wr_charge_flits(qos_wr_charge_flits),
      .qos_rd_allow(qos_rd_allow),
      .qos_wr_allow(qos_wr_allow),
      .m_flit_valid(inj_req_valid),
      .m_flit_head(inj_req_head),
      .m_flit_tail(inj_req_tail),
      .m_flit_data(inj_req_data),
      .m_flit_ready(inj_req_ready),
      .m_flit_credit(inj_req_credit),
      .err_valid(err_valid),
      .err_write(err_write),
      .err_resp(err_resp),
      .err_addr(err_addr),
      .err_id(err_id),
      .err_node(err_node),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_slots(rd_issue_slots),
      .rd_issue_rid(rd_issue_rid),
      .rd_issue_id(rd_issue_id),
      .rd_issue_entry(rd_issue_entry),
      .rd_issue_addr(rd_issue_addr),
      .rd_issue_len(rd_issue_len),
      .rd_issue_size(rd_issue_size),
      .rd_issue_fixed(rd_issue_fixed),
      .rd_issue_last(rd_issue_last),
      .rd_want_slots(rd_want_slots),
      .rob_slot_run(rob_slot_run),
      .rob_handle_ready(rob_handle_ready),
      .rob_next_handle(rob_next_handle),
      .rsp_land_valid(rsp_land_valid),
      .rsp_land_write(rsp_land_write),
      .rsp_land_entry(rsp_land_entry),
      .rsp_land_resp(rsp_land_resp),
      .rd_release_valid(rd_release_valid),
      .rd_release_entry(rd_release_entry),
      .m_b_valid(req_b_valid),
      .m_b_id(req_b_id),
      .m_b_resp(req_b_resp),
      .m_b_ready(req_b_ready)
  );

  // Response side and reorder buffer
  mar_ni_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .s_flit_valid(ej_rsp_valid),
      .s_flit_lane(ej_rsp_lane),
      .s_flit_head(ej_rsp_head),
      .s_flit_tail(ej_rsp_tail),
      .s_flit_data(ej_rsp_data),
      .s_credit_valid(ej_rsp_credit_valid),
      .s_credit_lane(ej_rsp_credit_lane),
      .s_axi_bid(req_axi_bid),
      .s_axi_bresp(req_axi_bresp),
      .s_axi_bvalid(req_axi_bvalid),
      .s_axi_bready(req_axi_bready),
      .s_axi_rid(req_axi_rid),
      .s_axi_rdata(req_axi_rdata),
      .s_axi_rresp(req_axi_rresp),
      .s_axi_rlast(req_axi_rlast),
      .s_axi_rvalid(req_axi_rvalid),
      .s_axi_rready(req_axi_rready),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_slots(rd_issue_slots),
      .rd_issue_rid(rd_issue_rid),
      .rd_issue_id(rd_issue_id),
      .rd_issue_entry(rd_issue_entry),
      .rd_issue_addr(rd_issue_addr),
      .rd_issue_len(rd_issue_len),
      .rd_issue_size(rd_issue_size),
      .rd_issue_fixed(rd_issue_fixed),
      .rd_issue_last(rd_issue_last),
      .rd_want_slots(rd_want_slots),
      .rob_slot_run(rob_slot_run),
      .rob_handle_ready(rob_handle_ready),
      .rob_next_handle(rob_next_handle),
      .rsp_land_valid(rsp_land_valid),
      .rsp_land_write(rsp_land_write),
      .rsp_land_entry(rsp_land_entry),
      .rsp_land_resp(rsp_land_resp),
      .rd_release_valid(rd_release_valid),
      .rd_release_entry(rd_release_entry),
      .s_b_valid(req_b_valid),
      .s_b_id(req_b_id),
      .s_b_resp(req_b_resp),
      .s_b_ready(req_b_ready)
  );

  // Target side
  mar_ni_tgt #(
      .MESH_X(MESH_X)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .tile_isolated(tile_isolated),
      .memory_clear(tgt_memory_clear),
      .s_flit_valid(ej_req_valid),
      .s_flit_lane(ej_req_lane),
      .s_flit_head(ej_req_head),
      .s_flit_tail(ej_req_tail),
      .s_flit_data(ej_req_data),
      .s_credit_valid(ej_req_credit_valid),
      .s_credit_lane(ej_req_credit_lane),
      .m_flit_valid(inj_rsp_valid),
      .m_flit_lane(inj_rsp_lane),
      .m_flit_head(inj_rsp_head),
      .m_flit_tail(inj_rsp_tail),
      .m_flit_data(inj_rsp_data),
      .m_flit_ready(inj_rsp_ready),
      .m_flit_credit(inj_rsp_credit),
      .m_axi_awid(tgt_axi_awid),
      .m_axi_awaddr(tgt_axi_awaddr),
      .m_axi_awlen(tgt_axi_awlen),
      .m_axi_awsize(tgt_axi_awsize),
      .m_axi_awburst(tgt_axi_awburst),
      .m_axi_awlock(tgt_axi_awlock),
      .m_axi_awcache(tgt_axi_awcache),
      .m_axi_awprot(tgt_axi_awprot),
      .m_axi_awqos(tgt_axi_awqos),
      .m_axi_awregion(tgt_axi_awregion),
      .m_axi_awvalid(tgt_axi_awvalid),
      .m_axi_awready(tgt_axi_awready),
      .m_axi_wdata(tgt_axi_wdata),
      .m_axi_wstrb(tgt_axi_wstrb),
      .m_axi_wlast(tgt_axi_wlast),
      .m_axi_wvalid(tgt_axi_wvalid),
      .m_axi_wready(tgt_axi_wready),
      .m_axi_bid(tgt_axi_bid),
      .m_axi_bresp(tgt_axi_bresp),
      .m_axi_bvalid(tgt_axi_bvalid),
      .m_axi_bready(tgt_axi_bready),
      .m_axi_arid(tgt_axi_arid),
      .m_axi_araddr(tgt_axi_araddr),
      .m_axi_arlen(tgt_axi_arlen),
      .m_axi_arsize(tgt_axi_arsize),
      .m_axi_arburst(tgt_axi_arburst),
      .m_axi_arlock(tgt_axi_arlock),
      .m_axi_arcache(tgt_axi_arcache),
      .m_axi_arprot(tgt_axi_arprot),
      .m_axi_arqos(tgt_axi_arqos),
      .m_axi_arregion(tgt_axi_arregion),
      .m_axi_arvalid(tgt_axi_arvalid),
      .m_axi_arready(tgt_axi_arready),
      .m_axi_rid(tgt_axi_rid),
      .m_axi_rdata(tgt_axi_rdata),
      .m_axi_rresp(tgt_axi_rresp),
      .m_axi_rlast(tgt_axi_rlast),
      .m_axi_rvalid(tgt_axi_rvalid),
      .m_axi_rready(tgt_axi_rready)
  );

  // Local link
  mar_ni_port u_port (
      .clk(clk),
      .rst_n(rst_n),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc(m_credit_vc),
      .s_flit_valid(s_flit_valid),
      .s_flit_vc(s_flit_vc),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(s_credit_valid),
      .s_credit_vc(s_credit_vc),
      .s_req_flit_valid(inj_req_valid),
      .s_req_flit_head(inj_req_head),
      .s_req_flit_tail(inj_req_tail),
      .s_req_flit_data(inj_req_data),
      .s_req_flit_ready(inj_req_ready),
      .s_req_flit_credit(inj_req_credit),
      .s_rsp_flit_valid(inj_rsp_valid),
      .s_rsp_flit_lane(inj_rsp_lane),
      .s_rsp_flit_head(inj_rsp_head),
      .s_rsp_flit_tail(inj_rsp_tail),
      .s_rsp_flit_data(inj_rsp_data),
      .s_rsp_flit_ready(inj_rsp_ready),
      .s_rsp_flit_credit(inj_rsp_credit),
      .m_req_flit_valid(ej_req_valid),
      .m_req_flit_lane(ej_req_lane),
      .m_req_flit_head(ej_req_head),
      .m_req_flit_tail(ej_req_tail),
      .m_req_flit_data(ej_req_data),
      .m_req_credit_valid(ej_req_credit_valid),
      .m_req_credit_lane(ej_req_credit_lane),
      .m_rsp_flit_valid(ej_rsp_valid),
      .m_rsp_flit_lane(ej_rsp_lane),
      .m_rsp_flit_head(ej_rsp_head),
      .m_rsp_flit_tail(ej_rsp_tail),
      .m_rsp_flit_data(ej_rsp_data),
      .m_rsp_credit_valid(ej_rsp_credit_valid),
      .m_rsp_credit_lane(ej_rsp_credit_lane)
  );

endmodule

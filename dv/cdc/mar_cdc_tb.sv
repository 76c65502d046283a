// Clock crossing testbench

`timescale 1ps / 1ps
`include "mar_defs.vh"

module mar_cdc_tb;

  localparam WATCHDOG_CYCLES = 3000000;
  localparam ISOLATE_LIMIT = 8;
  localparam MESH_PERIOD = 2352;
  localparam TILE_PERIOD = 2822;
  localparam POWER_ON_CYCLES = 16;

  // Reset window and isolation delay of the interface specification
  localparam ISOLATE_CYCLES = 4;
  localparam WINDOW_CYCLES = 4;

  // Channel numbers: the five s_axi channels, then the five m_axi channels
  localparam CH_SAW = 0;
  localparam CH_SW = 1;
  localparam CH_SAR = 2;
  localparam CH_SB = 3;
  localparam CH_SR = 4;
  localparam CH_MAW = 5;
  localparam CH_MW = 6;
  localparam CH_MAR = 7;
  localparam CH_MB = 8;
  localparam CH_MR = 9;
  localparam CHANNELS = 10;

  typedef struct packed {
    logic [`MAR_M_ID_W-1:0] id;
    logic [`MAR_ADDR_W-1:0] addr;
    logic [`MAR_LEN_W-1:0]  len;
  } addr_t;

  typedef struct packed {
    logic [`MAR_AXI_DATA_W-1:0] data;
    logic [`MAR_AXI_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct packed {
    logic [`MAR_M_ID_W-1:0] id;
    logic [`MAR_AXI_DATA_W-1:0] data;
    logic [`MAR_RESP_W-1:0] resp;
    logic last;
  } rbeat_t;

  // Clocks and resets
  logic clk = 1'b0;
  logic tile_clk = 1'b0;
  logic mesh_raw_rst_n = 1'b0;
  logic tile_rst_n = 1'b0;
  logic ni_drained = 1'b1;
  wire  rst_n;

  always #(MESH_PERIOD / 2) clk = ~clk;
  always #(TILE_PERIOD / 2) tile_clk = ~tile_clk;

  mar_rst_sync u_mesh_rst (
      .clk(clk),
      .rst_in_n(mesh_raw_rst_n),
      .rst_out_n(rst_n),
      .rst_ahead_n()
  );

  // The tile master and memory take the tile reset through a synchronizer like the crossing's,
  // and stay in reset until the power-on reset has been released once
  wire tile_delayed_rst_n;
  wire tile_sync_rst_n;
  bit  powered = 1'b0;

  mar_rst_sync u_tile_rst (
      .clk(tile_clk),
      .rst_in_n(tile_rst_n),
      .rst_out_n(tile_delayed_rst_n),
      .rst_ahead_n()
  );

  assign tile_sync_rst_n = tile_delayed_rst_n && powered;

  // Subordinate port, tile master side
  logic [`MAR_AXI_ID_W-1:0] s_axi_awid;
  logic [`MAR_ADDR_W-1:0] s_axi_awaddr;
  logic [`MAR_LEN_W-1:0] s_axi_awlen;
  logic s_axi_awvalid;
  wire s_axi_awready;
  logic [`MAR_AXI_DATA_W-1:0] s_axi_wdata;
  logic [`MAR_AXI_STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  wire s_axi_wready;
  wire [`MAR_AXI_ID_W-1:0] s_axi_bid;
  wire [`MAR_RESP_W-1:0] s_axi_bresp;
  wire s_axi_bvalid;
  logic s_axi_bready = 1'b1;
  logic [`MAR_AXI_ID_W-1:0] s_axi_arid;
  logic [`MAR_ADDR_W-1:0] s_axi_araddr;
  logic [`MAR_LEN_W-1:0] s_axi_arlen;
  logic s_axi_arvalid;
  wire s_axi_arready;
  wire [`MAR_AXI_ID_W-1:0] s_axi_rid;
  wire [`MAR_AXI_DATA_W-1:0] s_axi_rdata;
  wire [`MAR_RESP_W-1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  logic s_axi_rready = 1'b1;

  // Manager port, memory side
  wire [`MAR_M_ID_W-1:0] m_axi_awid;
  wire [`MAR_ADDR_W-1:0] m_axi_awaddr;
  wire [`MAR_LEN_W-1:0] m_axi_awlen;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b1;
  wire [`MAR_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`MAR_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b1;
  logic [`MAR_M_ID_W-1:0] m_axi_bid;
  logic [`MAR_RESP_W-1:0] m_axi_bresp;
  logic m_axi_bvalid;
  wire m_axi_bready;
  wire [`MAR_M_ID_W-1:0] m_axi_arid;
  wire [`MAR_ADDR_W-1:0] m_axi_araddr;
  wire [`MAR_LEN_W-1:0] m_axi_arlen;
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b1;
  logic [`MAR_M_ID_W-1:0] m_axi_rid;
  logic [`MAR_AXI_DATA_W-1:0] m_axi_rdata;
  logic [`MAR_RESP_W-1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  wire m_axi_rready;

  // Request side of the mesh
  wire [`MAR_AXI_ID_W-1:0] m_req_awid;
  wire [`MAR_ADDR_W-1:0] m_req_awaddr;
  wire [`MAR_LEN_W-1:0] m_req_awlen;
  wire m_req_awvalid;
  logic m_req_awready = 1'b1;
  wire [`MAR_AXI_DATA_W-1:0] m_req_wdata;
  wire [`MAR_AXI_STRB_W-1:0] m_req_wstrb;
  wire m_req_wlast;
  wire m_req_wvalid;
  logic m_req_wready = 1'b1;
  logic [`MAR_AXI_ID_W-1:0] m_req_bid;
  logic [`MAR_RESP_W-1:0] m_req_bresp;
  logic m_req_b_offer = 1'b0;
  wire m_req_bvalid;
  wire m_req_bready;
  wire [`MAR_AXI_ID_W-1:0] m_req_arid;
  wire [`MAR_ADDR_W-1:0] m_req_araddr;
  wire [`MAR_LEN_W-1:0] m_req_arlen;
  wire m_req_arvalid;
  logic m_req_arready = 1'b1;
  logic [`MAR_AXI_ID_W-1:0] m_req_rid;
  logic [`MAR_AXI_DATA_W-1:0] m_req_rdata;
  logic [`MAR_RESP_W-1:0] m_req_rresp;
  logic m_req_rlast;
  logic m_req_r_offer = 1'b0;
  wire m_req_rvalid;
  wire m_req_rready;

  // Target side of the mesh
  logic [`MAR_M_ID_W-1:0] s_tgt_awid;
  logic [`MAR_ADDR_W-1:0] s_tgt_awaddr;
  logic [`MAR_LEN_W-1:0] s_tgt_awlen;
  logic s_tgt_aw_offer = 1'b0;
  wire s_tgt_awvalid;
  wire s_tgt_awready;
  logic [`MAR_AXI_DATA_W-1:0] s_tgt_wdata;
  logic [`MAR_AXI_STRB_W-1:0] s_tgt_wstrb;
  logic s_tgt_wlast;
  logic s_tgt_w_offer = 1'b0;
  wire s_tgt_wvalid;
  wire s_tgt_wready;
  wire [`MAR_M_ID_W-1:0] s_tgt_bid;
  wire [`MAR_RESP_W-1:0] s_tgt_bresp;
  wire s_tgt_bvalid;
  logic s_tgt_bready = 1'b1;
  logic [`MAR_M_ID_W-1:0] s_tgt_arid;
  logic [`MAR_ADDR_W-1:0] s_tgt_araddr;
  logic [`MAR_LEN_W-1:0] s_tgt_arlen;
  logic s_tgt_ar_offer = 1'b0;
  wire s_tgt_arvalid;
  wire s_tgt_arready;
  wire [`MAR_M_ID_W-1:0] s_tgt_rid;
  wire [`MAR_AXI_DATA_W-1:0] s_tgt_rdata;
  wire [`MAR_RESP_W-1:0] s_tgt_rresp;
  wire s_tgt_rlast;
  wire s_tgt_rvalid;
  logic s_tgt_rready = 1'b1;
  wire tile_isolated;

  // Unused AXI side-band fields
  wire [`MAR_SIZE_W-1:0] unused_size[0:3];
  wire [`MAR_BURST_W-1:0] unused_burst[0:3];
  wire unused_lock[0:3];
  wire [`MAR_CACHE_W-1:0] unused_cache[0:3];
  wire [`MAR_PROT_W-1:0] unused_prot[0:3];
  wire [`MAR_QOS_W-1:0] unused_qos[0:3];
  wire [`MAR_REGION_W-1:0] unused_region[0:3];

  mar_cdc dut (
      .clk(clk),
      .rst_n(rst_n),
      .tile_clk(tile_clk),
      .tile_rst_n(tile_rst_n),
      .tile_isolated(tile_isolated),
      .ni_drained(ni_drained),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(3'd4),
      .s_axi_awburst(`MAR_BURST_INCR),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awregion(4'd0),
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
      .s_axi_arsize(3'd4),
      .s_axi_arburst(`MAR_BURST_INCR),
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_arregion(4'd0),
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
      .m_axi_awsize(unused_size[0]),
      .m_axi_awburst(unused_burst[0]),
      .m_axi_awlock(unused_lock[0]),
      .m_axi_awcache(unused_cache[0]),
      .m_axi_awprot(unused_prot[0]),
      .m_axi_awqos(unused_qos[0]),
      .m_axi_awregion(unused_region[0]),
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
      .m_axi_arsize(unused_size[1]),
      .m_axi_arburst(unused_burst[1]),
      .m_axi_arlock(unused_lock[1]),
      .m_axi_arcache(unused_cache[1]),
      .m_axi_arprot(unused_prot[1]),
      .m_axi_arqos(unused_qos[1]),
      .m_axi_arregion(unused_region[1]),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_req_awid(m_req_awid),
      .m_req_awaddr(m_req_awaddr),
      .m_req_awlen(m_req_awlen),
      .m_req_awsize(unused_size[2]),
      .m_req_awburst(unused_burst[2]),
      .m_req_awlock(unused_lock[2]),
      .m_req_awcache(unused_cache[2]),
      .m_req_awprot(unused_prot[2]),
      .m_req_awqos(unused_qos[2]),
      .m_req_awregion(unused_region[2]),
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
      .m_req_arsize(unused_size[3]),
      .m_req_arburst(unused_burst[3]),
      .m_req_arlock(unused_lock[3]),
      .m_req_arcache(unused_cache[3]),
      .m_req_arprot(unused_prot[3]),
      .m_req_arqos(unused_qos[3]),
      .m_req_arregion(unused_region[3]),
      .m_req_arvalid(m_req_arvalid),
      .m_req_arready(m_req_arready),
      .m_req_rid(m_req_rid),
      .m_req_rdata(m_req_rdata),
      .m_req_rresp(m_req_rresp),
      .m_req_rlast(m_req_rlast),
      .m_req_rvalid(m_req_rvalid),
      .m_req_rready(m_req_rready),
      .s_tgt_awid(s_tgt_awid),
      .s_tgt_awaddr(s_tgt_awaddr),
      .s_tgt_awlen(s_tgt_awlen),
      .s_tgt_awsize(3'd4),
      .s_tgt_awburst(`MAR_BURST_INCR),
      .s_tgt_awlock(1'b0),
      .s_tgt_awcache(4'd0),
      .s_tgt_awprot(3'd0),
      .s_tgt_awqos(4'd0),
      .s_tgt_awregion(4'd0),
      .s_tgt_awvalid(s_tgt_awvalid),
      .s_tgt_awready(s_tgt_awready),
      .s_tgt_wdata(s_tgt_wdata),
      .s_tgt_wstrb(s_tgt_wstrb),
      .s_tgt_wlast(s_tgt_wlast),
      .s_tgt_wvalid(s_tgt_wvalid),
      .s_tgt_wready(s_tgt_wready),
      .s_tgt_bid(s_tgt_bid),
      .s_tgt_bresp(s_tgt_bresp),
      .s_tgt_bvalid(s_tgt_bvalid),
      .s_tgt_bready(s_tgt_bready),
      .s_tgt_arid(s_tgt_arid),
      .s_tgt_araddr(s_tgt_araddr),
      .s_tgt_arlen(s_tgt_arlen),
      .s_tgt_arsize(3'd4),
      .s_tgt_arburst(`MAR_BURST_INCR),
      .s_tgt_arlock(1'b0),
      .s_tgt_arcache(4'd0),
      .s_tgt_arprot(3'd0),
      .s_tgt_arqos(4'd0),
      .s_tgt_arregion(4'd0),
      .s_tgt_arvalid(s_tgt_arvalid),
      .s_tgt_arready(s_tgt_arready),
      .s_tgt_rid(s_tgt_rid),
      .s_tgt_rdata(s_tgt_rdata),
      .s_tgt_rresp(s_tgt_rresp),
      .s_tgt_rlast(s_tgt_rlast),
      .s_tgt_rvalid(s_tgt_rvalid),
      .s_tgt_rready(s_tgt_rready)
  );

  // Mesh-side producers offer nothing while the mesh is in reset
  assign s_tgt_awvalid = rst_n && s_tgt_aw_offer;
  assign s_tgt_wvalid  = rst_n && s_tgt_w_offer;
  assign s_tgt_arvalid = rst_n && s_tgt_ar_offer;
  assign m_req_bvalid  = rst_n && m_req_b_offer;
  assign m_req_rvalid  = rst_n && m_req_r_offer;

  // Stimulus queues, one per producing channel
  addr_t tile_aw_q[$];
  wbeat_t tile_w_q[$];
  addr_t tile_ar_q[$];
  addr_t tgt_aw_q[$];
  wbeat_t tgt_w_q[$];
  addr_t tgt_ar_q[$];
  rbeat_t mem_r_q[$];
  logic [`MAR_M_ID_W-1:0] mem_b_q[$];
  logic [`MAR_AXI_ID_W-1:0] req_b_q[$];
  rbeat_t req_r_q[$];

  // Observed transfers
  addr_t seen_req_aw[$];
  wbeat_t seen_req_w[$];
  addr_t seen_req_ar[$];
  addr_t seen_mem_aw[$];
  wbeat_t seen_mem_w[$];
  addr_t seen_mem_ar[$];
  logic [`MAR_M_ID_W-1:0] seen_tgt_b[$];
  rbeat_t seen_tgt_r[$];
  logic [`MAR_AXI_ID_W-1:0] seen_tile_b[$];
  rbeat_t seen_tile_r[$];
  longint mem_ar_time[$];
  longint mem_w_time[$];
  longint mem_aw_time[$];
  logic [`MAR_M_ID_W-1:0] mem_aw_ids[$];
  int mem_w_bursts = 0;
  logic [`MAR_M_ID_W-1:0] tgt_bid_sample;
  logic mesh_was_up = 1'b0;
  int mem_aw_lens[$];
  int mem_w_lens[$];
  int mem_beats = 0;
  int mem_w_done = 0;
  bit mem_auto_r = 1'b0;
  bit mem_random_ready = 1'b0;
  logic [`MAR_M_ID_W-1:0] mem_b_id;

  int errors = 0;
  int passed = 0;
  int failed = 0;

  // Acceptance and delivery of tagged transfers, keyed by channel and tag
  longint accepted_at[longint];
  int delivered_before[longint];
  int delivered_after[longint];
  bit reset_released = 1'b0;
  int mem_r_seq = 0;
  bit mem_hold_b = 1'b0;
  bit tgt_flush_isolated = 1'b0;

  // Backpressure on every output channel: percent of cycles with READY low, and long stalls
  int bp_percent = 0;
  bit bp_long = 1'b0;
  int stall_left[CHANNELS];
  int window_serial = 0;

  // Cycles with STATUS.ISOLATED set while only the mesh is reset
  bit watch_isolation = 1'b0;
  int isolated_cycles = 0;
  bit tile_held_reset = 1'b0;
  int tgt_ready_in_isolation = 0;
  int req_valid_in_isolation = 0;

  // Tile master
  always @(posedge tile_clk) begin
    if (!tile_sync_rst_n) begin
      tile_aw_q.delete();
      tile_w_q.delete();
      tile_ar_q.delete();
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        void'(tile_aw_q.pop_front());
        note_accepted(CH_SAW, s_axi_awaddr);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        void'(tile_w_q.pop_front());
        note_accepted(CH_SW, s_axi_wdata[31:0]);
      end
      if (s_axi_arvalid && s_axi_arready) begin
        void'(tile_ar_q.pop_front());
        note_accepted(CH_SAR, s_axi_araddr);
      end
      if (s_axi_bvalid && s_axi_bready) begin
        seen_tile_b.push_back(s_axi_bid);
        note_delivered(CH_SB, s_axi_bid);
      end
      if (s_axi_rvalid && s_axi_rready) begin
        note_delivered(CH_SR, s_axi_rdata[31:0]);
        seen_tile_r.push_back('{id: s_axi_rid, data: s_axi_rdata, resp: s_axi_rresp,
                              last: s_axi_rlast});
      end
    end

    // Drive the next cycle from the updated queues
    s_axi_awvalid <= tile_sync_rst_n && (tile_aw_q.size() != 0);
    s_axi_wvalid <= tile_sync_rst_n && (tile_w_q.size() != 0);
    s_axi_arvalid <= tile_sync_rst_n && (tile_ar_q.size() != 0);
    {s_axi_awid, s_axi_awaddr, s_axi_awlen} <= '0;
    {s_axi_wdata, s_axi_wstrb, s_axi_wlast} <= '0;
    {s_axi_arid, s_axi_araddr, s_axi_arlen} <= '0;
    if (tile_aw_q.size() != 0) begin
      s_axi_awid   <= tile_aw_q[0].id[`MAR_AXI_ID_W-1:0];
      s_axi_awaddr <= tile_aw_q[0].addr;
      s_axi_awlen  <= tile_aw_q[0].len;
    end
    if (tile_w_q.size() != 0) {s_axi_wdata, s_axi_wstrb, s_axi_wlast} <= tile_w_q[0];
    if (tile_ar_q.size() != 0) begin
      s_axi_arid   <= tile_ar_q[0].id[`MAR_AXI_ID_W-1:0];
      s_axi_araddr <= tile_ar_q[0].addr;
      s_axi_arlen  <= tile_ar_q[0].len;
    end
  end


  // Mesh request side and mesh target side
  always @(posedge clk) begin
    mesh_was_up <= rst_n;
    if (!rst_n && mesh_was_up) begin
      tgt_aw_q.delete();
      tgt_w_q.delete();
      tgt_ar_q.delete();
      req_b_q.delete();
      req_r_q.delete();
    end else if (rst_n) begin
      if (m_req_awvalid && m_req_awready) begin
        seen_req_aw.push_back('{id: m_req_awid, addr: m_req_awaddr, len: m_req_awlen});
        note_delivered(CH_SAW, m_req_awaddr);
      end
      if (m_req_wvalid && m_req_wready) begin
        seen_req_w.push_back('{data: m_req_wdata, strb: m_req_wstrb, last: m_req_wlast});
        note_delivered(CH_SW, m_req_wdata[31:0]);
      end
      if (m_req_arvalid && m_req_arready) begin
        seen_req_ar.push_back('{id: m_req_arid, addr: m_req_araddr, len: m_req_arlen});
        note_delivered(CH_SAR, m_req_araddr);
      end
      if (m_req_bvalid && m_req_bready) begin
        void'(req_b_q.pop_front());
        note_accepted(CH_SB, m_req_bid);
      end
      if (m_req_rvalid && m_req_rready) begin
        void'(req_r_q.pop_front());
        note_accepted(CH_SR, m_req_rdata[31:0]);
      end
      if (s_tgt_awvalid && s_tgt_awready) begin
        void'(tgt_aw_q.pop_front());
        note_accepted(CH_MAW, s_tgt_awaddr);
      end
      if (s_tgt_wvalid && s_tgt_wready) begin
        void'(tgt_w_q.pop_front());
        note_accepted(CH_MW, s_tgt_wdata[31:0]);
      end
      if (s_tgt_arvalid && s_tgt_arready) begin
        void'(tgt_ar_q.pop_front());
        note_accepted(CH_MAR, s_tgt_araddr);
      end
      if (s_tgt_bvalid && s_tgt_bready) begin
        tgt_bid_sample = s_tgt_bid;
        seen_tgt_b.push_back(tgt_bid_sample);
        note_delivered(CH_MB, s_tgt_bid);
      end
      if (s_tgt_rvalid && s_tgt_rready) begin
        note_delivered(CH_MR, s_tgt_rdata[31:0]);
        seen_tgt_r.push_back('{id: s_tgt_rid, data: s_tgt_rdata, resp: s_tgt_rresp,
                             last: s_tgt_rlast});
      end
    end

    if (watch_isolation && tile_isolated) isolated_cycles++;

    // Model the target, which drops its queued requests for an isolated tile
    if (tgt_flush_isolated && tile_isolated) begin
      tgt_aw_q.delete();
      tgt_w_q.delete();
      tgt_ar_q.delete();
    end

    // Count closed-port violations while isolated
    if (tile_isolated && (s_tgt_awready || s_tgt_wready || s_tgt_arready)) begin
      tgt_ready_in_isolation++;
    end
    if (tile_isolated && (m_req_awvalid || m_req_wvalid || m_req_arvalid)) begin
      req_valid_in_isolation++;
    end

    // Drive the next cycle from the updated queues
    s_tgt_aw_offer <= (tgt_aw_q.size() != 0);
    s_tgt_w_offer <= (tgt_w_q.size() != 0);
    s_tgt_ar_offer <= (tgt_ar_q.size() != 0);
    m_req_b_offer <= (req_b_q.size() != 0);
    m_req_r_offer <= (req_r_q.size() != 0);
    {s_tgt_awid, s_tgt_awaddr, s_tgt_awlen} <= '0;
    {s_tgt_wdata, s_tgt_wstrb, s_tgt_wlast} <= '0;
    {s_tgt_arid, s_tgt_araddr, s_tgt_arlen} <= '0;
    m_req_bid <= '0;
    m_req_bresp <= '0;
    {m_req_rid, m_req_rdata, m_req_rresp, m_req_rlast} <= '0;
    if (tgt_aw_q.size() != 0) {s_tgt_awid, s_tgt_awaddr, s_tgt_awlen} <= tgt_aw_q[0];
    if (tgt_w_q.size() != 0) {s_tgt_wdata, s_tgt_wstrb, s_tgt_wlast} <= tgt_w_q[0];
    if (tgt_ar_q.size() != 0) {s_tgt_arid, s_tgt_araddr, s_tgt_arlen} <= tgt_ar_q[0];
    if (req_b_q.size() != 0) m_req_bid <= req_b_q[0];
    if (req_r_q.size() != 0) begin
      m_req_rid   <= req_r_q[0].id[`MAR_AXI_ID_W-1:0];
      m_req_rdata <= req_r_q[0].data;
      m_req_rresp <= req_r_q[0].resp;
      m_req_rlast <= req_r_q[0].last;
    end
  end


  // Tile memory: records requests, answers a B when a write's AW and last beat are both in
  always @(posedge tile_clk) begin
    if (!tile_sync_rst_n) begin
      mem_r_q.delete();
      mem_b_q.delete();
      mem_aw_ids.delete();
      mem_w_bursts = 0;
      mem_aw_lens.delete();
      mem_w_lens.delete();
      mem_beats  = 0;
      mem_w_done = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        seen_mem_aw.push_back('{id: m_axi_awid, addr: m_axi_awaddr, len: m_axi_awlen});
        mem_aw_time.push_back($time);
        note_delivered(CH_MAW, m_axi_awaddr);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        seen_mem_w.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
        mem_w_time.push_back($time);
        if (m_axi_wstrb != '0) note_delivered(CH_MW, m_axi_wdata[31:0]);
      end
      if (m_axi_arvalid && m_axi_arready) begin
        seen_mem_ar.push_back('{id: m_axi_arid, addr: m_axi_araddr, len: m_axi_arlen});
        mem_ar_time.push_back($time);
        note_delivered(CH_MAR, m_axi_araddr);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        void'(mem_b_q.pop_front());
        note_accepted(CH_MB, m_axi_bid);
      end

      // Answer each write once its AW and its last beat have both been taken
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        mem_w_bursts++;
      end
      if (m_axi_awvalid && m_axi_awready) mem_aw_ids.push_back(m_axi_awid);
      if (mem_w_bursts != 0 && mem_aw_ids.size() != 0 &&
          !(m_axi_wvalid && m_axi_wready && m_axi_wlast) &&
          !(m_axi_awvalid && m_axi_awready)) begin
        mem_b_id = mem_aw_ids.pop_front();
        mem_b_q.push_back(mem_b_id);
        mem_w_bursts--;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        void'(mem_r_q.pop_front());
        note_accepted(CH_MR, m_axi_rdata[31:0]);
      end

      // A W beat needs its AW presented or taken, and every burst must match its AW length
      if (m_axi_wvalid && m_axi_wready) begin
        if (mem_aw_lens.size() + (m_axi_awvalid ? 1 : 0) <= mem_w_done) begin
          $display("ERROR %0t: W beat on the manager port before its AW", $time);
          errors++;
        end
        mem_beats++;
        if (m_axi_wlast) begin
          mem_w_lens.push_back(mem_beats);
          mem_beats = 0;
          mem_w_done++;
        end
      end
      if (m_axi_awvalid && m_axi_awready) mem_aw_lens.push_back(int'(m_axi_awlen) + 1);
      while (mem_aw_lens.size() != 0 && mem_w_lens.size() != 0) begin
        if (mem_aw_lens[0] != mem_w_lens[0]) begin
          $display("ERROR %0t: W burst of %0d beats for an AW of %0d", $time, mem_w_lens[0],
                   mem_aw_lens[0]);
          errors++;
        end
        void'(mem_aw_lens.pop_front());
        void'(mem_w_lens.pop_front());
        mem_w_done--;
      end

      // Answer reads by themselves in the random test
      if (mem_auto_r && m_axi_arvalid && m_axi_arready) begin
        for (int k = 0; k <= int'(m_axi_arlen); k++) begin
          mem_r_seq++;
          mem_r_q.push_back('{id: m_axi_arid, data: {4{32'h4000_0000 + 32'(mem_r_seq)}},
                            resp: `MAR_RESP_OKAY, last: k == int'(m_axi_arlen)});
        end
      end
    end

    // Random memory backpressure
    if (mem_random_ready) begin
      m_axi_awready <= ($urandom % 100) < 50;
      m_axi_wready  <= ($urandom % 100) < 60;
      m_axi_arready <= ($urandom % 100) < 50;
    end

    // Drive the next cycle from the updated queues
    m_axi_bvalid <= tile_sync_rst_n && (mem_b_q.size() != 0) && !mem_hold_b;
    m_axi_rvalid <= tile_sync_rst_n && (mem_r_q.size() != 0);
    m_axi_bid <= (mem_b_q.size() != 0) ? mem_b_q[0] : '0;
    m_axi_bresp <= `MAR_RESP_OKAY;
    {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} <= '0;
    if (mem_r_q.size() != 0) {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} <= mem_r_q[0];
  end


  // Next READY of one output channel under backpressure
  function automatic bit next_ready(input int channel);
    if (stall_left[channel] > 0) begin
      stall_left[channel]--;
      return 1'b0;
    end
    if (bp_long && ($urandom % 100) < 3) begin
      stall_left[channel] = 20 + ($urandom % 120);
      return 1'b0;
    end
    return ($urandom % 100) >= bp_percent;
  endfunction

  // Backpressure in the tile clock
  always @(posedge tile_clk) begin
    if (bp_percent != 0 || bp_long) begin
      s_axi_bready  <= next_ready(CH_SB);
      s_axi_rready  <= next_ready(CH_SR);
      m_axi_awready <= next_ready(CH_MAW);
      m_axi_wready  <= next_ready(CH_MW);
      m_axi_arready <= next_ready(CH_MAR);
    end
  end

  // Backpressure in the mesh clock
  always @(posedge clk) begin
    if (bp_percent != 0 || bp_long) begin
      m_req_awready <= next_ready(CH_SAW);
      m_req_wready  <= next_ready(CH_SW);
      m_req_arready <= next_ready(CH_SAR);
      s_tgt_bready  <= next_ready(CH_MB);
      s_tgt_rready  <= next_ready(CH_MR);
    end
  end

  // Record tagged transfers
  function automatic longint tag_key(input int channel, input longint tag);
    return (longint'(channel) << 48) | (tag & 48'hFFFF_FFFF_FFFF);
  endfunction

  function automatic void note_accepted(input int channel, input longint tag);
    accepted_at[tag_key(channel, tag)] = $time;
  endfunction

  function automatic void note_delivered(input int channel, input longint tag);
    longint key = tag_key(channel, tag);
    if (reset_released) begin
      delivered_after[key] = delivered_after.exists(key) ? delivered_after[key] + 1 : 1;
    end else begin
      delivered_before[key] = delivered_before.exists(key) ? delivered_before[key] + 1 : 1;
    end
  endfunction

  function automatic void clear_records();
    accepted_at.delete();
    delivered_before.delete();
    delivered_after.delete();
    reset_released = 1'b0;
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      $display("ERROR %0t: %s", $time, message);
      errors++;
    end
  endtask

  task automatic finish_test(input string name, input int start_errors);
    string suffix;
    if ($value$plusargs("SUFFIX=%s", suffix)) name = {name, ".", suffix};
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors - start_errors);
    end
  endtask

  task automatic clear_seen();
    seen_req_aw.delete();
    seen_req_w.delete();
    seen_req_ar.delete();
    seen_mem_aw.delete();
    seen_mem_w.delete();
    seen_mem_ar.delete();
    seen_tgt_b.delete();
    seen_tgt_r.delete();
    seen_tile_b.delete();
    seen_tile_r.delete();
    mem_ar_time.delete();
    mem_w_time.delete();
    mem_aw_time.delete();
  endtask

  // Wait in the mesh clock for a condition, with a bound
  task automatic wait_mesh(input int limit, ref bit flag);
    int count;
    count = 0;
    while (!flag && count < limit) begin
      @(posedge clk);
      count++;
    end
  endtask

  task automatic mesh_reset(input int cycles);
    @(negedge clk);
    mesh_raw_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    mesh_raw_rst_n = 1'b1;
  endtask

  task automatic tile_reset(input int cycles);
    @(negedge tile_clk);
    tile_rst_n = 1'b0;
    repeat (cycles) @(posedge tile_clk);
    @(negedge tile_clk);
    tile_rst_n = 1'b1;
  endtask

  // Wait for the tile master's own reset to pass, then queue in its first cycle out of reset
  task automatic wait_tile_up();
    wait (!tile_sync_rst_n);
    wait (tile_sync_rst_n);
    @(negedge tile_clk);
  endtask

  // Queue transfers before the synchronized reset ends, so they are offered in its first cycle
  task automatic wait_mesh_up();
    while (!mesh_raw_rst_n) @(negedge clk);
  endtask

  function automatic wbeat_t beat(input int value, input int strobes, input bit last);
    wbeat_t result;
    result.data = {4{value}};
    result.strb = strobes[`MAR_AXI_STRB_W-1:0];
    result.last = last;
    return result;
  endfunction

  function automatic addr_t request(input int id, input longint addr, input int len);
    addr_t result;
    result.id   = id[`MAR_M_ID_W-1:0];
    result.addr = addr[`MAR_ADDR_W-1:0];
    result.len  = len[`MAR_LEN_W-1:0];
    return result;
  endfunction

  // Let the crossing settle
  task automatic settle();
    repeat (60) @(posedge clk);
    repeat (60) @(posedge tile_clk);
  endtask

  // Ordinary traffic through all ten FIFOs
  task automatic test_basic();
    int start_errors = errors;
    rbeat_t rb;
    $display("cdc.basic: transfers through every channel");
    clear_seen();
    tile_aw_q.push_back(request(8'h21, 40'h12_3456_7000, 1));
    tile_w_q.push_back(beat(32'h1111_0000, 16'hFFFF, 1'b0));
    tile_w_q.push_back(beat(32'h1111_0001, 16'h00FF, 1'b1));
    tile_ar_q.push_back(request(8'h22, 40'h00_0000_8000, 3));
    tgt_aw_q.push_back(request(14'h0A21, 40'h00_1000_0040, 0));
    tgt_w_q.push_back(beat(32'h2222_0000, 16'hF0F0, 1'b1));
    tgt_ar_q.push_back(request(14'h0B22, 40'h00_2000_0000, 1));
    req_b_q.push_back(8'h21);
    rb = '{id: 14'h22, data: {4{32'h3333_0000}}, resp: `MAR_RESP_OKAY, last: 1'b1};
    req_r_q.push_back(rb);
    settle();
    rb = '{id: 14'h0B22, data: {4{32'h4444_0000}}, resp: `MAR_RESP_OKAY, last: 1'b1};
    mem_r_q.push_back(rb);
    settle();
    check(seen_req_aw.size() == 1 && seen_req_aw[0] == request(8'h21, 40'h12_3456_7000, 1),
          "request AW");
    check(seen_req_w.size() == 2 && seen_req_w[1] == beat(32'h1111_0001, 16'h00FF, 1'b1),
          "request W");
    check(seen_req_ar.size() == 1 && seen_req_ar[0].addr == 40'h00_0000_8000, "request AR");
    check(seen_tile_b.size() == 1 && seen_tile_b[0] == 8'h21, "tile B");
    check(seen_tile_r.size() == 1 && seen_tile_r[0].data == {4{32'h3333_0000}}, "tile R");
    check(seen_mem_aw.size() == 1 && seen_mem_aw[0] == request(14'h0A21, 40'h00_1000_0040, 0),
          "memory AW");
    check(seen_mem_w.size() == 1 && seen_mem_w[0] == beat(32'h2222_0000, 16'hF0F0, 1'b1),
          "memory W");
    check(seen_mem_ar.size() == 1 && seen_mem_ar[0].id == 14'h0B22, "memory AR");
    check(seen_tgt_b.size() == 1 && seen_tgt_b[0] == 14'h0A21, $sformatf(
          "target B, saw %0d id %h", seen_tgt_b.size(), seen_tgt_b[0]));
    check(seen_tgt_r.size() == 1 && seen_tgt_r[0].data == {4{32'h4444_0000}}, "target R");
    finish_test("cdc.basic", start_errors);
  endtask

  // Mesh reset in the middle of a manager W burst
  task automatic test_w_owed();
    int start_errors = errors;
    $display("cdc.mesh_reset_w_owed: finish an open W burst with zero strobes");
    clear_seen();
    tgt_aw_q.push_back(request(14'h0123, 40'h00_0000_1000, 7));
    for (int k = 0; k < 3; k++) tgt_w_q.push_back(beat(32'hA000_0000 + k, 16'hFFFF, 1'b0));
    settle();
    check(seen_mem_w.size() == 3, "three real beats before the reset");
    mesh_reset(20);

    // New write in the first cycle out of reset
    wait_mesh_up();
    tgt_aw_q.push_back(request(14'h0456, 40'h00_0000_2000, 0));
    tgt_w_q.push_back(beat(32'hB000_0000, 16'h0F0F, 1'b1));
    settle();
    settle();
    settle();
    check(seen_mem_aw.size() == 2, "two AWs on the manager port");
    check(seen_mem_w.size() == 9, $sformatf("nine W beats, saw %0d", seen_mem_w.size()));
    if (seen_mem_w.size() == 9) begin
      for (int k = 0; k < 3; k++) begin
        check(seen_mem_w[k] == beat(32'hA000_0000 + k, 16'hFFFF, 1'b0), "real beat kept");
      end
      for (int k = 3; k < 8; k++) begin
        check(seen_mem_w[k].strb == '0, $sformatf("beat %0d has zero strobes", k));
        check(seen_mem_w[k].last == (k == 7), $sformatf("beat %0d WLAST", k));
      end
      check(seen_mem_w[8] == beat(32'hB000_0000, 16'h0F0F, 1'b1), "new beat after the reset");
    end
    if (seen_mem_aw.size() == 2) begin
      check(seen_mem_aw[1] == request(14'h0456, 40'h00_0000_2000, 0), "new AW after the reset");
    end
    check(seen_tgt_b.size() == 1 && seen_tgt_b[0] == 14'h0456, "old B absorbed, new B passed");
    finish_test("cdc.mesh_reset_w_owed", start_errors);
  endtask

  // Mesh reset while the memory has taken W before AW
  task automatic test_aw_held();
    int start_errors = errors;
    $display("cdc.mesh_reset_aw_held: AW held stable while the memory takes W first");
    clear_seen();
    m_axi_awready = 1'b0;
    tgt_aw_q.push_back(request(14'h0321, 40'h00_0000_3000, 3));
    tgt_w_q.push_back(beat(32'hC000_0000, 16'hFFFF, 1'b0));
    tgt_w_q.push_back(beat(32'hC000_0001, 16'hFFFF, 1'b0));
    settle();
    check(m_axi_awvalid && (m_axi_awid == 14'h0321), "AW presented");
    check(seen_mem_w.size() == 2, "memory took W before AW");
    mesh_reset(30);
    wait_mesh_up();
    tgt_ar_q.push_back(request(14'h0654, 40'h00_0000_4000, 0));
    settle();
    check(m_axi_awvalid && (m_axi_awaddr == 40'h00_0000_3000), "AW still presented");
    check(seen_mem_ar.size() == 0, "no new request while the old write is owed");
    @(negedge tile_clk);
    m_axi_awready = 1'b1;
    settle();
    settle();
    check(seen_mem_aw.size() == 1 && seen_mem_aw[0] == request(14'h0321, 40'h00_0000_3000, 3),
          "held AW accepted unchanged");
    check(seen_mem_w.size() == 4, $sformatf("four W beats, saw %0d", seen_mem_w.size()));
    if (seen_mem_w.size() == 4) begin
      check(seen_mem_w[2].strb == '0 && seen_mem_w[3].strb == '0 && seen_mem_w[3].last,
            "owed beats zero strobe with WLAST");
    end
    check(seen_tgt_b.size() == 0, "old B absorbed");
    check(seen_mem_ar.size() == 1 && seen_mem_ar[0].id == 14'h0654, "new AR after recovery");
    mem_r_q.push_back('{id: 14'h0654, data: {4{32'hD000_0000}}, resp: `MAR_RESP_OKAY, last: 1'b1
                      });
    settle();
    check(seen_tgt_r.size() == 1 && seen_tgt_r[0].id == 14'h0654, "new R passed");
    finish_test("cdc.mesh_reset_aw_held", start_errors);
  endtask

  // Mesh reset with a read outstanding at the memory
  task automatic test_r_absorbed();
    int start_errors = errors;
    longint rlast_time;
    $display("cdc.mesh_reset_r_absorbed: absorb an old R before a new AR");
    clear_seen();
    tgt_ar_q.push_back(request(14'h0777, 40'h00_0000_5000, 1));
    settle();
    check(seen_mem_ar.size() == 1, "old AR accepted by the memory");
    mesh_reset(20);
    wait_mesh_up();
    tgt_ar_q.push_back(request(14'h0777, 40'h00_0000_6000, 0));
    settle();
    check(seen_mem_ar.size() == 1, "new AR waits for the old R");
    mem_r_q.push_back('{id: 14'h0777, data: {4{32'hE000_0000}}, resp: `MAR_RESP_OKAY, last: 1'b0
                      });
    mem_r_q.push_back('{id: 14'h0777, data: {4{32'hE000_0001}}, resp: `MAR_RESP_OKAY, last: 1'b1
                      });
    while (mem_r_q.size() != 0) @(posedge tile_clk);
    rlast_time = $time;
    settle();
    check(seen_mem_ar.size() == 2, "new AR issued after the old R");
    if (seen_mem_ar.size() == 2) begin
      check(mem_ar_time[1] > rlast_time - 3000, "new AR not before the old RLAST");
      check(seen_mem_ar[1].addr == 40'h00_0000_6000, "new AR address");
    end
    mem_r_q.push_back('{id: 14'h0777, data: {4{32'hF000_0000}}, resp: `MAR_RESP_OKAY, last: 1'b1
                      });
    settle();
    check(seen_tgt_r.size() == 1 && seen_tgt_r[0].data == {4{32'hF000_0000}},
          "only the new R reaches the target side");
    finish_test("cdc.mesh_reset_r_absorbed", start_errors);
  endtask

  // Mesh reset in the middle of a subordinate W burst
  task automatic test_s_w_dropped();
    int start_errors = errors;
    $display("cdc.mesh_reset_s_w_dropped: drop the rest of an open tile W burst");
    clear_seen();
    m_req_wready = 1'b1;
    tile_aw_q.push_back(request(8'h31, 40'h00_0000_7000, 3));
    tile_w_q.push_back(beat(32'h5000_0000, 16'hFFFF, 1'b0));
    tile_w_q.push_back(beat(32'h5000_0001, 16'hFFFF, 1'b0));
    settle();
    check(seen_req_w.size() == 2, "two beats reached the request side");
    mesh_reset(20);
    clear_seen();
    tile_w_q.push_back(beat(32'h5000_0002, 16'hFFFF, 1'b0));
    tile_w_q.push_back(beat(32'h5000_0003, 16'hFFFF, 1'b1));
    tile_aw_q.push_back(request(8'h32, 40'h00_0000_7100, 0));
    tile_w_q.push_back(beat(32'h6000_0000, 16'h000F, 1'b1));
    tile_ar_q.push_back(request(8'h33, 40'h00_0000_7200, 0));
    settle();
    settle();
    check(tile_w_q.size() == 0, "tile W beats all taken");
    check(seen_req_aw.size() == 1 && seen_req_aw[0].id == 8'h32, "only the new AW passes");
    check(seen_req_w.size() == 1 && seen_req_w[0] == beat(32'h6000_0000, 16'h000F, 1'b1),
          "only the new W beat passes");
    check(seen_req_ar.size() == 1 && seen_req_ar[0].id == 8'h33, "AR passes");
    finish_test("cdc.mesh_reset_s_w_dropped", start_errors);
  endtask

  // Mesh reset while tile W beats wait ahead of their AW
  task automatic test_s_w_early();
    int start_errors = errors;
    wbeat_t expected[$];
    $display("cdc.mesh_reset_s_w_early: W beats offered ahead of their AW across a mesh reset");
    clear_seen();
    m_req_awready = 1'b1;
    m_req_wready  = 1'b1;

    // Offer three beats of a four-beat burst with no AW
    for (int k = 0; k < 3; k++) tile_w_q.push_back(beat(32'h6800_0000 + k, 16'hFFFF, 1'b0));
    settle();
    check(seen_req_w.size() == 0 && tile_w_q.size() == 3, $sformatf(
          "%0d W beats taken ahead of their AW", 3 - tile_w_q.size()));
    mesh_reset(20);

    // Send the AW, the last beat and a second burst
    clear_seen();
    tile_aw_q.push_back(request(8'h35, 40'h00_0000_7400, 3));
    tile_w_q.push_back(beat(32'h6800_0003, 16'hFFFF, 1'b1));
    tile_aw_q.push_back(request(8'h36, 40'h00_0000_7500, 3));
    for (int k = 0; k < 4; k++) tile_w_q.push_back(beat(32'h6900_0000 + k, 16'hFFFF, k == 3));
    for (int k = 0; k < 4; k++) expected.push_back(beat(32'h6800_0000 + k, 16'hFFFF, k == 3));
    for (int k = 0; k < 4; k++) expected.push_back(beat(32'h6900_0000 + k, 16'hFFFF, k == 3));
    settle();
    settle();
    check(tile_aw_q.size() == 0 && tile_w_q.size() == 0, "tile AW and W all taken");
    check(seen_req_aw.size() == 2 && seen_req_aw[0].id == 8'h35 && seen_req_aw[1].id == 8'h36,
          "both AWs pass in order");
    compare_w("cdc.mesh_reset_s_w_early", expected, seen_req_w);
    finish_test("cdc.mesh_reset_s_w_early", start_errors);
  endtask

  // Long mesh reset keeps the tile ports closed
  task automatic test_long_mesh_reset();
    int start_errors = errors;
    int open_cycles;
    $display("cdc.long_mesh_reset: tile port closed for 1000 cycles");
    clear_seen();
    open_cycles = 0;
    isolated_cycles = 0;
    watch_isolation = 1'b1;
    fork
      mesh_reset(1000);
      begin
        repeat (20) @(posedge tile_clk);
        while (!mesh_raw_rst_n) begin
          @(posedge tile_clk);
          if (s_axi_awready || s_axi_wready || s_axi_arready) open_cycles++;
        end
      end
    join
    check(open_cycles == 0, $sformatf("tile port open %0d cycles in mesh reset", open_cycles));

    // Access in the first mesh cycle out of reset
    tile_ar_q.push_back(request(8'h41, 40'h00_0000_9000, 0));
    settle();
    check(seen_req_ar.size() == 1 && seen_req_ar[0].id == 8'h41, "AR after the reset");
    watch_isolation = 1'b0;
    check(isolated_cycles == 0, $sformatf(
          "tile isolated for %0d cycles by a mesh reset alone", isolated_cycles));
    finish_test("cdc.long_mesh_reset", start_errors);
  endtask

  // Tile reset isolates the tile until the interface drains
  task automatic test_tile_reset();
    int start_errors = errors;
    int late;
    $display("cdc.tile_reset: isolation during a 1000-cycle tile reset");
    clear_seen();
    tgt_ready_in_isolation = 0;
    req_valid_in_isolation = 0;
    tile_ar_q.push_back(request(8'h51, 40'h00_0000_A000, 0));
    tile_ar_q.push_back(request(8'h52, 40'h00_0000_A100, 0));
    m_req_arready = 1'b0;
    settle();
    fork
      tile_reset(1000);
      begin
        late = 0;
        while (tile_rst_n) @(posedge clk);
        while (!tile_isolated && late < ISOLATE_LIMIT) begin
          @(posedge clk);
          late++;
        end
        check(tile_isolated, "isolated soon after the tile reset");
        while (!tile_rst_n) begin
          @(posedge clk);
          check(tile_isolated, "isolated throughout the tile reset");
          tgt_aw_q.push_back(request(14'h0999, 40'h0, 0));
          tgt_aw_q.delete();
        end
      end
    join
    m_req_arready = 1'b1;
    ni_drained = 1'b0;

    // Access in the first tile cycle out of reset
    wait_tile_up();
    tile_ar_q.push_back(request(8'h53, 40'h00_0000_B000, 0));
    settle();
    check(tile_isolated, "held isolated until the interface drains");
    check(seen_req_ar.size() == 0, "nothing passes before the drain");
    ni_drained = 1'b1;
    settle();
    check(!tile_isolated, "isolation ends after the drain");
    check(seen_req_ar.size() == 1 && seen_req_ar[0].id == 8'h53,
          "only the request made after the reset passes");
    check(tgt_ready_in_isolation == 0, "target side ready while isolated");
    check(req_valid_in_isolation == 0, "request side valid while isolated");
    finish_test("cdc.tile_reset", start_errors);
  endtask

  // Random target-side traffic with mesh resets at random times
  task automatic test_random_mesh_resets();
    int start_errors = errors;
    int epoch = 0;
    int epoch_of[int];
    int beats_of[int];
    bit is_write[int];
    int next_id = 1;
    int last_beat = 0;
    int beat_seq = 0;
    int b_seen[int];
    int r_seen[int];
    int b_index = 0;
    int r_index = 0;
    int w_index = 0;
    int zero_beats = 0;
    $display("cdc.random_mesh_resets: random manager traffic, three mesh resets");
    clear_seen();
    mem_auto_r = 1'b1;
    mem_random_ready = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 40; k++) begin
        int id = next_id++;
        int len = $urandom % 8;
        epoch_of[id] = epoch;
        beats_of[id] = len + 1;
        is_write[id] = ($urandom % 2) == 0;
        if (is_write[id]) begin
          tgt_aw_q.push_back(request(id, 40'h1000 * id, len));
          for (int n = 0; n <= len; n++) begin
            beat_seq++;
            tgt_w_q.push_back(beat(beat_seq, 16'hFFFF, n == len));
          end
        end else begin
          tgt_ar_q.push_back(request(id, 40'h1000 * id, len));
        end
        repeat ($urandom % 4) @(posedge clk);

        // Check what came back so far
        while (b_index < seen_tgt_b.size()) begin
          int bid = int'(seen_tgt_b[b_index++]);
          if (!epoch_of.exists(bid) || epoch_of[bid] != epoch || !is_write[bid]) begin
            $display("ERROR %0t: B for id %0d from before a mesh reset", $time, bid);
            errors++;
          end
          b_seen[bid] = 1;
        end
        while (r_index < seen_tgt_r.size()) begin
          int rid = int'(seen_tgt_r[r_index++].id);
          if (!epoch_of.exists(rid) || epoch_of[rid] != epoch || is_write[rid]) begin
            $display("ERROR %0t: R for id %0d from before a mesh reset", $time, rid);
            errors++;
          end
          r_seen[rid] = r_seen.exists(rid) ? r_seen[rid] + 1 : 1;
        end
        while (w_index < seen_mem_w.size()) begin
          wbeat_t w = seen_mem_w[w_index++];
          if (w.strb == '0) begin
            zero_beats++;
          end else begin
            if (int'(w.data[31:0]) <= last_beat || w.data != {4{w.data[31:0]}}) begin
              $display("ERROR %0t: W beat %0d out of order after %0d", $time, w.data[31:0],
                       last_beat);
              errors++;
            end
            last_beat = int'(w.data[31:0]);
          end
        end
      end
      if (round < 3) begin
        mesh_reset(5 + ($urandom % 40));
        epoch++;
        seen_tgt_b.delete();
        seen_tgt_r.delete();
        b_index = 0;
        r_index = 0;
      end
    end

    // Every request of the last epoch is answered in full
    repeat (400) @(posedge clk);
    while (b_index < seen_tgt_b.size()) b_seen[int'(seen_tgt_b[b_index++])] = 1;
    while (r_index < seen_tgt_r.size()) begin
      int rid = int'(seen_tgt_r[r_index++].id);
      r_seen[rid] = r_seen.exists(rid) ? r_seen[rid] + 1 : 1;
    end
    foreach (epoch_of[id]) begin
      if (epoch_of[id] == epoch && is_write[id] && !b_seen.exists(id)) begin
        $display("ERROR: write %0d after the last reset never answered", id);
        errors++;
      end
      if (epoch_of[id] == epoch && !is_write[id] && (!r_seen.exists(
              id
          ) || r_seen[id] != beats_of[id])) begin
        $display("ERROR: read %0d after the last reset not answered in full", id);
        errors++;
      end
    end
    $display("cdc.random_mesh_resets: %0d requests, %0d W beats, %0d zero-strobe beats",
             next_id - 1, seen_mem_w.size(), zero_beats);
    mem_auto_r = 1'b0;
    mem_random_ready = 1'b0;
    @(negedge tile_clk);
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_arready = 1'b1;
    finish_test("cdc.random_mesh_resets", start_errors);
  endtask

  // Wait for a queue to empty, with a bound in mesh cycles
  task automatic wait_idle(input int limit);
    int count = 0;
    while (count < limit && (tile_aw_q.size() + tile_w_q.size() + tile_ar_q.size() +
                             tgt_aw_q.size() + tgt_w_q.size() + tgt_ar_q.size() +
                             req_b_q.size() + req_r_q.size() + mem_b_q.size() +
                             mem_r_q.size()) != 0) begin
      @(posedge clk);
      count++;
    end
  endtask

  // Compare what left one channel with what entered it, in order
  task automatic compare_addr(input string name, ref addr_t sent[$], ref addr_t seen[$],
                              input bit short_id);
    int mismatches = 0;
    if (seen.size() != sent.size()) begin
      $display("ERROR %0t: %s carried %0d transfers, expected %0d", $time, name, seen.size(),
               sent.size());
      errors++;
    end
    for (int k = 0; k < sent.size() && k < seen.size(); k++) begin
      addr_t want = sent[k];
      if (short_id) want.id = {{(`MAR_M_ID_W - `MAR_AXI_ID_W) {1'b0}}, want.id[`MAR_AXI_ID_W-1:0]};
      if (seen[k] != want && mismatches++ < 3) begin
        $display("ERROR %0t: %s transfer %0d is addr %h id %h, expected addr %h id %h", $time,
                 name, k, seen[k].addr, seen[k].id, want.addr, want.id);
        errors++;
      end
    end
  endtask

  task automatic compare_w(input string name, ref wbeat_t sent[$], ref wbeat_t seen[$]);
    int mismatches = 0;
    if (seen.size() != sent.size()) begin
      $display("ERROR %0t: %s carried %0d beats, expected %0d", $time, name, seen.size(),
               sent.size());
      errors++;
    end
    for (int k = 0; k < sent.size() && k < seen.size(); k++) begin
      if (seen[k] != sent[k] && mismatches++ < 3) begin
        $display("ERROR %0t: %s beat %0d is %h, expected %h", $time, name, k, seen[k].data[31:0],
                 sent[k].data[31:0]);
        errors++;
      end
    end
  endtask

  task automatic compare_r(input string name, ref rbeat_t sent[$], ref rbeat_t seen[$]);
    int mismatches = 0;
    if (seen.size() != sent.size()) begin
      $display("ERROR %0t: %s carried %0d beats, expected %0d", $time, name, seen.size(),
               sent.size());
      errors++;
    end
    for (int k = 0; k < sent.size() && k < seen.size(); k++) begin
      if (seen[k] != sent[k] && mismatches++ < 3) begin
        $display("ERROR %0t: %s beat %0d is id %h data %h, expected id %h data %h", $time, name, k,
                 seen[k].id, seen[k].data[31:0], sent[k].id, sent[k].data[31:0]);
        errors++;
      end
    end
  endtask

  // Traffic on all ten channels under READY backpressure on every output
  task automatic test_backpressure(input string name, input int percent, input bit long_stalls);
    int start_errors = errors;
    addr_t sent_tile_aw[$];
    wbeat_t sent_tile_w[$];
    addr_t sent_tile_ar[$];
    logic [`MAR_M_ID_W-1:0] sent_req_b[$];
    rbeat_t sent_req_r[$];
    addr_t sent_tgt_aw[$];
    wbeat_t sent_tgt_w[$];
    addr_t sent_tgt_ar[$];
    logic [`MAR_M_ID_W-1:0] want_tgt_b[$];
    rbeat_t want_tgt_r[$];
    logic [`MAR_M_ID_W-1:0] seen_b_wide[$];
    rbeat_t seen_tile_r_wide[$];
    int first_r;
    $display("%s: traffic on every channel, READY low %0d%% of cycles%s", name, percent,
             long_stalls ? " with long stalls" : "");
    clear_seen();
    first_r = mem_r_seq;
    mem_auto_r = 1'b1;
    for (int k = 0; k < 120; k++) begin
      int len = $urandom % 4;
      addr_t a;
      a = request(k, 40'h10_0000_0000 + 40'h40 * k, len);
      sent_tile_aw.push_back(a);
      tile_aw_q.push_back(a);
      for (int n = 0; n <= len; n++) begin
        wbeat_t w = beat(32'h1000_0000 + 32'h100 * k + n, $urandom, n == len);
        sent_tile_w.push_back(w);
        tile_w_q.push_back(w);
      end
      a = request(k + 7, 40'h20_0000_0000 + 40'h40 * k, $urandom % 8);
      sent_tile_ar.push_back(a);
      tile_ar_q.push_back(a);
      sent_req_b.push_back(k[7:0]);
      req_b_q.push_back(k[7:0]);
      for (int n = 0; n <= len; n++) begin
        rbeat_t r = '{
            id: (k + 3) & 8'hFF,
            data: {4{32'h2000_0000 + 32'h100 * k + n}},
            resp: 2'(n),
            last: n == len
        };
        sent_req_r.push_back(r);
        req_r_q.push_back(r);
      end
      a = request(14'h1000 + k, 40'h30_0000_0000 + 40'h40 * k, len);
      sent_tgt_aw.push_back(a);
      tgt_aw_q.push_back(a);
      want_tgt_b.push_back(a.id);
      for (int n = 0; n <= len; n++) begin
        wbeat_t w = beat(32'h3000_0000 + 32'h100 * k + n, $urandom, n == len);
        sent_tgt_w.push_back(w);
        tgt_w_q.push_back(w);
      end
      a = request(14'h2000 + k, 40'h40_0000_0000 + 40'h40 * k, $urandom % 8);
      sent_tgt_ar.push_back(a);
      tgt_ar_q.push_back(a);
    end
    @(negedge clk);
    bp_percent = percent;
    bp_long = long_stalls;
    wait_idle(60000);
    bp_percent = 0;
    bp_long = 1'b0;
    foreach (stall_left[k]) stall_left[k] = 0;
    @(negedge tile_clk);
    s_axi_bready  = 1'b1;
    s_axi_rready  = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_arready = 1'b1;
    @(negedge clk);
    m_req_awready = 1'b1;
    m_req_wready  = 1'b1;
    m_req_arready = 1'b1;
    s_tgt_bready  = 1'b1;
    s_tgt_rready  = 1'b1;
    settle();
    settle();
    check(
        tile_aw_q.size() + tile_w_q.size() + tile_ar_q.size() + tgt_aw_q.size() +
          tgt_w_q.size() + tgt_ar_q.size() + req_b_q.size() + req_r_q.size() == 0,
        "every offered transfer was taken");
    mem_auto_r = 1'b0;

    // Expected memory responses follow the requests in order
    foreach (sent_tgt_ar[k]) begin
      for (int n = 0; n <= int'(sent_tgt_ar[k].len); n++) begin
        first_r++;
        want_tgt_r.push_back('{id: sent_tgt_ar[k].id, data: {4{32'h4000_0000 + 32'(first_r)}},
                             resp: `MAR_RESP_OKAY, last: n == int'(sent_tgt_ar[k].len)});
      end
    end
    foreach (seen_tile_b[k]) seen_b_wide.push_back(seen_tile_b[k]);
    foreach (sent_req_r[k]) sent_req_r[k].id = sent_req_r[k].id & 14'hFF;
    compare_addr({name, " s_axi AW"}, sent_tile_aw, seen_req_aw, 1'b1);
    compare_w({name, " s_axi W"}, sent_tile_w, seen_req_w);
    compare_addr({name, " s_axi AR"}, sent_tile_ar, seen_req_ar, 1'b1);
    if (seen_b_wide.size() != sent_req_b.size() || seen_b_wide != sent_req_b) begin
      $display("ERROR %0t: %s s_axi B carried %0d responses out of %0d, or changed them", $time,
               name, seen_b_wide.size(), sent_req_b.size());
      errors++;
    end
    compare_r({name, " s_axi R"}, sent_req_r, seen_tile_r);
    compare_addr({name, " m_axi AW"}, sent_tgt_aw, seen_mem_aw, 1'b0);
    compare_w({name, " m_axi W"}, sent_tgt_w, seen_mem_w);
    compare_addr({name, " m_axi AR"}, sent_tgt_ar, seen_mem_ar, 1'b0);
    if (seen_tgt_b.size() != want_tgt_b.size() || seen_tgt_b != want_tgt_b) begin
      $display("ERROR %0t: %s m_axi B carried %0d responses out of %0d, or changed them", $time,
               name, seen_tgt_b.size(), want_tgt_b.size());
      errors++;
    end
    compare_r({name, " m_axi R"}, want_tgt_r, seen_tgt_r);
    finish_test(name, start_errors);
  endtask

  // Responses held on s_axi by READY low through a mesh reset alone
  task automatic test_valid_held();
    int start_errors = errors;
    rbeat_t rb;
    $display("cdc.mesh_reset_valid_held: RVALID and BVALID held by READY low through a mesh reset");
    clear_seen();
    @(negedge tile_clk);
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    rb = '{id: 14'h61, data: {4{32'h6100_0000}}, resp: `MAR_RESP_SLVERR, last: 1'b1};
    req_r_q.push_back(rb);
    req_r_q.push_back('{id: 14'h62, data: {4{32'h6200_0000}}, resp: `MAR_RESP_OKAY, last: 1'b1
                      });
    req_b_q.push_back(8'h63);
    req_b_q.push_back(8'h64);
    settle();
    check(s_axi_rvalid && s_axi_rid == 8'h61 && s_axi_rdata == rb.data, "R beat presented");
    check(s_axi_bvalid && s_axi_bid == 8'h63, "B presented");
    mesh_reset(30);
    wait_mesh_up();
    settle();
    check(
        s_axi_rvalid && s_axi_rid == 8'h61 && s_axi_rdata == rb.data &&
          s_axi_rresp == `MAR_RESP_SLVERR && s_axi_rlast,
        "R beat still presented unchanged");
    check(s_axi_bvalid && s_axi_bid == 8'h63, "B still presented unchanged");
    @(negedge tile_clk);
    s_axi_rready = 1'b1;
    s_axi_bready = 1'b1;
    settle();
    check(seen_tile_r.size() == 1 && seen_tile_r[0].data == rb.data, $sformatf(
          "held R taken once, %0d beats seen", seen_tile_r.size()));
    check(seen_tile_b.size() == 1 && seen_tile_b[0] == 8'h63, $sformatf(
          "held B taken once, %0d seen", seen_tile_b.size()));

    // Responses after the reset pass normally
    req_b_q.push_back(8'h65);
    req_r_q.push_back('{id: 14'h66, data: {4{32'h6600_0000}}, resp: `MAR_RESP_OKAY, last: 1'b1
                      });
    settle();
    check(seen_tile_b.size() == 2 && seen_tile_b[1] == 8'h65, "new B after the reset");
    check(seen_tile_r.size() == 2 && seen_tile_r[1].data == {4{32'h6600_0000}},
          "new R after the reset");
    finish_test("cdc.mesh_reset_valid_held", start_errors);
  endtask

  // One reset pulse of either domain, counted in its own clock
  task automatic pulse_reset(input bit mesh, input int cycles);
    if (mesh) mesh_reset(cycles);
    else tile_reset(cycles);
  endtask

  // Check that the tagged transfers of one channel left in order, once each, and only if sent
  task automatic check_subsequence(input string name, input int channel, input longint sent[$],
                                   input longint seen[$]);
    int position = 0;
    bit lost = 1'b0;
    foreach (seen[k]) begin
      while (position < sent.size() && sent[position] != seen[k]) position++;
      if (position == sent.size() && !lost) begin
        $display("ERROR %0t: %s channel %0d delivered %h, never sent or out of order", $time, name,
                 channel, seen[k]);
        errors++;
        lost = 1'b1;
      end
      position++;
    end
  endtask

  // Short resets in mid-traffic, with an access in the first cycle after each
  task automatic test_short_reset(input bit mesh, input int cycles);
    int start_errors = errors;
    string name = $sformatf("cdc.short_%s_reset_%0d", mesh ? "mesh" : "tile", cycles);
    longint sent[CHANNELS][$];
    longint seen[CHANNELS][$];
    int base = mesh ? 32'h5000_0000 : 32'h5800_0000;
    longint reset_at;
    longint tile_key;
    bit in_window;
    $display("%s: %0d-cycle %s reset in mid-traffic, then an access in the first cycle after",
             name, cycles, mesh ? "mesh" : "tile");
    clear_seen();
    mem_auto_r = 1'b1;
    @(negedge clk);
    bp_percent = 30;

    // Traffic on every channel, single beats with unique tags
    for (int k = 0; k < 80; k++) begin
      tile_aw_q.push_back(request(k, base + 16 * k, 0));
      tile_w_q.push_back(beat(base + 16 * k + 1, 16'hFFFF, 1'b1));
      tile_ar_q.push_back(request(k, base + 16 * k + 2, 0));
      req_b_q.push_back(k[7:0]);
      req_r_q.push_back('{id: k, data: {4{base + 16 * k + 4}}, resp: `MAR_RESP_OKAY, last: 1'b1
                        });
      tgt_aw_q.push_back(request(14'h1000 + k, base + 16 * k + 5, 0));
      tgt_w_q.push_back(beat(base + 16 * k + 6, 16'hFFFF, 1'b1));
      tgt_ar_q.push_back(request(14'h2000 + k, base + 16 * k + 7, 0));
    end
    repeat (40) @(posedge clk);
    tgt_flush_isolated = !mesh;
    isolated_cycles = 0;
    watch_isolation = mesh;
    if (mesh) @(negedge clk);
    else @(negedge tile_clk);
    reset_at = $time + (mesh ? MESH_PERIOD : TILE_PERIOD);
    pulse_reset(mesh, cycles);

    // Offer a read on each side in its first cycle after the reset. The side that was not reset
    // offers once the reset input is released, or for the target once the tile can take one.
    if (mesh) begin
      // Queue the read behind a request that is already presented, which must stay unchanged
      tile_ar_q.insert(s_axi_arvalid ? 1 : 0, request(8'hE1, base + 32'h0F00_0000, 0));
      wait (!rst_n);
      wait (rst_n);
      @(negedge clk);
      tgt_ar_q.push_front(request(14'h3E1, base + 32'h0F00_0010, 0));
    end else begin
      wait_tile_up();
      tile_ar_q.push_front(request(8'hE1, base + 32'h0F00_0000, 0));
      repeat (10) @(posedge clk);
      wait_mesh_flag(400, 1'b0);
      tgt_flush_isolated = 1'b0;
      @(negedge clk);
      tgt_ar_q.push_front(request(14'h3E1, base + 32'h0F00_0010, 0));
    end
    repeat (40) @(posedge clk);
    @(negedge clk);
    bp_percent = 0;
    foreach (stall_left[k]) stall_left[k] = 0;
    @(negedge tile_clk);
    s_axi_bready  = 1'b1;
    s_axi_rready  = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_arready = 1'b1;
    @(negedge clk);
    m_req_awready = 1'b1;
    m_req_wready  = 1'b1;
    m_req_arready = 1'b1;
    s_tgt_bready  = 1'b1;
    s_tgt_rready  = 1'b1;
    wait_idle(20000);
    settle();
    settle();
    mem_auto_r = 1'b0;

    // The accesses made after the reset pass exactly once, except that the tile read after a
    // mesh reset may fall in the window of that reset
    tile_key = tag_key(CH_SAR, base + 32'h0F00_0000);
    in_window = mesh && accepted_at.exists(tile_key) &&
        accepted_at[tile_key] <= reset_at + WINDOW_CYCLES * (MESH_PERIOD + TILE_PERIOD);
    if (in_window) begin
      check(count_addr(seen_req_ar, base + 32'h0F00_0000) <= 1,
            "tile read in the reset window reaches the mesh at most once");
    end else begin
      check(count_addr(seen_req_ar, base + 32'h0F00_0000) == 1,
            "tile read after the reset reaches the mesh once");
    end
    check(count_addr(seen_mem_ar, base + 32'h0F00_0010) == 1,
          "target read after the reset reaches the memory once");
    check(!tile_isolated, "tile not isolated after the reset");
    watch_isolation = 1'b0;
    check(isolated_cycles == 0, $sformatf(
          "tile isolated for %0d cycles by a mesh reset alone", isolated_cycles));

    // Nothing reordered, duplicated or invented on any channel
    foreach (seen_req_aw[k]) seen[CH_SAW].push_back(seen_req_aw[k].addr);
    foreach (seen_req_w[k]) seen[CH_SW].push_back(seen_req_w[k].data[31:0]);
    foreach (seen_req_ar[k]) begin
      if (seen_req_ar[k].addr != base + 32'h0F00_0000) seen[CH_SAR].push_back(seen_req_ar[k].addr);
    end
    foreach (seen_tile_b[k]) seen[CH_SB].push_back(seen_tile_b[k]);
    foreach (seen_tile_r[k]) seen[CH_SR].push_back(seen_tile_r[k].data[31:0]);
    foreach (seen_mem_aw[k]) seen[CH_MAW].push_back(seen_mem_aw[k].addr);
    foreach (seen_mem_w[k])
      if (seen_mem_w[k].strb != '0) seen[CH_MW].push_back(seen_mem_w[k].data[31:0]);
    foreach (seen_mem_ar[k]) begin
      if (seen_mem_ar[k].addr != base + 32'h0F00_0010) seen[CH_MAR].push_back(seen_mem_ar[k].addr);
    end
    for (int k = 0; k < 80; k++) begin
      sent[CH_SAW].push_back(base + 16 * k);
      sent[CH_SW].push_back(base + 16 * k + 1);
      sent[CH_SAR].push_back(base + 16 * k + 2);
      sent[CH_SB].push_back(k & 8'hFF);
      sent[CH_SR].push_back(base + 16 * k + 4);
      sent[CH_MAW].push_back(base + 16 * k + 5);
      sent[CH_MW].push_back(base + 16 * k + 6);
      sent[CH_MAR].push_back(base + 16 * k + 7);
    end
    for (int c = 0; c < CH_MB; c++) begin
      check_subsequence(name, c, sent[c], seen[c]);
    end
    finish_test(name, start_errors);
  endtask

  function automatic int count_addr(ref addr_t seen[$], input longint addr);
    int count = 0;
    foreach (seen[k]) if (seen[k].addr == addr[`MAR_ADDR_W-1:0]) count++;
    return count;
  endfunction

  // Wait in the mesh clock until the isolation flag reads a value
  task automatic wait_mesh_flag(input int limit, input bit value);
    int count = 0;
    while (tile_isolated != value && count < limit) begin
      @(posedge clk);
      count++;
    end
    check(tile_isolated == value, $sformatf("isolation flag reaches %0d", value));
  endtask

  // Let the crossing settle for a short while
  task automatic settle_short();
    repeat (30) @(posedge clk);
    repeat (30) @(posedge tile_clk);
  endtask

  // Wait until both sides accept again, with a bound in mesh cycles
  task automatic wait_open(input string name);
    int count = 0;
    while (!(s_axi_arready && s_tgt_arready && !tile_isolated) && count < 3000) begin
      @(posedge clk);
      count++;
    end
    check(s_axi_arready && s_tgt_arready && !tile_isolated, {name, ": ports open again"});
  endtask

  // Offer one tagged transfer on one channel, unless its own domain is in reset
  function automatic bit offer(input int channel, input longint tag, input int id);
    bit tile_side = channel == CH_SAW || channel == CH_SW || channel == CH_SAR ||
        channel == CH_MB || channel == CH_MR;
    if (tile_side ? !tile_sync_rst_n : !rst_n) return 1'b0;
    case (channel)
      CH_SAW: begin
        tile_aw_q.push_back(request(1, tag, 0));
        tile_w_q.push_back(beat(tag + 1, 16'hFFFF, 1'b1));
      end
      CH_SW: tile_w_q.push_back(beat(tag, 16'hFFFF, 1'b1));
      CH_SAR: tile_ar_q.push_back(request(1, tag, 0));
      CH_SB: req_b_q.push_back(id[7:0]);
      CH_SR:
      req_r_q.push_back('{id: 1, data: {4{tag[31:0]}}, resp: `MAR_RESP_OKAY, last: 1'b1});
      CH_MAW: begin
        tgt_aw_q.push_back(request(14'h0101, tag, 0));
        tgt_w_q.push_back(beat(tag + 1, 16'hFFFF, 1'b1));
      end
      CH_MW: tgt_w_q.push_back(beat(tag, 16'hFFFF, 1'b1));
      CH_MAR: tgt_ar_q.push_back(request(14'h0102, tag, 0));
      CH_MB: mem_hold_b = 1'b0;
      default:
      mem_r_q.push_back('{id: 14'h0200, data: {4{tag[31:0]}}, resp: `MAR_RESP_OKAY, last: 1'b1
                        });
    endcase
    return 1'b1;
  endfunction

  // One transfer offered at one offset from the assertion of one reset
  task automatic window_case(input bit mesh, input int channel, input int offset, input int serial,
                             input string name);
    localparam RESET_LEN = 12;
    localparam LEAD = 6;
    longint tag = 32'h7000_0000 + 32 * serial;
    int id = (channel == CH_SB) ? (serial & 8'hFF) : (14'h3000 + (serial & 12'hFFF));
    longint key;
    longint origin;
    longint reset_at;
    longint released_at;
    longint accepted;
    longint limit;
    bit tile_side;
    bit pusher_reset;
    bit pushed;
    bit has_accepted;
    bit closed_late;
    bit isolated_late;
    int early;
    int late;
    int w_start;
    int reset_period = mesh ? MESH_PERIOD : TILE_PERIOD;
    tile_side = channel == CH_SAW || channel == CH_SW || channel == CH_SAR || channel == CH_MB ||
        channel == CH_MR;
    pusher_reset = tile_side != mesh;
    clear_seen();
    clear_records();
    mem_auto_r = channel != CH_MR;
    tgt_flush_isolated = !mesh;

    // Put the transfer that this one completes in place first
    case (channel)
      CH_SW:   tile_aw_q.push_back(request(1, tag + 8, 0));
      CH_MW:   tgt_aw_q.push_back(request(14'h0100, tag + 8, 0));
      CH_MB: begin
        mem_hold_b = 1'b1;
        tgt_aw_q.push_back(request(id, tag + 8, 0));
        tgt_w_q.push_back(beat(tag + 9, 16'hFFFF, 1'b1));
      end
      CH_MR:   tgt_ar_q.push_back(request(14'h0200, tag + 8, 0));
      default: ;
    endcase
    settle_short();
    w_start = seen_mem_w.size();

    // Assert the reset LEAD cycles from now and offer the transfer at the offset from it
    if (mesh) @(negedge clk);
    else @(negedge tile_clk);
    origin   = $time;
    reset_at = origin + LEAD * reset_period;
    fork
      begin
        repeat (LEAD) begin
          if (mesh) @(negedge clk);
          else @(negedge tile_clk);
        end
        if (mesh) mesh_raw_rst_n = 1'b0;
        else tile_rst_n = 1'b0;
        repeat (RESET_LEN) begin
          if (mesh) @(negedge clk);
          else @(negedge tile_clk);
        end
        if (mesh) mesh_raw_rst_n = 1'b1;
        else tile_rst_n = 1'b1;
        released_at = $time;
        reset_released = 1'b1;
      end
      begin
        longint target = reset_at + offset * (tile_side ? TILE_PERIOD : MESH_PERIOD);
        if (target > $time) #(target - $time);
        if (tile_side) @(negedge tile_clk);
        else @(negedge clk);
        pushed = offer(channel, tag, id);
      end
      begin
        // A tile reset isolates the tile within four mesh cycles, sampled half a cycle later
        // to stay clear of the edge
        #(reset_at - $time + ISOLATE_CYCLES * MESH_PERIOD + MESH_PERIOD / 2);
        isolated_late = !mesh && !tile_isolated;

        // The other side must be closed once the window has passed
        #(reset_at - $time + WINDOW_CYCLES * (MESH_PERIOD + TILE_PERIOD) + MESH_PERIOD);
        closed_late = mesh ? (s_axi_awready || s_axi_wready || s_axi_arready) : !tile_isolated;
      end
    join
    wait_open(name);
    settle();
    mem_hold_b = 1'b0;
    tgt_flush_isolated = 1'b0;
    wait_idle(2000);
    settle_short();

    // Judge the outcome against the rule for this channel and reset
    key = tag_key(channel, (channel == CH_SB || channel == CH_MB) ? id : tag);
    has_accepted = accepted_at.exists(key);
    accepted = has_accepted ? accepted_at[key] : 0;
    early = delivered_before.exists(key) ? delivered_before[key] : 0;
    late = delivered_after.exists(key) ? delivered_after[key] : 0;
    limit = reset_at + WINDOW_CYCLES * (MESH_PERIOD + TILE_PERIOD);
    check(!isolated_late, $sformatf(
          "%s offset %0d: tile not isolated four mesh cycles after the reset", name, offset));
    check(!closed_late, $sformatf(
          "%s offset %0d: other side still open after the window", name, offset));
    check(early + late <= 1, $sformatf(
          "%s offset %0d: delivered %0d times", name, offset, early + late));
    if (!pushed) begin
      check(early + late == 0, $sformatf("%s offset %0d: delivered but never offered", name, offset
            ));
    end else if (mesh && !pusher_reset) begin
      check(has_accepted, $sformatf("%s offset %0d: never accepted", name, offset));
      if (channel == CH_SW || channel == CH_MB || channel == CH_MR || accepted <= limit) begin
        check(late == 0, $sformatf("%s offset %0d: delivered after the mesh reset", name, offset));
      end else begin
        check(early == 0 && late == 1, $sformatf(
              "%s offset %0d: accepted after the window at %0t but not delivered after the reset",
              name,
              offset,
              accepted
              ));
      end
    end else if (!mesh && !pusher_reset) begin
      if (channel == CH_SB || channel == CH_SR) begin
        check(has_accepted, $sformatf("%s offset %0d: never accepted", name, offset));
      end else begin
        check(!has_accepted || accepted <= limit, $sformatf(
              "%s offset %0d: accepted at %0t, after the window", name, offset, accepted));
      end
      check(late == 0, $sformatf("%s offset %0d: delivered after the tile reset", name, offset));
    end else if (!mesh) begin
      check(late == 0, $sformatf("%s offset %0d: delivered after the tile reset", name, offset));
    end

    // A write caught by a mesh reset still reaches the memory as one whole burst
    if (channel == CH_MW && mesh) begin
      check(seen_mem_w.size() - w_start == 1 && seen_mem_w[seen_mem_w.size()-1].last, $sformatf(
            "%s offset %0d: %0d W beats for a one-beat burst",
            name,
            offset,
            seen_mem_w.size() - w_start
            ));
    end
    clear_seen();
  endtask

  // Sweep one channel and one reset across the window
  task automatic test_window(input bit mesh, input int channel);
    int start_errors = errors;
    string channel_names[CHANNELS] = '{
        "s_aw",
        "s_w",
        "s_ar",
        "s_b",
        "s_r",
        "m_aw",
        "m_w",
        "m_ar",
        "m_b",
        "m_r"
    };
    string name = $sformatf(
        "cdc.window_%s_reset.%s", mesh ? "mesh" : "tile", channel_names[channel]
    );
    $display("%s: one transfer offered at each offset from -3 to 8 cycles", name);
    for (int offset = -3; offset <= 8; offset++) begin
      window_serial++;
      window_case(mesh, channel, offset, window_serial, name);
    end
    finish_test(name, start_errors);
  endtask

  initial begin
    int start_errors;
    $display("Clock crossing test starting");

    // Power-on reset of both domains together, from random flop values
    start_errors = errors;
    repeat (POWER_ON_CYCLES) @(posedge tile_clk);
    @(negedge clk);
    mesh_raw_rst_n = 1'b1;
    tile_rst_n = 1'b1;
    wait (!tile_delayed_rst_n);
    wait (tile_delayed_rst_n);
    powered = 1'b1;
    settle();
    check(!tile_isolated, "tile not isolated after power-on reset");
    finish_test("cdc.power_on", start_errors);
    test_basic();
    if ($test$plusargs("POWER_ON_ONLY")) begin
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    test_w_owed();
    test_aw_held();
    test_valid_held();
    test_r_absorbed();
    test_s_w_dropped();
    test_s_w_early();
    test_long_mesh_reset();
    test_tile_reset();
    test_random_mesh_resets();
    test_backpressure("cdc.backpressure_random", 40, 1'b0);
    test_backpressure("cdc.backpressure_long", 10, 1'b1);
    test_short_reset(1'b1, 1);
    test_short_reset(1'b1, 2);
    test_short_reset(1'b0, 1);
    test_short_reset(1'b0, 2);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      test_window(1'b1, channel);
      test_window(1'b0, channel);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

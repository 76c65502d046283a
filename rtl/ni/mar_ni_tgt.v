// Target side of the interface

`include "mar_defs.vh"

module mar_ni_tgt #(
    parameter MESH_X = 6,
    parameter READ_PACKETS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire tile_isolated,
    output wire memory_clear,

    input wire s_flit_valid,
    input wire s_flit_lane,
    input wire s_flit_head,
    input wire s_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire s_credit_valid,
    output wire s_credit_lane,

    output wire m_flit_valid,
    output wire m_flit_lane,
    output wire m_flit_head,
    output wire m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input wire m_flit_ready,
    input wire [1:0] m_flit_credit,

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

  localparam [`MAR_NODE_W-1:0] MESH_COLUMNS = MESH_X;
  localparam LANE_W = 2 + `MAR_FLIT_W;
  localparam CMD_W = `MAR_M_ID_W + `MAR_ADDR_W + `MAR_LEN_W + `MAR_SIZE_W + `MAR_BURST_W + 1 +
      `MAR_CACHE_W + `MAR_PROT_W + `MAR_QOS_W + `MAR_REGION_W;

  // Ejection buffers
  wire [1:0] lane_valid;
  wire [1:0] lane_pop;
  wire [LANE_W-1:0] lane_out[0:1];
  wire [1:0] lane_head;
  wire [1:0] lane_tail;
  // Room is granted by the credits, so it is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] lane_room;
  /* verilator lint_on UNUSEDSIGNAL */

  mar_ni_tgt_eject u_eject (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_flit_valid),
      .s_lane(s_flit_lane),
      .s_data({s_flit_head, s_flit_tail, s_flit_data}),
      .s_room(lane_room),
      .m_valid(lane_valid),
      .m0_data(lane_out[0]),
      .m1_data(lane_out[1]),
      .m_ready(lane_pop)
  );

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      assign lane_head[lane] = lane_out[lane][LANE_W-1];
      assign lane_tail[lane] = lane_out[lane][LANE_W-2];
    end
  endgenerate

  // Return one credit per cycle
  reg [`MAR_CREDIT_W-1:0] credit_pending_reg[0:1];
  reg [`MAR_CREDIT_W-1:0] credit_total[0:1];
  reg credit_prefer_reg;
  wire credit_lane;
  wire credit_any;

  always @(*) begin
    credit_total[0] = credit_pending_reg[0] + {{(`MAR_CREDIT_W - 1) {1'b0}}, lane_pop[0]};
    credit_total[1] = credit_pending_reg[1] + {{(`MAR_CREDIT_W - 1) {1'b0}}, lane_pop[1]};
  end

  assign credit_any = (credit_total[0] != {`MAR_CREDIT_W{1'b0}}) ||
      (credit_total[1] != {`MAR_CREDIT_W{1'b0}});
  assign credit_lane = (credit_total[0] == {`MAR_CREDIT_W{1'b0}}) ||
      ((credit_total[1] != {`MAR_CREDIT_W{1'b0}}) && credit_prefer_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_pending_reg[0] <= {`MAR_CREDIT_W{1'b0}};
      credit_pending_reg[1] <= {`MAR_CREDIT_W{1'b0}};
      credit_prefer_reg <= 1'b0;
    end else begin
      credit_pending_reg[0] <= credit_total[0] - {{(`MAR_CREDIT_W - 1) {1'b0}}, credit_any && !credit_lane};
      credit_pending_reg[1] <= credit_total[1] - {{(`MAR_CREDIT_W - 1) {1'b0}}, credit_any && credit_lane};
      if (credit_any) begin
        credit_prefer_reg <= !credit_lane;
      end
    end
  end

  assign s_credit_valid = credit_any;
  assign s_credit_lane  = credit_lane;

  // Check response space per lane
  wire [1:0] data_pop;
  wire [1:0] lane_owed;
  wire [1:0] lane_write;
  wire [1:0] lane_generated;
  wire [1:0] lane_space;
  wire [1:0] read_alloc_ready;
  wire [1:0] write_alloc_ready;
  wire [1:0] head_lane;
  wire ar_ready;
  wire aw_ready;
  wire cmd_ready;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_space
      assign lane_write[lane] = lane_out[lane][`MAR_H_TYPE] == `MAR_PKT_WR_REQ;
      assign lane_generated[lane] = (lane_out[lane][`MAR_H_RESP] == `MAR_RESP_DECERR) ||
          tile_isolated;
      assign head_lane[lane] = lane_out[lane][`MAR_H_LANE];
      assign lane_space[lane] = lane_write[lane] ?
          (write_alloc_ready[head_lane[lane]] && (lane_generated[lane] || aw_ready) &&
           (lane_tail[lane] || lane_generated[lane] || cmd_ready)) :
          (read_alloc_ready[head_lane[lane]] && (lane_generated[lane] || ar_ready));
    end
  endgenerate

  // Choose a request head that can go
  wire [1:0] candidate;
  reg lane_prefer_reg;
  wire pick;
  wire accept;
  // Only part of the request head is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_FLIT_W-1:0] head;
  wire [`MAR_ADDR_W-1:0] head_addr;
  wire [`MAR_PKT_NUM_W-1:0] head_pkt_num;
  /* verilator lint_on UNUSEDSIGNAL */

  assign candidate = lane_valid & lane_head & ~lane_owed & lane_space;
  assign pick = candidate[1] && (!candidate[0] || lane_prefer_reg);
  assign head = lane_out[pick][`MAR_FLIT_W-1:0];
  assign head_addr = head[`MAR_H_ADDR];
  assign head_pkt_num = head[`MAR_H_PKT_NUM];

  // Decode the request
  wire is_write;
  wire has_data;
  wire decode_error;
  wire generated;
  wire [`MAR_RESP_W-1:0] generated_resp;
  wire [`MAR_COORD_W-1:0] source_x;
  wire [`MAR_COORD_W-1:0] source_y;
  wire [`MAR_NODE_W-1:0] source_index;
  wire [`MAR_M_ID_W-1:0] memory_id;
  wire [`MAR_SET_W-1:0] response_set;
  reg [`MAR_FLIT_W-1:0] response_head;

  assign is_write = lane_write[pick];
  assign has_data = is_write && !lane_tail[pick];
  assign decode_error = head[`MAR_H_RESP] == `MAR_RESP_DECERR;
  assign generated = lane_generated[pick];
  assign generated_resp = decode_error ? `MAR_RESP_DECERR : `MAR_RESP_SLVERR;
  assign source_x = head[`MAR_RT_SRC_X];
  assign source_y = head[`MAR_H_SRC_Y];
  assign source_index = MESH_COLUMNS * {{(`MAR_NODE_W - `MAR_COORD_W) {1'b0}}, source_y} +
      {{(`MAR_NODE_W - `MAR_COORD_W) {1'b0}}, source_x};
  assign memory_id = {source_index, head[`MAR_H_AXI_ID]};

  // Route the response from the own router
  mar_route_set u_route_set (
      .mode(head[`MAR_RT_MODE]),
      .cur_x(node_x),
      .cur_y(node_y),
      .src_x(node_x),
      .dst_x(source_x),
      .dst_y(source_y),
      .route_set(response_set)
  );

  // Build the response head, router fields above the header
  always @(*) begin
    response_head = {`MAR_FLIT_W{1'b0}};
    response_head[`MAR_RT_SET] = response_set;
    response_head[`MAR_RT_DST_X] = source_x;
    response_head[`MAR_RT_DST_Y] = source_y;
    response_head[`MAR_RT_SRC_X] = node_x;
    response_head[`MAR_RT_MODE] = head[`MAR_RT_MODE];
    response_head[`MAR_RT_STRICT] = is_write;
    response_head[`MAR_RT_PATH] = is_write ? head[`MAR_RT_PATH] : head_pkt_num[0];
    response_head[`MAR_RT_PRIO] = head[`MAR_RT_PRIO];
    response_head[`MAR_RT_HEADER] = 1'b1;
    response_head[`MAR_H_FLITS] = is_write ? {`MAR_FLITS_W{1'b0}} : head[`MAR_H_FLITS];
    response_head[`MAR_H_TAG] = head[`MAR_H_TAG];
    response_head[`MAR_H_RID] = head[`MAR_H_RID];
    response_head[`MAR_H_TYPE] = is_write ? `MAR_PKT_WR_RSP : `MAR_PKT_RD_RSP;
    response_head[`MAR_H_PKT_NUM] = head[`MAR_H_PKT_NUM];
    response_head[`MAR_H_SRC_Y] = node_y;
    response_head[`MAR_H_LANE] = head[`MAR_H_LANE];
    response_head[`MAR_H_AXI_ID] = head[`MAR_H_AXI_ID];
  end

  // Pop the head and claim its space
  assign accept = |candidate;

  assign lane_pop[0] = (accept && !pick) || data_pop[0];
  assign lane_pop[1] = (accept && pick) || data_pop[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_prefer_reg <= 1'b0;
    end else if (accept) begin
      lane_prefer_reg <= !pick;
    end
  end

  // Queue AR and AW
  wire [CMD_W-1:0] command;
  wire [CMD_W-1:0] ar_out;
  wire [CMD_W-1:0] aw_out;
  wire ar_valid;
  wire aw_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] ar_level;
  wire [1:0] aw_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign command = {
    memory_id,
    head[`MAR_H_ADDR],
    head[`MAR_H_LEN],
    head[`MAR_H_SIZE],
    head[`MAR_H_BURST],
    head[`MAR_H_LOCK],
    head[`MAR_H_CACHE],
    head[`MAR_H_PROT],
    head[`MAR_H_QOS],
    head[`MAR_H_REGION]
  };

  // Flush queued commands while the tile is isolated, because its memory
  // will never see them and their entries are answered with SLVERR.
  mar_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_ar_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(accept && !is_write && !generated),
      .s_ready(ar_ready),
      .s_data(command),
      .m_valid(ar_valid),
      .m_ready(m_axi_arready || tile_isolated),
      .m_data(ar_out),
      .level(ar_level)
  );

  mar_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(accept && is_write && !generated),
      .s_ready(aw_ready),
      .s_data(command),
      .m_valid(aw_valid),
      .m_ready(m_axi_awready || tile_isolated),
      .m_data(aw_out),
      .level(aw_level)
  );

  assign m_axi_arvalid = ar_valid && !tile_isolated;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
          m_axi_arcache, m_axi_arprot, m_axi_arqos, m_axi_arregion} = ar_out;
  assign m_axi_awvalid = aw_valid && !tile_isolated;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
          m_axi_awcache, m_axi_awprot, m_axi_awqos, m_axi_awregion} = aw_out;

  // Store write data
  wire wstore_busy;

  mar_ni_tgt_wstore u_wstore (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .cmd_valid(accept && has_data),
      .cmd_ready(cmd_ready),
      .cmd_lane(pick),
      .cmd_drop(generated),
      .cmd_flits(head[`MAR_H_FLITS]),
      .cmd_addr(head_addr[7:0]),
      .cmd_len(head[`MAR_H_LEN]),
      .cmd_size(head[`MAR_H_SIZE]),
      .cmd_burst(head[`MAR_H_BURST]),
      .lane_valid(lane_valid),
      .lane_tail(lane_tail),
      .lane0_data(lane_out[0][`MAR_FLIT_W-1:0]),
      .lane1_data(lane_out[1][`MAR_FLIT_W-1:0]),
      .lane_pop(data_pop),
      .lane_owed(lane_owed),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .busy(wstore_busy)
  );

  // Track reads
  wire [1:0] read_valid;
  wire [1:0] read_head;
  wire [1:0] read_tail;
  wire [`MAR_FLIT_W-1:0] read_data[0:1];
  wire [1:0] read_ready;
  wire read_busy;

  mar_ni_tgt_rtab #(
      .ENTRIES(READ_PACKETS)
  ) u_rtab (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .alloc_ready(read_alloc_ready),
      .alloc_valid(accept && !is_write),
      .alloc_memory(!generated),
      .alloc_resp(generated_resp),
      .alloc_id(memory_id),
      .alloc_head(response_head),
      .alloc_addr(head_addr[7:0]),
      .alloc_size(head[`MAR_H_SIZE]),
      .alloc_burst(head[`MAR_H_BURST]),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_flit_valid(read_valid),
      .m_flit_head(read_head),
      .m_flit_tail(read_tail),
      .m_flit0_data(read_data[0]),
      .m_flit1_data(read_data[1]),
      .m_flit_ready(read_ready),
      .memory_busy(read_busy)
  );

  // Track writes
  wire [1:0] write_valid;
  wire [`MAR_FLIT_W-1:0] write_data[0:1];
  wire [1:0] write_ready;
  wire write_busy;

  mar_ni_tgt_wtab u_wtab (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .alloc_ready(write_alloc_ready),
      .alloc_valid(accept && is_write),
      .alloc_memory(!generated),
      .alloc_resp(generated_resp),
      .alloc_id(memory_id),
      .alloc_head(response_head),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_flit_valid(write_valid),
      .m_flit0_data(write_data[0]),
      .m_flit1_data(write_data[1]),
      .m_flit_ready(write_ready),
      .memory_busy(write_busy)
  );

  // Merge responses per lane at packet boundaries
  reg [1:0] read_locked_reg;
  reg [1:0] response_prefer_reg;
  wire [1:0] choose_read;
  wire [1:0] lane_out_valid;
  wire [1:0] lane_eligible;
  reg out_prefer_reg;
  wire out_lane;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_merge
      assign choose_read[lane] = read_locked_reg[lane] ||
          (read_valid[lane] && (!write_valid[lane] || response_prefer_reg[lane]));
      assign lane_out_valid[lane] = choose_read[lane] ? read_valid[lane] : write_valid[lane];
      assign lane_eligible[lane] = lane_out_valid[lane] && m_flit_credit[lane];
      assign read_ready[lane] = m_flit_ready && (out_lane == lane) && choose_read[lane];
      assign write_ready[lane] = m_flit_ready && (out_lane == lane) && !choose_read[lane];

      always @(posedge clk) begin
        if (!rst_n) begin
          read_locked_reg[lane] <= 1'b0;
          response_prefer_reg[lane] <= 1'b0;
        end else begin
          if (read_valid[lane] && read_ready[lane]) begin
            read_locked_reg[lane] <= !read_tail[lane];
          end
          if (m_flit_ready && (out_lane == lane) && !read_locked_reg[lane] && read_valid[lane] &&
              write_valid[lane]) begin
            response_prefer_reg[lane] <= !choose_read[lane];
          end
        end
      end
    end
  endgenerate

  // Send from a lane that has a credit, so a stalled lane never holds the other
  assign out_lane = lane_eligible[1] && (!lane_eligible[0] || out_prefer_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_prefer_reg <= 1'b0;
    end else if (m_flit_ready && (&lane_eligible)) begin
      out_prefer_reg <= !out_lane;
    end
  end

  assign m_flit_valid = |lane_eligible;
  assign m_flit_lane  = out_lane;
  assign m_flit_head  = choose_read[out_lane] ? read_head[out_lane] : 1'b1;
  assign m_flit_tail  = choose_read[out_lane] ? read_tail[out_lane] : 1'b1;
  assign m_flit_data  = choose_read[out_lane] ? read_data[out_lane] : write_data[out_lane];

  // Flag the memory clear of old work
  // Requests answered with SLVERR keep arriving under load, so only work for the memory counts.
  // None is taken while the tile is isolated, so the flag holds until the isolation ends.
  reg memory_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      memory_clear_reg <= 1'b0;
    end else begin
      memory_clear_reg <= tile_isolated && !read_busy && !write_busy && !wstore_busy &&
          !ar_valid && !aw_valid;
    end
  end

  assign memory_clear = memory_clear_reg;

endmodule

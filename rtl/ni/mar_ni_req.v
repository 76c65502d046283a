// Request side of the network interface

`include "mar_defs.vh"

module mar_ni_req #(
    parameter MESH_X = 6,
    parameter MESH_Y = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire [`MAR_MODE_W-1:0] cfg_mode,
    input wire cfg_tile_win_en,
    input wire [`MAR_ADDR_W-1:0] cfg_tile_base,
    input wire [5:0] cfg_tile_shift,
    input wire cfg_ilv_en,
    input wire [`MAR_ADDR_W-1:0] cfg_ilv_base,
    input wire [5:0] cfg_ilv_shift,
    input wire [4*`MAR_NODE_W-1:0] cfg_ilv_tiles,
    input wire [1:0] cfg_ilv_count,
    input wire cfg_pending,
    output wire req_idle,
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
    output wire [`MAR_QOS_W-1:0] qos_ar_qos,
    input wire qos_ar_prio,
    output wire [`MAR_QOS_W-1:0] qos_aw_qos,
    input wire qos_aw_prio,
    output wire qos_rd_charge_valid,
    output wire [`MAR_FLITS_W-1:0] qos_rd_charge_flits,
    output wire qos_wr_charge_valid,
    output wire [`MAR_FLITS_W-1:0] qos_wr_charge_flits,
    input wire qos_rd_allow,
    input wire qos_wr_allow,
    output wire [`MAR_LANES-1:0] m_flit_valid,
    output wire [`MAR_LANES-1:0] m_flit_head,
    output wire [`MAR_LANES-1:0] m_flit_tail,
    output wire [`MAR_LANES*`MAR_FLIT_W-1:0] m_flit_data,
    input wire [`MAR_LANES-1:0] m_flit_ready,
    input wire [`MAR_LANES*`MAR_CREDIT_W-1:0] m_flit_credit,
    output wire err_valid,
    output wire err_write,
    output wire [`MAR_RESP_W-1:0] err_resp,
    output wire [`MAR_ADDR_W-1:0] err_addr,
    output wire [`MAR_AXI_ID_W-1:0] err_id,
    output wire [`MAR_NODE_W-1:0] err_node,
    output wire rd_issue_valid,
    output wire [`MAR_FLITS_W-1:0] rd_issue_slots,
    output wire [`MAR_RID_W-1:0] rd_issue_rid,
    output wire [`MAR_AXI_ID_W-1:0] rd_issue_id,
    output wire [`MAR_OST_W-1:0] rd_issue_entry,
    output wire [$clog2(`MAR_PKT_BYTES)-1:0] rd_issue_addr,
    output wire [`MAR_LEN_W-1:0] rd_issue_len,
    output wire [`MAR_SIZE_W-1:0] rd_issue_size,
    output wire rd_issue_fixed,
    output wire rd_issue_last,
    output wire [`MAR_FLITS_W-1:0] rd_want_slots,
    input wire [`MAR_FLITS_W-1:0] rob_slot_run,
    input wire rob_handle_ready,
    input wire [`MAR_ROB_SLOT_W-1:0] rob_next_handle,
    input wire rsp_land_valid,
    input wire rsp_land_write,
    input wire [`MAR_OST_W-1:0] rsp_land_entry,
    input wire [`MAR_RESP_W-1:0] rsp_land_resp,
    input wire rd_release_valid,
    input wire [`MAR_OST_W-1:0] rd_release_entry,
    output wire m_b_valid,
    output wire [`MAR_AXI_ID_W-1:0] m_b_id,
    output wire [`MAR_RESP_W-1:0] m_b_resp,
    input wire m_b_ready
);

  localparam SHIFT_W = 6;
  localparam NODES = MESH_X * MESH_Y;
  localparam LEVEL_W = 6;
  localparam BACKLOG_W = LEVEL_W + 1;
  localparam [BACKLOG_W-1:0] HEAVY_MARGIN = 4;
  localparam [BACKLOG_W-1:0] VC_DEPTH = `MAR_VC_DEPTH;

  // Injection, one packet in progress per lane
  reg [`MAR_LANES-1:0] out_valid_reg;
  reg [`MAR_LANES-1:0] out_head_reg;
  reg [`MAR_LANES-1:0] out_tail_reg;
  reg [`MAR_FLIT_W-1:0] out_data_reg[0:`MAR_LANES-1];
  reg [`MAR_FLITS_W-1:0] data_left_reg[0:`MAR_LANES-1];
  reg [`MAR_LANES-1:0] drain_reg;
  reg last_write_reg;
  reg write_turn_reg;
  reg [`MAR_LANES-1:0] lane_heavy_reg;
  reg [`MAR_PKT_NUM_W-1:0] pkt_num_reg[0:NODES-1];
  reg [NODES-1:0] rd_group_parity_reg;
  reg [NODES-1:0] wr_group_parity_reg;

  // Isolation a cycle late, for admission and retirement
  reg isolated_reg;

  wire rd_group_path;
  wire [`MAR_NODE_W-1:0] rd_group_node;
  wire rd_group_start;
  wire wr_group_path;
  wire [`MAR_NODE_W-1:0] wr_group_node;
  wire wr_group_start;
  wire rd_ready;
  wire [`MAR_FLIT_W-1:0] rd_head;
  wire rd_head_lane;
  wire [`MAR_COORD_W-1:0] rd_dst_x;
  wire [`MAR_COORD_W-1:0] rd_dst_y;
  wire [`MAR_NODE_W-1:0] rd_node;
  wire rd_busy;
  wire [`MAR_LANES-1:0] pkt_valid;
  wire [`MAR_LANES-1:0] pkt_dropped;
  wire [`MAR_LANES-1:0] wr_ready;
  wire [`MAR_FLIT_W-1:0] wr_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire pkt_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_COORD_W-1:0] pkt_dst_x;
  wire [`MAR_COORD_W-1:0] pkt_dst_y;
  wire [`MAR_NODE_W-1:0] pkt_node;
  wire [`MAR_FLITS_W-1:0] pkt_flits;
  wire [`MAR_LANES-1:0] data_valid;
  wire [`MAR_LANES-1:0] data_ready;
  wire [`MAR_LANES*`MAR_FLIT_W-1:0] data_flit;
  wire [`MAR_LANES*LEVEL_W-1:0] data_level;
  wire wr_busy;
  wire [`MAR_LANES-1:0] out_free;
  wire [`MAR_LANES-1:0] boundary;
  wire [`MAR_LANES-1:0] wr_open;
  wire [`MAR_LANES-1:0] wr_able;
  wire [`MAR_LANES-1:0] wr_choice;
  wire wr_lane;
  wire rd_go;
  wire wr_go;
  wire wr_drop;
  wire rd_send;
  wire wr_send;
  wire [`MAR_LANES-1:0] data_send;
  wire [`MAR_LANES-1:0] drain_pop;
  wire [BACKLOG_W-1:0] backlog[0:`MAR_LANES-1];
  wire [`MAR_SET_W-1:0] rd_head_set;
  wire [`MAR_SET_W-1:0] wr_head_set;
  wire [`MAR_PKT_NUM_W-1:0] rd_pkt_num;
  wire [`MAR_PKT_NUM_W-1:0] wr_pkt_num;
  wire [`MAR_PKT_NUM_W-1:0] rd_next_pkt_num;
  wire [`MAR_PKT_NUM_W-1:0] wr_next_pkt_num;
  wire rd_err_valid;
  wire [`MAR_RESP_W-1:0] rd_err_resp;
  wire [`MAR_ADDR_W-1:0] rd_err_addr;
  wire [`MAR_AXI_ID_W-1:0] rd_err_id;
  wire [`MAR_NODE_W-1:0] rd_err_node;
  wire wr_err_valid;
  wire [`MAR_RESP_W-1:0] wr_err_resp;
  wire [`MAR_ADDR_W-1:0] wr_err_addr;
  wire [`MAR_AXI_ID_W-1:0] wr_err_id;
  wire [`MAR_NODE_W-1:0] wr_err_node;
  integer n;
  integer parity_node;

  // Register isolation once for both request paths
  // Admitting a request in the first isolated cycle is the same as admitting it a cycle
  // before isolation, and its pieces are then dropped. A write retires without its B only
  // while isolated, and the tile leaves isolation only once the tables are empty, so
  // retiring a cycle late changes nothing either. The register keeps the isolation input
  // off the admission and retirement paths.
  always @(posedge clk) begin
    if (!rst_n) begin
      isolated_reg <= 1'b0;
    end else begin
      isolated_reg <= tile_isolated;
    end
  end

  // Read and write request paths
  mar_ni_req_rd #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W)
  ) u_rd (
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
      .tile_isolated(tile_isolated),
      .tile_was_isolated(isolated_reg),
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
      .group_path(rd_group_path),
      .group_node(rd_group_node),
      .group_start(rd_group_start),
      .qos_ar_qos(qos_ar_qos),
      .qos_ar_prio(qos_ar_prio),
      .qos_rd_allow(qos_rd_allow),
      .lane_heavy(lane_heavy_reg),
      .rd_ready(rd_ready),
      .rd_send(rd_send),
      .rd_head(rd_head),
      .head_set(rd_head_set),
      .head_pkt_num(rd_pkt_num),
      .rd_head_lane(rd_head_lane),
      .rd_dst_x(rd_dst_x),
      .rd_dst_y(rd_dst_y),
      .rd_node(rd_node),
      .rd_charge_flits(qos_rd_charge_flits),
      .rd_want_slots(rd_want_slots),
      .rob_slot_run(rob_slot_run),
      .rob_handle_ready(rob_handle_ready),
      .rob_next_handle(rob_next_handle),
      .rd_issue_slots(rd_issue_slots),
      .rd_issue_rid(rd_issue_rid),
      .rd_issue_id(rd_issue_id),
      .rd_issue_entry(rd_issue_entry),
      .rd_issue_addr(rd_issue_addr),
      .rd_issue_len(rd_issue_len),
      .rd_issue_size(rd_issue_size),
      .rd_issue_fixed(rd_issue_fixed),
      .rd_issue_last(rd_issue_last),
      .land_valid(rsp_land_valid && !rsp_land_write),
      .land_entry(rsp_land_entry),
      .land_resp(rsp_land_resp),
      .release_valid(rd_release_valid),
      .release_entry(rd_release_entry),
      .err_valid(rd_err_valid),
      .err_resp(rd_err_resp),
      .err_addr(rd_err_addr),
      .err_id(rd_err_id),
      .err_node(rd_err_node),
      .busy(rd_busy)
  );

  mar_ni_req_wr #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W),
      .LEVEL_W(LEVEL_W)
  ) u_wr (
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
      .tile_isolated(tile_isolated),
      .tile_was_isolated(isolated_reg),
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
      .group_path(wr_group_path),
      .group_node(wr_group_node),
      .group_start(wr_group_start),
      .qos_aw_qos(qos_aw_qos),
      .qos_aw_prio(qos_aw_prio),
      .qos_wr_allow(qos_wr_allow),
      .lane_heavy(lane_heavy_reg),
      .pkt_select(wr_lane),
      .pkt_valid(pkt_valid),
      .pkt_dropped(pkt_dropped),
      .wr_ready(wr_ready),
      .wr_send(wr_send),
      .wr_drop(wr_drop),
      .wr_head(wr_head),
      .head_set(wr_head_set),
      .head_pkt_num(wr_pkt_num),
      .pkt_lane(pkt_lane),
      .pkt_dst_x(pkt_dst_x),
      .pkt_dst_y(pkt_dst_y),
      .pkt_node(pkt_node),
      .pkt_flits(pkt_flits),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data_flit(data_flit),
      .data_level(data_level),
      .land_valid(rsp_land_valid && rsp_land_write),
      .land_entry(rsp_land_entry),
      .land_resp(rsp_land_resp),
      .m_b_valid(m_b_valid),
      .m_b_id(m_b_id),
      .m_b_resp(m_b_resp),
      .m_b_ready(m_b_ready),
      .err_valid(wr_err_valid),
      .err_resp(wr_err_resp),
      .err_addr(wr_err_addr),
      .err_id(wr_err_id),
      .err_node(wr_err_node),
      .busy(wr_busy)
  );

  genvar lane;
  generate
    for (lane = 0; lane < `MAR_LANES; lane = lane + 1) begin : g_lane
      assign out_free[lane] = !out_valid_reg[lane] || m_flit_ready[lane];
      assign boundary[lane] = data_left_reg[lane] == {`MAR_FLITS_W{1'b0}};
      assign wr_open[lane] = boundary[lane] && pkt_valid[lane];

      // Follow a write head with its buffered data, or drain a dropped packet
      assign data_send[lane] = !boundary[lane] && !drain_reg[lane] && out_free[lane] && data_valid[lane];
      assign drain_pop[lane] = !boundary[lane] && drain_reg[lane] && data_valid[lane];
      assign data_ready[lane] = data_send[lane] || drain_pop[lane];

      // Count what waits on each lane, here and in the router's local input
      assign backlog[lane] = {1'b0, data_level[lane*LEVEL_W+:LEVEL_W]} + (VC_DEPTH -
          {{(BACKLOG_W - `MAR_CREDIT_W) {1'b0}}, m_flit_credit[lane*`MAR_CREDIT_W+:`MAR_CREDIT_W]});

      // Prefer a lane whose waiting flit, if any, has a credit
      assign wr_able[lane] = wr_open[lane] && (!out_valid_reg[lane] ||
          (m_flit_credit[lane*`MAR_CREDIT_W+:`MAR_CREDIT_W] != {`MAR_CREDIT_W{1'b0}}));
    end
  endgenerate

  // Pick the write lane for the next head, in turn when both have a packet
  assign wr_choice = (|wr_able) ? wr_able : wr_open;
  assign wr_lane = wr_choice[1] && (!wr_choice[0] || write_turn_reg);

  // Send one head per cycle, on any lane that is between packets.
  // A read and a write take turns when both can go.
  assign wr_drop = wr_open[wr_lane] && (pkt_dropped[wr_lane] || tile_isolated);
  assign rd_go = rd_ready && boundary[rd_head_lane] && out_free[rd_head_lane];
  assign wr_go = wr_open[wr_lane] && wr_ready[wr_lane] && out_free[wr_lane];
  assign rd_send = rd_go && (!wr_go || last_write_reg);
  assign wr_send = wr_go && !rd_send;

  // Number and route both heads apart, so the send decision only selects one.
  // The write head's record still follows the write lane choice, which sees the credits.
  assign rd_pkt_num = pkt_num_reg[rd_node];
  assign wr_pkt_num = pkt_num_reg[pkt_node];

  mar_route_set u_rd_route_set (
      .mode(cfg_mode),
      .cur_x(node_x),
      .cur_y(node_y),
      .src_x(node_x),
      .dst_x(rd_dst_x),
      .dst_y(rd_dst_y),
      .route_set(rd_head_set)
  );

  mar_route_set u_wr_route_set (
      .mode(cfg_mode),
      .cur_x(node_x),
      .cur_y(node_y),
      .src_x(node_x),
      .dst_x(pkt_dst_x),
      .dst_y(pkt_dst_y),
      .route_set(wr_head_set)
  );

  // Step each lane's packet
  integer step_lane;
  integer load_lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (step_lane = 0; step_lane < `MAR_LANES; step_lane = step_lane + 1) begin
        data_left_reg[step_lane] <= {`MAR_FLITS_W{1'b0}};
      end
      out_valid_reg  <= {`MAR_LANES{1'b0}};
      drain_reg      <= {`MAR_LANES{1'b0}};
      last_write_reg <= 1'b0;
      write_turn_reg <= 1'b0;
      lane_heavy_reg <= {`MAR_LANES{1'b0}};
    end else begin
      for (step_lane = 0; step_lane < `MAR_LANES; step_lane = step_lane + 1) begin
        if ((rd_send && (rd_head_lane == step_lane[0])) || (wr_send && (wr_lane == step_lane[0])) || data_send[step_lane]) begin
          out_valid_reg[step_lane] <= 1'b1;
        end else if (m_flit_ready[step_lane]) begin
          out_valid_reg[step_lane] <= 1'b0;
        end
        if (wr_send && (wr_lane == step_lane[0])) begin
          data_left_reg[step_lane] <= pkt_flits;
          drain_reg[step_lane] <= 1'b0;
        end else if (wr_drop && (wr_lane == step_lane[0])) begin
          data_left_reg[step_lane] <= pkt_flits;
          drain_reg[step_lane] <= 1'b1;
        end else if (data_ready[step_lane]) begin
          data_left_reg[step_lane] <= data_left_reg[step_lane] - 1'b1;
        end
      end
      if (wr_send) begin
        last_write_reg <= 1'b1;
      end else if (rd_send) begin
        last_write_reg <= 1'b0;
      end
      if ((wr_send || wr_drop) && (&wr_choice)) begin
        write_turn_reg <= !wr_lane;
      end
      lane_heavy_reg[0] <= backlog[0] >= backlog[1] + HEAVY_MARGIN;
      lane_heavy_reg[1] <= backlog[1] >= backlog[0] + HEAVY_MARGIN;
    end
  end

  always @(posedge clk) begin
    for (load_lane = 0; load_lane < `MAR_LANES; load_lane = load_lane + 1) begin
      if (rd_send && (rd_head_lane == load_lane[0])) begin
        out_head_reg[load_lane] <= 1'b1;
        out_tail_reg[load_lane] <= 1'b1;
        out_data_reg[load_lane] <= rd_head;
      end else if (wr_send && (wr_lane == load_lane[0])) begin
        out_head_reg[load_lane] <= 1'b1;
        out_tail_reg[load_lane] <= pkt_flits == {`MAR_FLITS_W{1'b0}};
        out_data_reg[load_lane] <= wr_head;
      end else if (data_send[load_lane]) begin
        out_head_reg[load_lane] <= 1'b0;
        out_tail_reg[load_lane] <= data_left_reg[load_lane] == {{(`MAR_FLITS_W - 1) {1'b0}}, 1'b1};
        out_data_reg[load_lane] <= data_flit[load_lane*`MAR_FLIT_W+:`MAR_FLIT_W];
      end
    end
  end

  assign m_flit_valid = out_valid_reg;
  assign m_flit_head = out_head_reg;
  assign m_flit_tail = out_tail_reg;
  assign m_flit_data = {out_data_reg[1], out_data_reg[0]};

  // Number packets per destination
  assign rd_next_pkt_num = rd_pkt_num + 1'b1;
  assign wr_next_pkt_num = wr_pkt_num + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < NODES; n = n + 1) begin
        pkt_num_reg[n] <= {`MAR_PKT_NUM_W{1'b0}};
      end
    end else begin
      for (n = 0; n < NODES; n = n + 1) begin
        if (rd_send && (rd_node == n[`MAR_NODE_W-1:0])) begin
          pkt_num_reg[n] <= rd_next_pkt_num;
        end else if (wr_send && (pkt_node == n[`MAR_NODE_W-1:0])) begin
          pkt_num_reg[n] <= wr_next_pkt_num;
        end
      end
    end
  end

  // Give a new group the parity of its direction's groups toward its destination
  assign rd_group_path = (cfg_mode == `MAR_MODE_DP) && rd_group_parity_reg[rd_group_node];
  assign wr_group_path = (cfg_mode == `MAR_MODE_DP) && wr_group_parity_reg[wr_group_node];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_group_parity_reg <= {NODES{1'b0}};
      wr_group_parity_reg <= {NODES{1'b0}};
    end else begin
      for (parity_node = 0; parity_node < NODES; parity_node = parity_node + 1) begin
        if (rd_group_start && (rd_group_node == parity_node[`MAR_NODE_W-1:0])) begin
          rd_group_parity_reg[parity_node] <= !rd_group_parity_reg[parity_node];
        end
        if (wr_group_start && (wr_group_node == parity_node[`MAR_NODE_W-1:0])) begin
          wr_group_parity_reg[parity_node] <= !wr_group_parity_reg[parity_node];
        end
      end
    end
  end

  // Charge the regulators
  assign qos_rd_charge_valid = rd_send;
  assign qos_wr_charge_valid = wr_send;
  assign qos_wr_charge_flits = pkt_flits;
  assign rd_issue_valid = rd_send;

  // Report failed transactions
  assign err_valid = rd_err_valid || wr_err_valid;
  assign err_write = wr_err_valid;
  assign err_resp = wr_err_valid ? wr_err_resp : rd_err_resp;
  assign err_addr = wr_err_valid ? wr_err_addr : rd_err_addr;
  assign err_id = wr_err_valid ? wr_err_id : rd_err_id;
  assign err_node = wr_err_valid ? wr_err_node : rd_err_node;

  assign req_idle = !rd_busy && !wr_busy && (&boundary) && !(|out_valid_reg);

endmodule

// Write request path

`include "mar_defs.vh"

module mar_ni_req_wr #(
    parameter MESH_X  = 6,
    parameter MESH_Y  = 6,
    parameter SHIFT_W = 6,
    parameter LEVEL_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire [`MAR_MODE_W-1:0] cfg_mode,
    input wire cfg_tile_win_en,
    input wire [`MAR_ADDR_W-1:0] cfg_tile_base,
    input wire [SHIFT_W-1:0] cfg_tile_shift,
    input wire cfg_ilv_en,
    input wire [`MAR_ADDR_W-1:0] cfg_ilv_base,
    input wire [SHIFT_W-1:0] cfg_ilv_shift,
    input wire [4*`MAR_NODE_W-1:0] cfg_ilv_tiles,
    input wire [1:0] cfg_ilv_count,
    input wire cfg_pending,
    input wire tile_isolated,
    input wire tile_was_isolated,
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
    input wire group_path,
    output wire [`MAR_NODE_W-1:0] group_node,
    output wire group_start,
    output wire [`MAR_QOS_W-1:0] qos_aw_qos,
    input wire qos_aw_prio,
    input wire qos_wr_allow,
    input wire [`MAR_LANES-1:0] lane_heavy,
    input wire pkt_select,
    output wire [`MAR_LANES-1:0] pkt_valid,
    output wire [`MAR_LANES-1:0] pkt_dropped,
    output wire [`MAR_LANES-1:0] wr_ready,
    input wire wr_send,
    input wire wr_drop,
    output reg [`MAR_FLIT_W-1:0] wr_head,
    input wire [`MAR_SET_W-1:0] head_set,
    input wire [`MAR_PKT_NUM_W-1:0] head_pkt_num,
    output wire pkt_lane,
    output wire [`MAR_COORD_W-1:0] pkt_dst_x,
    output wire [`MAR_COORD_W-1:0] pkt_dst_y,
    output wire [`MAR_NODE_W-1:0] pkt_node,
    output wire [`MAR_FLITS_W-1:0] pkt_flits,
    output wire [`MAR_LANES-1:0] data_valid,
    input wire [`MAR_LANES-1:0] data_ready,
    output wire [`MAR_LANES*`MAR_FLIT_W-1:0] data_flit,
    output wire [`MAR_LANES*LEVEL_W-1:0] data_level,
    input wire land_valid,
    input wire [`MAR_OST_W-1:0] land_entry,
    input wire [`MAR_RESP_W-1:0] land_resp,
    output wire m_b_valid,
    output wire [`MAR_AXI_ID_W-1:0] m_b_id,
    output wire [`MAR_RESP_W-1:0] m_b_resp,
    input wire m_b_ready,
    output wire err_valid,
    output wire [`MAR_RESP_W-1:0] err_resp,
    output wire [`MAR_ADDR_W-1:0] err_addr,
    output wire [`MAR_AXI_ID_W-1:0] err_id,
    output wire [`MAR_NODE_W-1:0] err_node,
    output wire busy
);

  localparam WINDOW_W = $clog2(`MAR_PKT_BYTES);

  // Write packet record fields, low to high
  localparam R_LAST = 0;
  localparam R_LANE = R_LAST + 1;
  localparam R_PATH = R_LANE + 1;
  localparam R_REGION = R_PATH + 1;
  localparam R_QOS = R_REGION + `MAR_REGION_W;
  localparam R_PROT = R_QOS + `MAR_QOS_W;
  localparam R_CACHE = R_PROT + `MAR_PROT_W;
  localparam R_LOCK = R_CACHE + `MAR_CACHE_W;
  localparam R_BURST = R_LOCK + 1;
  localparam R_SIZE = R_BURST + `MAR_BURST_W;
  localparam R_LEN = R_SIZE + `MAR_SIZE_W;
  localparam R_ADDR = R_LEN + `MAR_LEN_W;
  localparam R_AXI_ID = R_ADDR + `MAR_ADDR_W;
  localparam R_RID = R_AXI_ID + `MAR_AXI_ID_W;
  localparam R_ENTRY = R_RID + `MAR_RID_W;
  localparam R_DECERR = R_ENTRY + `MAR_OST_W;
  localparam R_NODE = R_DECERR + 1;
  localparam R_DST_Y = R_NODE + `MAR_NODE_W;
  localparam R_DST_X = R_DST_Y + `MAR_COORD_W;
  localparam REC_W = R_DST_X + `MAR_COORD_W;

  // Write transaction being split
  reg wr_active_reg;
  reg [`MAR_ADDR_W-1:0] wr_addr_reg;
  reg [`MAR_LEN_W:0] wr_left_reg;
  reg [`MAR_SIZE_W-1:0] wr_size_reg;
  reg [`MAR_BURST_W-1:0] wr_burst_reg;
  reg [WINDOW_W-1:0] wr_wrap_reg;
  reg wr_lock_reg;
  reg [`MAR_CACHE_W-1:0] wr_cache_reg;
  reg [`MAR_PROT_W-1:0] wr_prot_reg;
  reg [`MAR_QOS_W-1:0] wr_qos_reg;
  reg [`MAR_REGION_W-1:0] wr_region_reg;
  reg [`MAR_AXI_ID_W-1:0] wr_id_reg;
  reg [`MAR_RID_W-1:0] wr_rid_reg;
  reg [`MAR_OST_W-1:0] wr_entry_reg;
  reg [`MAR_COORD_W-1:0] wr_dst_x_reg;
  reg [`MAR_COORD_W-1:0] wr_dst_y_reg;
  reg [`MAR_NODE_W-1:0] wr_node_reg;
  reg wr_decerr_reg;
  reg wr_path_reg;
  reg wr_lane_reg;

  // Lane for the next new group, when neither lane is loaded more
  reg wr_lane_next_reg;
  wire wr_new_lane;

  wire aw_valid;
  wire [`MAR_AXI_ID_W-1:0] aw_id;
  wire [`MAR_ADDR_W-1:0] aw_addr;
  wire [`MAR_LEN_W-1:0] aw_len;
  wire [`MAR_SIZE_W-1:0] aw_size;
  wire [`MAR_BURST_W-1:0] aw_burst;
  wire [WINDOW_W-1:0] aw_wrap;
  wire aw_lock;
  wire [`MAR_CACHE_W-1:0] aw_cache;
  wire [`MAR_PROT_W-1:0] aw_prot;
  wire [`MAR_QOS_W-1:0] aw_qos;
  wire [`MAR_REGION_W-1:0] aw_region;
  wire [`MAR_COORD_W-1:0] aw_dst_x;
  wire [`MAR_COORD_W-1:0] aw_dst_y;
  wire [`MAR_NODE_W-1:0] aw_node;
  wire aw_decerr;
  wire aw_busy;
  // The write side cuts every piece from its own registers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_LEN_W-1:0] aw_piece_len;
  wire [`MAR_FLITS_W-1:0] aw_piece_flits;
  wire aw_piece_last;
  wire [`MAR_ADDR_W-1:0] aw_after_addr;
  wire [`MAR_LEN_W:0] aw_after_left;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_admit_allowed;
  wire [`MAR_OST_W-1:0] wr_admit_entry;
  wire [`MAR_RID_W-1:0] wr_admit_rid;
  wire wr_admit;
  // The checker compares the packed flit count with the split's count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_FLITS_W-1:0] wr_flits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_LEN_W:0] wr_beats;
  wire [`MAR_LEN_W-1:0] wr_len;
  wire [`MAR_ADDR_W-1:0] wr_next_addr;
  wire wr_last;
  wire piece_ready;
  wire [REC_W-1:0] piece_record;
  wire [`MAR_BURST_W-1:0] wr_piece_burst;
  wire pkt_ready;
  wire [REC_W-1:0] pkt_record;
  wire pack_busy;
  wire pkt_decerr;
  wire [`MAR_RID_W-1:0] pkt_rid;
  wire [`MAR_OST_W-1:0] pkt_entry;
  wire pkt_path;
  wire wr_new_group;
  wire wr_path;
  wire wr_lane;
  wire wr_table_busy;

  // Accept AW, decoded, one per cycle
  mar_ni_req_accept #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W)
  ) u_aw_accept (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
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
      .tile_was_isolated(tile_was_isolated),
      .s_axi_axid(s_axi_awid),
      .s_axi_axaddr(s_axi_awaddr),
      .s_axi_axlen(s_axi_awlen),
      .s_axi_axsize(s_axi_awsize),
      .s_axi_axburst(s_axi_awburst),
      .s_axi_axlock(s_axi_awlock),
      .s_axi_axcache(s_axi_awcache),
      .s_axi_axprot(s_axi_awprot),
      .s_axi_axqos(s_axi_awqos),
      .s_axi_axregion(s_axi_awregion),
      .s_axi_axvalid(s_axi_awvalid),
      .s_axi_axready(s_axi_awready),
      .m_valid(aw_valid),
      .m_ready(wr_admit),
      .m_id(aw_id),
      .m_addr(aw_addr),
      .m_len(aw_len),
      .m_size(aw_size),
      .m_burst(aw_burst),
      .m_wrap(aw_wrap),
      .m_lock(aw_lock),
      .m_cache(aw_cache),
      .m_prot(aw_prot),
      .m_qos(aw_qos),
      .m_region(aw_region),
      .m_dst_x(aw_dst_x),
      .m_dst_y(aw_dst_y),
      .m_node(aw_node),
      .m_decerr(aw_decerr),
      .m_piece_len(aw_piece_len),
      .m_piece_flits(aw_piece_flits),
      .m_piece_last(aw_piece_last),
      .m_after_addr(aw_after_addr),
      .m_after_left(aw_after_left),
      .busy(aw_busy)
  );

  // Report a new group, which takes the path given for its destination
  assign group_node  = aw_node;
  assign group_start = wr_admit && wr_new_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_lane_next_reg <= 1'b0;
    end else if (wr_admit && wr_new_group) begin
      wr_lane_next_reg <= !wr_lane_next_reg;
    end
  end

  // Open a group on the lane with the shorter queue
  assign wr_new_lane = lane_heavy[0] ? 1'b1 : (lane_heavy[1] ? 1'b0 : wr_lane_next_reg);

  // Admit a staged request once an entry and a group allow it
  assign wr_admit = aw_valid && wr_admit_allowed && (!wr_active_reg || (piece_ready && wr_last));

  mar_ni_req_table #(
      .WRITE(1)
  ) u_wr_table (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .tile_was_isolated(tile_was_isolated),
      .admit_valid(wr_admit),
      .admit_id(aw_id),
      .admit_addr(aw_addr),
      .admit_node(aw_node),
      .admit_decerr(aw_decerr),
      .admit_new_path(group_path),
      .admit_new_lane(wr_new_lane),
      .admit_allowed(wr_admit_allowed),
      .admit_new_group(wr_new_group),
      .admit_entry(wr_admit_entry),
      .admit_rid(wr_admit_rid),
      .admit_path(wr_path),
      .admit_lane(wr_lane),
      .issue_valid(wr_send || wr_drop),
      .issue_sent(wr_send),
      .issue_last(pkt_record[R_LAST]),
      .issue_entry(pkt_entry),
      .land_valid(land_valid),
      .land_entry(land_entry),
      .land_resp(land_resp),
      .release_valid(1'b0),
      .release_entry({`MAR_OST_W{1'b0}}),
      .m_b_valid(m_b_valid),
      .m_b_ready(m_b_ready),
      .m_b_id(m_b_id),
      .m_b_resp(m_b_resp),
      .err_valid(err_valid),
      .err_resp(err_resp),
      .err_addr(err_addr),
      .err_id(err_id),
      .err_node(err_node),
      .busy(wr_table_busy)
  );

  // Load the transaction being split
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_active_reg <= 1'b0;
    end else if (wr_admit) begin
      wr_active_reg <= 1'b1;
    end else if (piece_ready && wr_last) begin
      wr_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wr_admit) begin
      wr_addr_reg <= aw_addr;
      wr_left_reg <= {1'b0, aw_len} + 1'b1;
      wr_size_reg <= aw_size;
      wr_burst_reg <= aw_burst;
      wr_wrap_reg <= aw_wrap;
      wr_lock_reg <= aw_lock;
      wr_cache_reg <= aw_cache;
      wr_prot_reg <= aw_prot;
      wr_qos_reg <= aw_qos;
      wr_region_reg <= aw_region;
      wr_id_reg <= aw_id;
      wr_rid_reg <= wr_admit_rid;
      wr_entry_reg <= wr_admit_entry;
      wr_dst_x_reg <= aw_dst_x;
      wr_dst_y_reg <= aw_dst_y;
      wr_node_reg <= aw_node;
      wr_decerr_reg <= aw_decerr;
      wr_path_reg <= wr_path;
      wr_lane_reg <= wr_lane;
    end else if (piece_ready && wr_active_reg) begin
      wr_addr_reg <= wr_next_addr;
      wr_left_reg <= wr_left_reg - wr_beats;
    end
  end

  // Cut the next piece of the transaction
  mar_ni_req_split #(
      .WINDOW_W(WINDOW_W)
  ) u_wr_split (
      .addr(wr_addr_reg),
      .left(wr_left_reg),
      .size(wr_size_reg),
      .burst(wr_burst_reg),
      .wrap_mask(wr_wrap_reg),
      .beats(wr_beats),
      .len(wr_len),
      .flits(wr_flits),
      .next_addr(wr_next_addr),
      .last(wr_last)
  );

  // Send a WRAP burst as INCR pieces
  assign wr_piece_burst = (wr_burst_reg == `MAR_BURST_WRAP) ? `MAR_BURST_INCR : wr_burst_reg;

  // Pack write data behind each piece
  assign piece_record = {
    wr_dst_x_reg,
    wr_dst_y_reg,
    wr_node_reg,
    wr_decerr_reg,
    wr_entry_reg,
    wr_rid_reg,
    wr_id_reg,
    wr_addr_reg,
    wr_len,
    wr_size_reg,
    wr_piece_burst,
    wr_lock_reg,
    wr_cache_reg,
    wr_prot_reg,
    wr_qos_reg,
    wr_region_reg,
    wr_path_reg,
    wr_lane_reg,
    wr_last
  };

  mar_ni_req_pack #(
      .REC_W(REC_W),
      .LEVEL_W(LEVEL_W),
      .WINDOW_W(WINDOW_W)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .piece_valid(wr_active_reg),
      .piece_ready(piece_ready),
      .piece_addr(wr_addr_reg[WINDOW_W-1:0]),
      .piece_beats(wr_beats),
      .piece_size(wr_size_reg),
      .piece_fixed(wr_burst_reg == `MAR_BURST_FIXED),
      .piece_drop_data(wr_decerr_reg),
      .piece_lane(wr_lane_reg),
      .piece_record(piece_record),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .m_pkt_lane(pkt_select),
      .m_pkt_valid(pkt_valid),
      .m_pkt_ready(pkt_ready),
      .m_pkt_record(pkt_record),
      .m_pkt_flits(pkt_flits),
      .m_pkt_dropped(pkt_dropped),
      .m_flit_valid(data_valid),
      .m_flit_ready(data_ready),
      .m_flit_data(data_flit),
      .m_flit_level(data_level),
      .busy(pack_busy)
  );

  assign pkt_dst_x = pkt_record[R_DST_X+:`MAR_COORD_W];
  assign pkt_dst_y = pkt_record[R_DST_Y+:`MAR_COORD_W];
  assign pkt_node = pkt_record[R_NODE+:`MAR_NODE_W];
  assign pkt_decerr = pkt_record[R_DECERR];
  assign pkt_rid = pkt_record[R_RID+:`MAR_RID_W];
  assign pkt_entry = pkt_record[R_ENTRY+:`MAR_OST_W];
  assign pkt_path = pkt_record[R_PATH];
  assign pkt_lane = pkt_record[R_LANE];
  assign qos_aw_qos = pkt_record[R_QOS+:`MAR_QOS_W];

  // Offer a packet once all its data is buffered and the regulator allows it
  assign wr_ready = pkt_valid & ~pkt_dropped & {`MAR_LANES{!tile_isolated && qos_wr_allow}};
  assign pkt_ready = wr_send || wr_drop;

  // Build the head flit, router fields in the strobe field and the header in the data field
  always @(*) begin
    wr_head = {`MAR_FLIT_W{1'b0}};
    wr_head[`MAR_RT_SET] = head_set;
    wr_head[`MAR_RT_DST_X] = pkt_dst_x;
    wr_head[`MAR_RT_DST_Y] = pkt_dst_y;
    wr_head[`MAR_RT_SRC_X] = node_x;
    wr_head[`MAR_RT_MODE] = cfg_mode;
    wr_head[`MAR_RT_STRICT] = 1'b1;
    wr_head[`MAR_RT_PATH] = pkt_path;
    wr_head[`MAR_RT_PRIO] = qos_aw_prio;
    wr_head[`MAR_RT_HEADER] = 1'b1;
    wr_head[`MAR_H_FLITS] = pkt_flits;
    wr_head[`MAR_H_RESP] = pkt_decerr ? `MAR_RESP_DECERR : `MAR_RESP_OKAY;
    wr_head[`MAR_H_TAG] = {{(`MAR_TAG_W - `MAR_OST_W) {1'b0}}, pkt_entry};
    wr_head[`MAR_H_RID] = pkt_rid;
    wr_head[`MAR_H_TYPE] = `MAR_PKT_WR_REQ;
    wr_head[`MAR_H_PKT_NUM] = head_pkt_num;
    wr_head[`MAR_H_SRC_Y] = node_y;
    wr_head[`MAR_H_LANE] = pkt_lane;
    wr_head[`MAR_H_AXI_ID] = pkt_record[R_AXI_ID+:`MAR_AXI_ID_W];
    wr_head[`MAR_H_ADDR] = pkt_record[R_ADDR+:`MAR_ADDR_W];
    wr_head[`MAR_H_LEN] = pkt_record[R_LEN+:`MAR_LEN_W];
    wr_head[`MAR_H_SIZE] = pkt_record[R_SIZE+:`MAR_SIZE_W];
    wr_head[`MAR_H_BURST] = pkt_record[R_BURST+:`MAR_BURST_W];
    wr_head[`MAR_H_LOCK] = pkt_record[R_LOCK];
    wr_head[`MAR_H_CACHE] = pkt_record[R_CACHE+:`MAR_CACHE_W];
    wr_head[`MAR_H_PROT] = pkt_record[R_PROT+:`MAR_PROT_W];
    wr_head[`MAR_H_QOS] = pkt_record[R_QOS+:`MAR_QOS_W];
    wr_head[`MAR_H_REGION] = pkt_record[R_REGION+:`MAR_REGION_W];
  end

  assign busy = aw_busy || wr_active_reg || pack_busy || wr_table_busy;

endmodule

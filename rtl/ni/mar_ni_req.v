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
    output wire m_flit_valid,
    output wire m_flit_lane,
    output wire m_flit_head,
    output wire m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,
    input wire m_flit_ready,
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
    input wire [`MAR_ROB_SLOT_W:0] rob_free_slots,
    input wire [`MAR_ROB_SLOT_W-1:0] rob_next_slot,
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

  localparam WINDOW_W = $clog2(`MAR_PKT_BYTES);
  localparam SHIFT_W = 6;
  localparam NODES = MESH_X * MESH_Y;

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

  // Staged AR and AW
  reg ar_stage_reg;
  reg [`MAR_AXI_ID_W-1:0] ar_id_reg;
  reg [`MAR_ADDR_W-1:0] ar_addr_reg;
  reg [`MAR_LEN_W-1:0] ar_len_reg;
  reg [`MAR_SIZE_W-1:0] ar_size_reg;
  reg [`MAR_BURST_W-1:0] ar_burst_reg;
  reg ar_lock_reg;
  reg [`MAR_CACHE_W-1:0] ar_cache_reg;
  reg [`MAR_PROT_W-1:0] ar_prot_reg;
  reg [`MAR_QOS_W-1:0] ar_qos_reg;
  reg [`MAR_REGION_W-1:0] ar_region_reg;
  reg [`MAR_COORD_W-1:0] ar_dst_x_reg;
  reg [`MAR_COORD_W-1:0] ar_dst_y_reg;
  reg [`MAR_NODE_W-1:0] ar_node_reg;
  reg ar_decerr_reg;
  reg aw_stage_reg;
  reg [`MAR_AXI_ID_W-1:0] aw_id_reg;
  reg [`MAR_ADDR_W-1:0] aw_addr_reg;
  reg [`MAR_LEN_W-1:0] aw_len_reg;
  reg [`MAR_SIZE_W-1:0] aw_size_reg;
  reg [`MAR_BURST_W-1:0] aw_burst_reg;
  reg aw_lock_reg;
  reg [`MAR_CACHE_W-1:0] aw_cache_reg;
  reg [`MAR_PROT_W-1:0] aw_prot_reg;
  reg [`MAR_QOS_W-1:0] aw_qos_reg;
  reg [`MAR_REGION_W-1:0] aw_region_reg;
  reg [`MAR_COORD_W-1:0] aw_dst_x_reg;
  reg [`MAR_COORD_W-1:0] aw_dst_y_reg;
  reg [`MAR_NODE_W-1:0] aw_node_reg;
  reg aw_decerr_reg;

  // Read transaction being split
  reg rd_active_reg;
  reg [`MAR_ADDR_W-1:0] rd_addr_reg;
  reg [`MAR_LEN_W:0] rd_left_reg;
  reg [`MAR_SIZE_W-1:0] rd_size_reg;
  reg [`MAR_BURST_W-1:0] rd_burst_reg;
  reg [WINDOW_W-1:0] rd_wrap_reg;
  reg rd_lock_reg;
  reg [`MAR_CACHE_W-1:0] rd_cache_reg;
  reg [`MAR_PROT_W-1:0] rd_prot_reg;
  reg [`MAR_QOS_W-1:0] rd_qos_reg;
  reg [`MAR_REGION_W-1:0] rd_region_reg;
  reg [`MAR_AXI_ID_W-1:0] rd_id_reg;
  reg [`MAR_RID_W-1:0] rd_rid_reg;
  reg [`MAR_OST_W-1:0] rd_entry_reg;
  reg [`MAR_COORD_W-1:0] rd_dst_x_reg;
  reg [`MAR_COORD_W-1:0] rd_dst_y_reg;
  reg [`MAR_NODE_W-1:0] rd_node_reg;
  reg rd_decerr_reg;
  reg rd_path_reg;
  reg rd_lane_reg;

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

  // Lane for the next new group
  reg rd_lane_next_reg;
  reg wr_lane_next_reg;

  // Injection
  reg out_valid_reg;
  reg out_lane_reg;
  reg out_head_reg;
  reg out_tail_reg;
  reg [`MAR_FLIT_W-1:0] out_data_reg;
  reg [`MAR_FLITS_W-1:0] data_left_reg;
  reg drain_reg;
  reg data_lane_reg;
  reg last_write_reg;
  reg [`MAR_PKT_NUM_W-1:0] pkt_num_reg[0:NODES-1];

  wire ar_fire;
  wire aw_fire;
  wire [`MAR_COORD_W-1:0] ar_decode_x;
  wire [`MAR_COORD_W-1:0] ar_decode_y;
  wire [`MAR_NODE_W-1:0] ar_decode_node;
  wire ar_decode_error;
  wire [`MAR_COORD_W-1:0] aw_decode_x;
  wire [`MAR_COORD_W-1:0] aw_decode_y;
  wire [`MAR_NODE_W-1:0] aw_decode_node;
  wire aw_decode_error;
  wire rd_admit_allowed;
  wire [`MAR_OST_W-1:0] rd_admit_entry;
  wire [`MAR_RID_W-1:0] rd_admit_rid;
  wire wr_admit_allowed;
  wire [`MAR_OST_W-1:0] wr_admit_entry;
  wire [`MAR_RID_W-1:0] wr_admit_rid;
  wire rd_admit;
  // The read table never queues a B, and the checker compares the packed flit count with wr_flits
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_b_valid;
  wire [`MAR_AXI_ID_W-1:0] rd_b_id;
  wire [`MAR_RESP_W-1:0] rd_b_resp;
  wire [`MAR_FLITS_W-1:0] wr_flits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_admit;
  wire [`MAR_LEN_W:0] rd_beats;
  wire [`MAR_LEN_W-1:0] rd_len;
  wire [`MAR_FLITS_W-1:0] rd_flits;
  wire [`MAR_ADDR_W-1:0] rd_next_addr;
  wire rd_last;
  wire [`MAR_LEN_W:0] wr_beats;
  wire [`MAR_LEN_W-1:0] wr_len;
  wire [`MAR_ADDR_W-1:0] wr_next_addr;
  wire wr_last;
  wire piece_ready;
  wire [REC_W-1:0] piece_record;
  wire [`MAR_BURST_W-1:0] rd_piece_burst;
  wire [`MAR_BURST_W-1:0] wr_piece_burst;
  wire pkt_valid;
  wire pkt_ready;
  wire [REC_W-1:0] pkt_record;
  wire [`MAR_FLITS_W-1:0] pkt_flits;
  wire pkt_dropped;
  wire data_valid;
  wire data_ready;
  wire [`MAR_FLIT_W-1:0] data_flit;
  wire pack_busy;
  wire out_free;
  wire boundary;
  wire rd_drop;
  wire wr_drop;
  wire rd_ready;
  wire wr_ready;
  wire rd_send;
  wire wr_send;
  wire data_send;
  wire drain_pop;
  wire [`MAR_COORD_W-1:0] pkt_dst_x;
  wire [`MAR_COORD_W-1:0] pkt_dst_y;
  wire [`MAR_NODE_W-1:0] pkt_node;
  wire pkt_decerr;
  wire [`MAR_RID_W-1:0] pkt_rid;
  wire [`MAR_OST_W-1:0] pkt_entry;
  wire pkt_path;
  wire pkt_lane;
  wire rd_new_group;
  wire rd_new_path;
  wire rd_path;
  wire rd_lane;
  wire wr_new_group;
  wire wr_new_path;
  wire wr_path;
  wire wr_lane;
  wire [`MAR_COORD_W-1:0] head_dst_x;
  wire [`MAR_COORD_W-1:0] head_dst_y;
  wire [`MAR_NODE_W-1:0] head_node;
  wire [`MAR_SET_W-1:0] head_set;
  wire [`MAR_PKT_NUM_W-1:0] head_pkt_num;
  reg [`MAR_FLIT_W-1:0] rd_head;
  reg [`MAR_FLIT_W-1:0] wr_head;
  wire rd_table_busy;
  wire wr_table_busy;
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

  // Accept AR and AW into the staging registers
  assign s_axi_arready = !ar_stage_reg && !cfg_pending && !tile_isolated;
  assign s_axi_awready = !aw_stage_reg && !cfg_pending && !tile_isolated;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_stage_reg <= 1'b0;
      aw_stage_reg <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_stage_reg <= 1'b1;
      end else if (rd_admit || tile_isolated) begin
        ar_stage_reg <= 1'b0;
      end
      if (aw_fire) begin
        aw_stage_reg <= 1'b1;
      end else if (wr_admit || tile_isolated) begin
        aw_stage_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_id_reg     <= s_axi_arid;
      ar_addr_reg   <= s_axi_araddr;
      ar_len_reg    <= s_axi_arlen;
      ar_size_reg   <= s_axi_arsize;
      ar_burst_reg  <= s_axi_arburst;
      ar_lock_reg   <= s_axi_arlock;
      ar_cache_reg  <= s_axi_arcache;
      ar_prot_reg   <= s_axi_arprot;
      ar_qos_reg    <= s_axi_arqos;
      ar_region_reg <= s_axi_arregion;
      ar_dst_x_reg  <= ar_decode_x;
      ar_dst_y_reg  <= ar_decode_y;
      ar_node_reg   <= ar_decode_node;
      ar_decerr_reg <= ar_decode_error;
    end
    if (aw_fire) begin
      aw_id_reg     <= s_axi_awid;
      aw_addr_reg   <= s_axi_awaddr;
      aw_len_reg    <= s_axi_awlen;
      aw_size_reg   <= s_axi_awsize;
      aw_burst_reg  <= s_axi_awburst;
      aw_lock_reg   <= s_axi_awlock;
      aw_cache_reg  <= s_axi_awcache;
      aw_prot_reg   <= s_axi_awprot;
      aw_qos_reg    <= s_axi_awqos;
      aw_region_reg <= s_axi_awregion;
      aw_dst_x_reg  <= aw_decode_x;
      aw_dst_y_reg  <= aw_decode_y;
      aw_node_reg   <= aw_decode_node;
      aw_decerr_reg <= aw_decode_error;
    end
  end

  // Decode on acceptance, the map cannot change while a request is staged
  mar_ni_req_decode #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W)
  ) u_ar_decode (
      .node_x(node_x),
      .node_y(node_y),
      .addr(s_axi_araddr),
      .cfg_tile_win_en(cfg_tile_win_en),
      .cfg_tile_base(cfg_tile_base),
      .cfg_tile_shift(cfg_tile_shift),
      .cfg_ilv_en(cfg_ilv_en),
      .cfg_ilv_base(cfg_ilv_base),
      .cfg_ilv_shift(cfg_ilv_shift),
      .cfg_ilv_tiles(cfg_ilv_tiles),
      .cfg_ilv_count(cfg_ilv_count),
      .dst_x(ar_decode_x),
      .dst_y(ar_decode_y),
      .dst_node(ar_decode_node),
      .decode_error(ar_decode_error)
  );

  mar_ni_req_decode #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W)
  ) u_aw_decode (
      .node_x(node_x),
      .node_y(node_y),
      .addr(s_axi_awaddr),
      .cfg_tile_win_en(cfg_tile_win_en),
      .cfg_tile_base(cfg_tile_base),
      .cfg_tile_shift(cfg_tile_shift),
      .cfg_ilv_en(cfg_ilv_en),
      .cfg_ilv_base(cfg_ilv_base),
      .cfg_ilv_shift(cfg_ilv_shift),
      .cfg_ilv_tiles(cfg_ilv_tiles),
      .cfg_ilv_count(cfg_ilv_count),
      .dst_x(aw_decode_x),
      .dst_y(aw_decode_y),
      .dst_node(aw_decode_node),
      .decode_error(aw_decode_error)
  );

  // Start a new group on the parity of the packet number toward its destination
  assign rd_new_path = (cfg_mode == `MAR_MODE_DP) && pkt_num_reg[ar_node_reg][0];
  assign wr_new_path = (cfg_mode == `MAR_MODE_DP) && pkt_num_reg[aw_node_reg][0];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lane_next_reg <= 1'b0;
      wr_lane_next_reg <= 1'b0;
    end else begin
      if (rd_admit && rd_new_group) begin
        rd_lane_next_reg <= !rd_lane_next_reg;
      end
      if (wr_admit && wr_new_group) begin
        wr_lane_next_reg <= !wr_lane_next_reg;
      end
    end
  end

  // Admit a staged request once an entry and a group allow it
  assign rd_admit = ar_stage_reg && !tile_isolated && rd_admit_allowed && (!rd_active_reg || (rd_send && rd_last));
  assign wr_admit = aw_stage_reg && !tile_isolated && wr_admit_allowed && (!wr_active_reg || (piece_ready && wr_last));

  mar_ni_req_table #(
      .WRITE(0)
  ) u_rd_table (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .admit_valid(rd_admit),
      .admit_id(ar_id_reg),
      .admit_addr(ar_addr_reg),
      .admit_node(ar_node_reg),
      .admit_decerr(ar_decerr_reg),
      .admit_new_path(rd_new_path),
      .admit_new_lane(rd_lane_next_reg),
      .admit_allowed(rd_admit_allowed),
      .admit_new_group(rd_new_group),
      .admit_entry(rd_admit_entry),
      .admit_rid(rd_admit_rid),
      .admit_path(rd_path),
      .admit_lane(rd_lane),
      .issue_valid(rd_send || rd_drop),
      .issue_sent(rd_send),
      .issue_last(rd_last),
      .issue_entry(rd_entry_reg),
      .land_valid(rsp_land_valid && !rsp_land_write),
      .land_entry(rsp_land_entry),
      .land_resp(rsp_land_resp),
      .release_valid(rd_release_valid),
      .release_entry(rd_release_entry),
      .m_b_valid(rd_b_valid),
      .m_b_ready(1'b0),
      .m_b_id(rd_b_id),
      .m_b_resp(rd_b_resp),
      .err_valid(rd_err_valid),
      .err_resp(rd_err_resp),
      .err_addr(rd_err_addr),
      .err_id(rd_err_id),
      .err_node(rd_err_node),
      .busy(rd_table_busy)
  );

  mar_ni_req_table #(
      .WRITE(1)
  ) u_wr_table (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .admit_valid(wr_admit),
      .admit_id(aw_id_reg),
      .admit_addr(aw_addr_reg),
      .admit_node(aw_node_reg),
      .admit_decerr(aw_decerr_reg),
      .admit_new_path(wr_new_path),
      .admit_new_lane(wr_lane_next_reg),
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
      .land_valid(rsp_land_valid && rsp_land_write),
      .land_entry(rsp_land_entry),
      .land_resp(rsp_land_resp),
      .release_valid(1'b0),
      .release_entry({`MAR_OST_W{1'b0}}),
      .m_b_valid(m_b_valid),
      .m_b_ready(m_b_ready),
      .m_b_id(m_b_id),
      .m_b_resp(m_b_resp),
      .err_valid(wr_err_valid),
      .err_resp(wr_err_resp),
      .err_addr(wr_err_addr),
      .err_id(wr_err_id),
      .err_node(wr_err_node),
      .busy(wr_table_busy)
  );

  // Load the transactions being split
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_active_reg <= 1'b0;
      wr_active_reg <= 1'b0;
    end else begin
      if (rd_admit) begin
        rd_active_reg <= 1'b1;
      end else if ((rd_send || rd_drop) && rd_last) begin
        rd_active_reg <= 1'b0;
      end
      if (wr_admit) begin
        wr_active_reg <= 1'b1;
      end else if (piece_ready && wr_last) begin
        wr_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_admit) begin
      rd_addr_reg <= ar_addr_reg;
      rd_left_reg <= {1'b0, ar_len_reg} + 1'b1;
      rd_size_reg <= ar_size_reg;
      rd_burst_reg <= ar_burst_reg;
      rd_wrap_reg   <= (({{(WINDOW_W - `MAR_LEN_W) {1'b0}}, ar_len_reg} + 1'b1) << ar_size_reg) - 1'b1;
      rd_lock_reg <= ar_lock_reg;
      rd_cache_reg <= ar_cache_reg;
      rd_prot_reg <= ar_prot_reg;
      rd_qos_reg <= ar_qos_reg;
      rd_region_reg <= ar_region_reg;
      rd_id_reg <= ar_id_reg;
      rd_rid_reg <= rd_admit_rid;
      rd_entry_reg <= rd_admit_entry;
      rd_dst_x_reg <= ar_dst_x_reg;
      rd_dst_y_reg <= ar_dst_y_reg;
      rd_node_reg <= ar_node_reg;
      rd_decerr_reg <= ar_decerr_reg;
      rd_path_reg <= rd_path;
      rd_lane_reg <= rd_lane;
    end else if (rd_send || rd_drop) begin
      rd_addr_reg <= rd_next_addr;
      rd_left_reg <= rd_left_reg - rd_beats;
    end
  end

  always @(posedge clk) begin
    if (wr_admit) begin
      wr_addr_reg <= aw_addr_reg;
      wr_left_reg <= {1'b0, aw_len_reg} + 1'b1;
      wr_size_reg <= aw_size_reg;
      wr_burst_reg <= aw_burst_reg;
      wr_wrap_reg   <= (({{(WINDOW_W - `MAR_LEN_W) {1'b0}}, aw_len_reg} + 1'b1) << aw_size_reg) - 1'b1;
      wr_lock_reg <= aw_lock_reg;
      wr_cache_reg <= aw_cache_reg;
      wr_prot_reg <= aw_prot_reg;
      wr_qos_reg <= aw_qos_reg;
      wr_region_reg <= aw_region_reg;
      wr_id_reg <= aw_id_reg;
      wr_rid_reg <= wr_admit_rid;
      wr_entry_reg <= wr_admit_entry;
      wr_dst_x_reg <= aw_dst_x_reg;
      wr_dst_y_reg <= aw_dst_y_reg;
      wr_node_reg <= aw_node_reg;
      wr_decerr_reg <= aw_decerr_reg;
      wr_path_reg <= wr_path;
      wr_lane_reg <= wr_lane;
    end else if (piece_ready && wr_active_reg) begin
      wr_addr_reg <= wr_next_addr;
      wr_left_reg <= wr_left_reg - wr_beats;
    end
  end

  // Cut the next piece of each transaction
  mar_ni_req_split #(
      .WINDOW_W(WINDOW_W)
  ) u_rd_split (
      .addr(rd_addr_reg),
      .left(rd_left_reg),
      .size(rd_size_reg),
      .burst(rd_burst_reg),
      .wrap_mask(rd_wrap_reg),
      .beats(rd_beats),
      .len(rd_len),
      .flits(rd_flits),
      .next_addr(rd_next_addr),
      .last(rd_last)
  );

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
  assign rd_piece_burst = (rd_burst_reg == `MAR_BURST_WRAP) ? `MAR_BURST_INCR : rd_burst_reg;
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
      .piece_record(piece_record),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .m_pkt_valid(pkt_valid),
      .m_pkt_ready(pkt_ready),
      .m_pkt_record(pkt_record),
      .m_pkt_flits(pkt_flits),
      .m_pkt_dropped(pkt_dropped),
      .m_flit_valid(data_valid),
      .m_flit_ready(data_ready),
      .m_flit_data(data_flit),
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

  // Choose what leaves at a packet boundary
  assign out_free = !out_valid_reg || m_flit_ready;
  assign boundary = data_left_reg == {`MAR_FLITS_W{1'b0}};
  assign rd_drop = rd_active_reg && tile_isolated;
  assign wr_drop = boundary && pkt_valid && (pkt_dropped || tile_isolated);
  assign rd_ready = rd_active_reg && !tile_isolated && qos_rd_allow &&
      (rob_free_slots >= {{(`MAR_ROB_SLOT_W + 1 - `MAR_FLITS_W) {1'b0}}, rd_flits});
  assign wr_ready = pkt_valid && !pkt_dropped && !tile_isolated && qos_wr_allow;
  assign rd_send = boundary && out_free && rd_ready && (!wr_ready || last_write_reg);
  assign wr_send = boundary && out_free && wr_ready && (!rd_ready || !last_write_reg);
  assign pkt_ready = wr_send || wr_drop;

  // Follow a write head with its buffered data, or drain a dropped packet
  assign data_send = !boundary && !drain_reg && out_free && data_valid;
  assign drain_pop = !boundary && drain_reg && data_valid;
  assign data_ready = data_send || drain_pop;

  // Build the head flit
  assign head_dst_x = rd_send ? rd_dst_x_reg : pkt_dst_x;
  assign head_dst_y = rd_send ? rd_dst_y_reg : pkt_dst_y;
  assign head_node = rd_send ? rd_node_reg : pkt_node;
  assign head_pkt_num = pkt_num_reg[head_node];

  mar_route_set u_route_set (
      .mode(cfg_mode),
      .cur_x(node_x),
      .cur_y(node_y),
      .src_x(node_x),
      .dst_x(head_dst_x),
      .dst_y(head_dst_y),
      .route_set(head_set)
  );

  always @(*) begin
    rd_head = {`MAR_FLIT_W{1'b0}};
    rd_head[`MAR_H_SET] = head_set;
    rd_head[`MAR_H_DST_X] = rd_dst_x_reg;
    rd_head[`MAR_H_DST_Y] = rd_dst_y_reg;
    rd_head[`MAR_H_SRC_X] = node_x;
    rd_head[`MAR_H_SRC_Y] = node_y;
    rd_head[`MAR_H_MODE] = cfg_mode;
    rd_head[`MAR_H_STRICT] = 1'b1;
    rd_head[`MAR_H_PATH] = rd_path_reg;
    rd_head[`MAR_H_LANE] = rd_lane_reg;
    rd_head[`MAR_H_PRIO] = qos_ar_prio;
    rd_head[`MAR_H_TYPE] = `MAR_PKT_RD_REQ;
    rd_head[`MAR_H_AXI_ID] = rd_id_reg;
    rd_head[`MAR_H_RID] = rd_rid_reg;
    rd_head[`MAR_H_TAG] = {rob_next_slot, rd_entry_reg};
    rd_head[`MAR_H_PKT_NUM] = head_pkt_num;
    rd_head[`MAR_H_FLITS] = rd_flits;
    rd_head[`MAR_H_RESP] = rd_decerr_reg ? `MAR_RESP_DECERR : `MAR_RESP_OKAY;
    rd_head[`MAR_H_ADDR] = rd_addr_reg;
    rd_head[`MAR_H_LEN] = rd_len;
    rd_head[`MAR_H_SIZE] = rd_size_reg;
    rd_head[`MAR_H_BURST] = rd_piece_burst;
    rd_head[`MAR_H_LOCK] = rd_lock_reg;
    rd_head[`MAR_H_CACHE] = rd_cache_reg;
    rd_head[`MAR_H_PROT] = rd_prot_reg;
    rd_head[`MAR_H_QOS] = rd_qos_reg;
    rd_head[`MAR_H_REGION] = rd_region_reg;
  end

  always @(*) begin
    wr_head = {`MAR_FLIT_W{1'b0}};
    wr_head[`MAR_H_SET] = head_set;
    wr_head[`MAR_H_DST_X] = pkt_dst_x;
    wr_head[`MAR_H_DST_Y] = pkt_dst_y;
    wr_head[`MAR_H_SRC_X] = node_x;
    wr_head[`MAR_H_SRC_Y] = node_y;
    wr_head[`MAR_H_MODE] = cfg_mode;
    wr_head[`MAR_H_STRICT] = 1'b1;
    wr_head[`MAR_H_PATH] = pkt_path;
    wr_head[`MAR_H_LANE] = pkt_lane;
    wr_head[`MAR_H_PRIO] = qos_aw_prio;
    wr_head[`MAR_H_TYPE] = `MAR_PKT_WR_REQ;
    wr_head[`MAR_H_AXI_ID] = pkt_record[R_AXI_ID+:`MAR_AXI_ID_W];
    wr_head[`MAR_H_RID] = pkt_rid;
    wr_head[`MAR_H_TAG] = {{(`MAR_TAG_W - `MAR_OST_W) {1'b0}}, pkt_entry};
    wr_head[`MAR_H_PKT_NUM] = head_pkt_num;
    wr_head[`MAR_H_FLITS] = pkt_flits;
    wr_head[`MAR_H_RESP] = pkt_decerr ? `MAR_RESP_DECERR : `MAR_RESP_OKAY;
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

  // Inject one flit per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      data_left_reg  <= {`MAR_FLITS_W{1'b0}};
      drain_reg      <= 1'b0;
      last_write_reg <= 1'b0;
    end else begin
      if (rd_send || wr_send || data_send) begin
        out_valid_reg <= 1'b1;
      end else if (m_flit_ready) begin
        out_valid_reg <= 1'b0;
      end
      if (wr_send) begin
        data_left_reg <= pkt_flits;
        drain_reg <= 1'b0;
        last_write_reg <= 1'b1;
      end else if (wr_drop) begin
        data_left_reg <= pkt_flits;
        drain_reg <= 1'b1;
      end else if (data_ready) begin
        data_left_reg <= data_left_reg - 1'b1;
      end
      if (rd_send) begin
        last_write_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_send) begin
      out_lane_reg <= rd_lane_reg;
      out_head_reg <= 1'b1;
      out_tail_reg <= 1'b1;
      out_data_reg <= rd_head;
    end else if (wr_send) begin
      out_lane_reg  <= pkt_lane;
      data_lane_reg <= pkt_lane;
      out_head_reg  <= 1'b1;
      out_tail_reg  <= pkt_flits == {`MAR_FLITS_W{1'b0}};
      out_data_reg  <= wr_head;
    end else if (data_send) begin
      out_lane_reg <= data_lane_reg;
      out_head_reg <= 1'b0;
      out_tail_reg <= data_left_reg == {{(`MAR_FLITS_W - 1) {1'b0}}, 1'b1};
      out_data_reg <= data_flit;
    end
  end

  assign m_flit_valid = out_valid_reg;
  assign m_flit_lane  = out_lane_reg;
  assign m_flit_head  = out_head_reg;
  assign m_flit_tail  = out_tail_reg;
  assign m_flit_data  = out_data_reg;

  // Number packets per destination
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < NODES; n = n + 1) begin
        pkt_num_reg[n] <= {`MAR_PKT_NUM_W{1'b0}};
      end
    end else if (rd_send || wr_send) begin
      pkt_num_reg[head_node] <= head_pkt_num + 1'b1;
    end
  end

  // Charge the regulators
  assign qos_ar_qos = rd_qos_reg;
  assign qos_aw_qos = pkt_record[R_QOS+:`MAR_QOS_W];
  assign qos_rd_charge_valid = rd_send;
  assign qos_rd_charge_flits = rd_flits;
  assign qos_wr_charge_valid = wr_send;
  assign qos_wr_charge_flits = pkt_flits;

  // Reserve reorder slots with the read
  assign rd_issue_valid = rd_send;
  assign rd_issue_slots = rd_flits;
  assign rd_issue_rid = rd_rid_reg;
  assign rd_issue_id = rd_id_reg;
  assign rd_issue_entry = rd_entry_reg;
  assign rd_issue_addr = rd_addr_reg[WINDOW_W-1:0];
  assign rd_issue_len = rd_len;
  assign rd_issue_size = rd_size_reg;
  assign rd_issue_fixed = rd_burst_reg == `MAR_BURST_FIXED;
  assign rd_issue_last = rd_last;

  // Report failed transactions
  assign err_valid = rd_err_valid || wr_err_valid;
  assign err_write = wr_err_valid;
  assign err_resp = wr_err_valid ? wr_err_resp : rd_err_resp;
  assign err_addr = wr_err_valid ? wr_err_addr : rd_err_addr;
  assign err_id = wr_err_valid ? wr_err_id : rd_err_id;
  assign err_node = wr_err_valid ? wr_err_node : rd_err_node;

  assign req_idle = !ar_stage_reg && !aw_stage_reg && !rd_active_reg && !wr_active_reg && !pack_busy &&
      boundary && !out_valid_reg && !rd_table_busy && !wr_table_busy;

endmodule

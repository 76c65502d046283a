// Read request path

`include "mar_defs.vh"

module mar_ni_req_rd #(
    parameter MESH_X  = 6,
    parameter MESH_Y  = 6,
    parameter SHIFT_W = 6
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
    input wire group_path,
    output wire [`MAR_NODE_W-1:0] group_node,
    output wire group_start,
    output wire [`MAR_QOS_W-1:0] qos_ar_qos,
    input wire qos_ar_prio,
    input wire qos_rd_allow,
    input wire [`MAR_LANES-1:0] lane_heavy,
    output wire rd_ready,
    input wire rd_send,
    output reg [`MAR_FLIT_W-1:0] rd_head,
    input wire [`MAR_SET_W-1:0] head_set,
    input wire [`MAR_PKT_NUM_W-1:0] head_pkt_num,
    output wire rd_head_lane,
    output wire [`MAR_COORD_W-1:0] rd_dst_x,
    output wire [`MAR_COORD_W-1:0] rd_dst_y,
    output wire [`MAR_NODE_W-1:0] rd_node,
    output wire [`MAR_FLITS_W-1:0] rd_charge_flits,
    output wire [`MAR_FLITS_W-1:0] rd_want_slots,
    input wire [`MAR_FLITS_W-1:0] rob_slot_run,
    input wire rob_handle_ready,
    input wire [`MAR_ROB_SLOT_W-1:0] rob_next_handle,
    output wire [`MAR_FLITS_W-1:0] rd_issue_slots,
    output wire [`MAR_RID_W-1:0] rd_issue_rid,
    output wire [`MAR_AXI_ID_W-1:0] rd_issue_id,
    output wire [`MAR_OST_W-1:0] rd_issue_entry,
    output wire [$clog2(`MAR_PKT_BYTES)-1:0] rd_issue_addr,
    output wire [`MAR_LEN_W-1:0] rd_issue_len,
    output wire [`MAR_SIZE_W-1:0] rd_issue_size,
    output wire rd_issue_fixed,
    output wire rd_issue_last,
    input wire land_valid,
    input wire [`MAR_OST_W-1:0] land_entry,
    input wire [`MAR_RESP_W-1:0] land_resp,
    input wire release_valid,
    input wire [`MAR_OST_W-1:0] release_entry,
    output wire err_valid,
    output wire [`MAR_RESP_W-1:0] err_resp,
    output wire [`MAR_ADDR_W-1:0] err_addr,
    output wire [`MAR_AXI_ID_W-1:0] err_id,
    output wire [`MAR_NODE_W-1:0] err_node,
    output wire busy
);

  localparam WINDOW_W = $clog2(`MAR_PKT_BYTES);

  // Read transaction being split
  reg rd_active_reg;
  reg [`MAR_ADDR_W-1:0] rd_addr_reg;
  reg [`MAR_ADDR_W-1:0] rd_after_addr_reg;
  reg [`MAR_LEN_W:0] rd_after_left_reg;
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

  // Piece at the head, cut a cycle ahead
  reg [`MAR_LEN_W-1:0] rd_len_reg;
  reg [`MAR_FLITS_W-1:0] rd_flits_reg;
  reg [`MAR_FLITS_W-1:0] rd_slots_reg;
  reg rd_last_reg;

  // Lane for the next new group
  reg rd_lane_next_reg;
  wire rd_new_lane;

  wire ar_valid;
  wire [`MAR_AXI_ID_W-1:0] ar_id;
  wire [`MAR_ADDR_W-1:0] ar_addr;
  // The staged first piece replaces the request's length
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_LEN_W-1:0] ar_len;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_SIZE_W-1:0] ar_size;
  wire [`MAR_BURST_W-1:0] ar_burst;
  wire ar_lock;
  wire [`MAR_CACHE_W-1:0] ar_cache;
  wire [`MAR_PROT_W-1:0] ar_prot;
  wire [`MAR_QOS_W-1:0] ar_qos;
  wire [`MAR_REGION_W-1:0] ar_region;
  wire [`MAR_COORD_W-1:0] ar_dst_x;
  wire [`MAR_COORD_W-1:0] ar_dst_y;
  wire [`MAR_NODE_W-1:0] ar_node;
  wire ar_decerr;
  wire ar_busy;
  wire rd_admit_allowed;
  wire [`MAR_OST_W-1:0] rd_admit_entry;
  wire [`MAR_RID_W-1:0] rd_admit_rid;
  wire rd_admit;
  // The read table never queues a B
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_b_valid;
  wire [`MAR_AXI_ID_W-1:0] rd_b_id;
  wire [`MAR_RESP_W-1:0] rd_b_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_LEN_W:0] rd_beats;
  wire [`MAR_LEN_W-1:0] rd_len;
  wire [`MAR_FLITS_W-1:0] rd_flits;
  wire [`MAR_ADDR_W-1:0] rd_next_addr;
  wire rd_last;
  wire [WINDOW_W-1:0] ar_wrap;
  wire [`MAR_LEN_W-1:0] ar_piece_len;
  wire [`MAR_FLITS_W-1:0] ar_flits;
  wire [`MAR_FLITS_W-1:0] ar_slots;
  wire ar_last;
  wire [`MAR_ADDR_W-1:0] ar_after_addr;
  wire [`MAR_LEN_W:0] ar_after_left;
  wire rd_advance;
  wire [`MAR_BURST_W-1:0] rd_piece_burst;
  wire rd_drop;
  wire rd_new_group;
  wire rd_path;
  wire rd_lane;
  wire rd_table_busy;

  // Accept AR, decoded, one per cycle
  mar_ni_req_accept #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W)
  ) u_ar_accept (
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
      .s_axi_axid(s_axi_arid),
      .s_axi_axaddr(s_axi_araddr),
      .s_axi_axlen(s_axi_arlen),
      .s_axi_axsize(s_axi_arsize),
      .s_axi_axburst(s_axi_arburst),
      .s_axi_axlock(s_axi_arlock),
      .s_axi_axcache(s_axi_arcache),
      .s_axi_axprot(s_axi_arprot),
      .s_axi_axqos(s_axi_arqos),
      .s_axi_axregion(s_axi_arregion),
      .s_axi_axvalid(s_axi_arvalid),
      .s_axi_axready(s_axi_arready),
      .m_valid(ar_valid),
      .m_ready(rd_admit),
      .m_id(ar_id),
      .m_addr(ar_addr),
      .m_len(ar_len),
      .m_size(ar_size),
      .m_burst(ar_burst),
      .m_wrap(ar_wrap),
      .m_lock(ar_lock),
      .m_cache(ar_cache),
      .m_prot(ar_prot),
      .m_qos(ar_qos),
      .m_region(ar_region),
      .m_dst_x(ar_dst_x),
      .m_dst_y(ar_dst_y),
      .m_node(ar_node),
      .m_decerr(ar_decerr),
      .m_piece_len(ar_piece_len),
      .m_piece_flits(ar_flits),
      .m_piece_last(ar_last),
      .m_after_addr(ar_after_addr),
      .m_after_left(ar_after_left),
      .busy(ar_busy)
  );

  // Report a new group, which takes the path given for its destination
  assign group_node  = ar_node;
  assign group_start = rd_admit && rd_new_group;

  // Open a group on the lane with the shorter queue
  assign rd_new_lane = lane_heavy[0] ? 1'b1 : (lane_heavy[1] ? 1'b0 : rd_lane_next_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lane_next_reg <= 1'b0;
    end else if (rd_admit && rd_new_group) begin
      rd_lane_next_reg <= !rd_lane_next_reg;
    end
  end

  // Admit a staged request once an entry and a group allow it
  assign rd_admit = ar_valid && rd_admit_allowed && (!rd_active_reg || (rd_send && rd_last_reg));

  mar_ni_req_table #(
      .WRITE(0)
  ) u_rd_table (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .tile_was_isolated(tile_was_isolated),
      .admit_valid(rd_admit),
      .admit_id(ar_id),
      .admit_addr(ar_addr),
      .admit_node(ar_node),
      .admit_decerr(ar_decerr),
      .admit_new_path(group_path),
      .admit_new_lane(rd_new_lane),
      .admit_allowed(rd_admit_allowed),
      .admit_new_group(rd_new_group),
      .admit_entry(rd_admit_entry),
      .admit_rid(rd_admit_rid),
      .admit_path(rd_path),
      .admit_lane(rd_lane),
      .issue_valid(rd_send || rd_drop),
      .issue_sent(rd_send),
      .issue_last(rd_last_reg),
      .issue_entry(rd_entry_reg),
      .land_valid(land_valid),
      .land_entry(land_entry),
      .land_resp(land_resp),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .m_b_valid(rd_b_valid),
      .m_b_ready(1'b0),
      .m_b_id(rd_b_id),
      .m_b_resp(rd_b_resp),
      .err_valid(err_valid),
      .err_resp(err_resp),
      .err_addr(err_addr),
      .err_id(err_id),
      .err_node(err_node),
      .busy(rd_table_busy)
  );

  // Load the transaction being split
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_active_reg <= 1'b0;
    end else if (rd_admit) begin
      rd_active_reg <= 1'b1;
    end else if (rd_advance && rd_last_reg) begin
      rd_active_reg <= 1'b0;
    end
  end

  // Reserve no reorder slots for a decode error
  assign ar_slots = ar_decerr ? {`MAR_FLITS_W{1'b0}} : ar_flits;

  // Cut the piece after the one at the head
  mar_ni_req_split #(
      .WINDOW_W(WINDOW_W)
  ) u_rd_split (
      .addr(rd_after_addr_reg),
      .left(rd_after_left_reg),
      .size(rd_size_reg),
      .burst(rd_burst_reg),
      .wrap_mask(rd_wrap_reg),
      .beats(rd_beats),
      .len(rd_len),
      .flits(rd_flits),
      .next_addr(rd_next_addr),
      .last(rd_last)
  );

  // Load the transaction and its first piece, or move to the next piece
  assign rd_advance = rd_send || rd_drop;

  always @(posedge clk) begin
    if (rd_admit) begin
      rd_addr_reg <= ar_addr;
      rd_after_addr_reg <= ar_after_addr;
      rd_after_left_reg <= ar_after_left;
      rd_len_reg <= ar_piece_len;
      rd_flits_reg <= ar_flits;
      rd_slots_reg <= ar_slots;
      rd_last_reg <= ar_last;
      rd_size_reg <= ar_size;
      rd_burst_reg <= ar_burst;
      rd_wrap_reg <= ar_wrap;
      rd_lock_reg <= ar_lock;
      rd_cache_reg <= ar_cache;
      rd_prot_reg <= ar_prot;
      rd_qos_reg <= ar_qos;
      rd_region_reg <= ar_region;
      rd_id_reg <= ar_id;
      rd_rid_reg <= rd_admit_rid;
      rd_entry_reg <= rd_admit_entry;
      rd_dst_x_reg <= ar_dst_x;
      rd_dst_y_reg <= ar_dst_y;
      rd_node_reg <= ar_node;
      rd_decerr_reg <= ar_decerr;
      rd_path_reg <= rd_path;
      rd_lane_reg <= rd_lane;
    end else if (rd_advance) begin
      rd_addr_reg <= rd_after_addr_reg;
      rd_after_addr_reg <= rd_next_addr;
      rd_after_left_reg <= rd_after_left_reg - rd_beats;
      rd_len_reg <= rd_len;
      rd_flits_reg <= rd_flits;
      rd_slots_reg <= rd_decerr_reg ? {`MAR_FLITS_W{1'b0}} : rd_flits;
      rd_last_reg <= rd_last;
    end
  end

  // Send a WRAP burst as INCR pieces
  assign rd_piece_burst = (rd_burst_reg == `MAR_BURST_WRAP) ? `MAR_BURST_INCR : rd_burst_reg;

  // Offer a piece once the regulator, a handle and its reorder slots allow it
  assign rd_drop = rd_active_reg && tile_isolated;
  assign rd_ready = rd_active_reg && !tile_isolated && qos_rd_allow && rob_handle_ready && (rob_slot_run >= rd_slots_reg);

  // Build the head flit, router fields in the strobe field and the header in the data field
  always @(*) begin
    rd_head = {`MAR_FLIT_W{1'b0}};
    rd_head[`MAR_RT_SET] = head_set;
    rd_head[`MAR_RT_DST_X] = rd_dst_x_reg;
    rd_head[`MAR_RT_DST_Y] = rd_dst_y_reg;
    rd_head[`MAR_RT_SRC_X] = node_x;
    rd_head[`MAR_RT_MODE] = cfg_mode;
    rd_head[`MAR_RT_STRICT] = 1'b1;
    rd_head[`MAR_RT_PATH] = rd_path_reg;
    rd_head[`MAR_RT_PRIO] = qos_ar_prio;
    rd_head[`MAR_RT_HEADER] = 1'b1;
    rd_head[`MAR_H_FLITS] = rd_flits_reg;
    rd_head[`MAR_H_RESP] = rd_decerr_reg ? `MAR_RESP_DECERR : `MAR_RESP_OKAY;
    rd_head[`MAR_H_TAG] = {rob_next_handle, rd_entry_reg};
    rd_head[`MAR_H_RID] = rd_rid_reg;
    rd_head[`MAR_H_TYPE] = `MAR_PKT_RD_REQ;
    rd_head[`MAR_H_PKT_NUM] = head_pkt_num;
    rd_head[`MAR_H_SRC_Y] = node_y;
    rd_head[`MAR_H_LANE] = rd_lane_reg;
    rd_head[`MAR_H_AXI_ID] = rd_id_reg;
    rd_head[`MAR_H_ADDR] = rd_addr_reg;
    rd_head[`MAR_H_LEN] = rd_len_reg;
    rd_head[`MAR_H_SIZE] = rd_size_reg;
    rd_head[`MAR_H_BURST] = rd_piece_burst;
    rd_head[`MAR_H_LOCK] = rd_lock_reg;
    rd_head[`MAR_H_CACHE] = rd_cache_reg;
    rd_head[`MAR_H_PROT] = rd_prot_reg;
    rd_head[`MAR_H_QOS] = rd_qos_reg;
    rd_head[`MAR_H_REGION] = rd_region_reg;
  end

  assign rd_head_lane = rd_lane_reg;
  assign rd_dst_x = rd_dst_x_reg;
  assign rd_dst_y = rd_dst_y_reg;
  assign rd_node = rd_node_reg;
  assign qos_ar_qos = rd_qos_reg;
  assign rd_charge_flits = rd_flits_reg;

  // Reserve reorder slots with the read, none for a decode error as no data comes back
  assign rd_want_slots = (rd_active_reg && !tile_isolated) ? rd_slots_reg : {`MAR_FLITS_W{1'b0}};
  assign rd_issue_slots = rd_slots_reg;
  assign rd_issue_rid = rd_rid_reg;
  assign rd_issue_id = rd_id_reg;
  assign rd_issue_entry = rd_entry_reg;
  assign rd_issue_addr = rd_addr_reg[WINDOW_W-1:0];
  assign rd_issue_len = rd_len_reg;
  assign rd_issue_size = rd_size_reg;
  assign rd_issue_fixed = rd_burst_reg == `MAR_BURST_FIXED;
  assign rd_issue_last = rd_last_reg;

  assign busy = ar_busy || rd_active_reg || rd_table_busy;

endmodule

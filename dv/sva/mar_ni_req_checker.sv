// Request side checker

`include "mar_defs.vh"

module mar_ni_req_checker (
    input logic clk,
    input logic rst_n,
    input logic tile_isolated,
    input logic cfg_pending,
    input logic [`MAR_MODE_W-1:0] cfg_mode,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic s_axi_awready,
    input logic s_axi_arready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic pack_last_beat,
    input logic [`MAR_LANES-1:0] m_flit_valid,
    input logic [`MAR_LANES-1:0] m_flit_ready,
    input logic [`MAR_LANES-1:0] m_flit_head,
    input logic [`MAR_LANES-1:0] m_flit_tail,
    input logic [`MAR_LANES*`MAR_FLIT_W-1:0] m_flit_data,
    input logic [`MAR_LANES*`MAR_CREDIT_W-1:0] m_flit_credit,
    input logic m_b_valid,
    input logic m_b_ready,
    input logic [`MAR_AXI_ID_W-1:0] m_b_id,
    input logic [`MAR_RESP_W-1:0] m_b_resp,
    input logic rd_send,
    input logic wr_send,
    input logic wr_drop,
    input logic rd_head_lane,
    input logic wr_lane,
    input logic [`MAR_LANES-1:0] wr_open,
    input logic [`MAR_LANES-1:0] wr_choice,
    input logic wr_record_lane,
    input logic [`MAR_LANES-1:0] lane_boundary,
    input logic [`MAR_LANES-1:0] lane_drain,
    input logic rd_admit,
    input logic rd_admit_allowed,
    input logic ar_valid,
    input logic [`MAR_ADDR_W-1:0] ar_addr,
    input logic [`MAR_LEN_W-1:0] ar_len,
    input logic [`MAR_SIZE_W-1:0] ar_size,
    input logic [`MAR_BURST_W-1:0] ar_burst,
    input logic [$clog2(`MAR_PKT_BYTES)-1:0] ar_wrap,
    input logic [`MAR_LEN_W-1:0] ar_piece_len,
    input logic [`MAR_FLITS_W-1:0] ar_piece_flits,
    input logic ar_piece_last,
    input logic [`MAR_ADDR_W-1:0] ar_after_addr,
    input logic [`MAR_LEN_W:0] ar_after_left,
    input logic wr_admit,
    input logic wr_admit_allowed,
    input logic rd_issue_valid,
    input logic [`MAR_FLITS_W-1:0] rd_issue_slots,
    input logic [`MAR_FLITS_W-1:0] rob_slot_run,
    input logic rob_handle_ready,
    input logic rd_issue_decerr,
    input logic data_push,
    input logic data_room,
    input logic packet_push,
    input logic packet_room,
    input logic [`MAR_LANES-1:0] data_pop,
    input logic [`MAR_LANES-1:0] data_valid,
    input logic [`MAR_LANES-1:0] ahead_push,
    input logic [`MAR_LANES-1:0] ahead_room,
    input logic bank_write,
    input logic bank_read,
    input logic bank_write_odd,
    input logic bank_read_odd,
    input logic strobe_collide,
    input logic [5:0] buffer_stored0,
    input logic [5:0] buffer_level0,
    input logic [5:0] buffer_stored1,
    input logic [5:0] buffer_level1,
    input logic rd_free_now,
    input logic rd_free_active,
    input logic wr_free_now,
    input logic wr_free_active,
    input logic b_push,
    input logic b_room,
    input logic rd_group_free,
    input logic rd_group_held,
    input logic wr_group_free,
    input logic wr_group_held,
    input logic rd_log_collide,
    input logic wr_log_collide,
    input logic rd_group_start,
    input logic [`MAR_NODE_W-1:0] rd_group_node,
    input logic rd_group_path,
    input logic wr_group_start,
    input logic [`MAR_NODE_W-1:0] wr_group_node,
    input logic wr_group_path
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [`MAR_LANES-1:0] open_reg;
  logic [`MAR_LANES-1:0] credit_seen;

  // Track the packet open on each lane of the injection link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
    end else begin
      for (int lane = 0; lane < `MAR_LANES; lane++) begin
        if (m_flit_valid[lane] && m_flit_ready[lane]) open_reg[lane] <= !m_flit_tail[lane];
      end
    end
  end

  for (genvar lane = 0; lane < `MAR_LANES; lane++) begin : g_lane
    wire [`MAR_FLIT_W-1:0] data = m_flit_data[lane*`MAR_FLIT_W+:`MAR_FLIT_W];

    assign credit_seen[lane] = m_flit_credit[lane*`MAR_CREDIT_W+:`MAR_CREDIT_W] != '0;

    // Injection handshake and wormhole order, per lane
    a_flit_hold :
    assert property (m_flit_valid[lane] && !m_flit_ready[lane] |=> m_flit_valid[lane] && $stable(
        m_flit_data[lane*`MAR_FLIT_W+:`MAR_FLIT_W]
    ) && $stable(
        m_flit_head[lane]
    ) && $stable(
        m_flit_tail[lane]
    ))
    else $error("request flit on lane %0d changed before it was taken", lane);

    a_head_after_tail :
    assert property (m_flit_valid[lane] && !open_reg[lane] |-> m_flit_head[lane])
    else $error("data flit outside a packet on lane %0d", lane);

    a_packet_contiguous :
    assert property (m_flit_valid[lane] && open_reg[lane] |-> !m_flit_head[lane])
    else $error("packet on lane %0d interrupted by a head", lane);

    a_head_lane :
    assert property (m_flit_valid[lane] && m_flit_head[lane] |-> data[`MAR_H_LANE] == lane)
    else $error("head with LANE %0d offered on lane %0d", data[`MAR_H_LANE], lane);

    a_header_upper_zero :
    assert property (m_flit_valid[lane] && m_flit_head[lane] |-> data[`MAR_DATA_W-1:`MAR_H_USED_W] == '0)
    else $error("header bits above the used fields are set");

    a_head_router_fields :
    assert property (m_flit_valid[lane] && m_flit_head[lane] |-> data[`MAR_RT_STRICT] &&
        data[`MAR_RT_HEADER] && data[`MAR_RT_TIME] == '0 && data[`MAR_RT_SRC_X] == node_x &&
        data[`MAR_H_SRC_Y] == node_y && data[`MAR_RT_MODE] == cfg_mode)
    else $error("request head on lane %0d with router fields %h", lane, data[`MAR_F_STRB]);

    a_head_path_mode :
    assert property (m_flit_valid[lane] && m_flit_head[lane] && cfg_mode != `MAR_MODE_DP |->
        !data[`MAR_RT_PATH])
    else $error("PATH 1 outside dual-path mode on lane %0d", lane);

    // A flit is taken only with a credit
    a_taken_with_credit :
    assert property (m_flit_valid[lane] && m_flit_ready[lane] |-> credit_seen[lane])
    else $error("request flit on lane %0d taken without a credit", lane);

    // A lane inside a packet offers its next buffered flit whatever the other lane does
    a_lane_independent :
    assert property (!lane_boundary[lane] && !lane_drain[lane] && data_valid[lane] &&
        (!m_flit_valid[lane] || m_flit_ready[lane]) |=> m_flit_valid[lane] && !m_flit_head[lane])
    else $error("lane %0d held a buffered data flit back", lane);

    // Heads wait for the lane's packet to end
    a_head_at_boundary :
    assert property ((rd_send && rd_head_lane == lane || wr_send && wr_lane == lane) |-> lane_boundary[lane])
    else $error("head sent on lane %0d inside a packet", lane);
  end

  a_one_packet :
  assert property (!(rd_send && wr_send) && !(wr_send && wr_drop))
  else $error("two packets issued in one cycle");

  a_write_lane :
  assert property (wr_send || wr_drop |-> wr_record_lane == wr_lane)
  else $error("write record taken from the queue of the other lane");

  // Offer the head of a lane that holds a write packet whenever one does
  a_write_lane_open :
  assert property ((|wr_open) |-> wr_open[wr_lane])
  else $error("write head offered from lane %0d, which holds no packet", wr_lane);

  // Alternate the write lanes while both offer a head
  logic contested_seen;
  logic contested_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contested_seen <= 1'b0;
    end else if ((wr_send || wr_drop) && (&wr_choice)) begin
      contested_seen <= 1'b1;
      contested_lane <= wr_lane;
    end
  end

  a_write_lanes_alternate :
  assert property ((wr_send || wr_drop) && (&wr_choice) && contested_seen |-> wr_lane != contested_lane)
  else $error("write heads went to lane %0d twice in a row while both lanes offered one", wr_lane);

  // Count group starts per direction and destination
  // The counts advance in every mode, so a dual-path group after a mode change still takes
  // the parity of every start since reset.
  logic [(1 << `MAR_NODE_W)-1:0] rd_started_parity;
  logic [(1 << `MAR_NODE_W)-1:0] wr_started_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_started_parity <= '0;
      wr_started_parity <= '0;
    end else begin
      if (rd_group_start) begin
        rd_started_parity[rd_group_node] <= !rd_started_parity[rd_group_node];
      end
      if (wr_group_start) begin
        wr_started_parity[wr_group_node] <= !wr_started_parity[wr_group_node];
      end
    end
  end

  a_rd_group_path_parity :
  assert property (rd_group_start |->
      rd_group_path == (cfg_mode == `MAR_MODE_DP && rd_started_parity[rd_group_node]))
  else $error("read group toward node %0d took PATH %0d against its direction's count", rd_group_node,
              rd_group_path);

  a_wr_group_path_parity :
  assert property (wr_group_start |->
      wr_group_path == (cfg_mode == `MAR_MODE_DP && wr_started_parity[wr_group_node]))
  else $error("write group toward node %0d took PATH %0d against its direction's count", wr_group_node,
              wr_group_path);

  // B holds until taken
  a_b_hold :
  assert property (disable iff (!rst_n || tile_isolated)
      m_b_valid && !m_b_ready |=> m_b_valid && $stable(
      m_b_id
  ) && $stable(
      m_b_resp
  ))
  else $error("B changed before it was taken");

  // Acceptance
  a_pending_stops_accept :
  assert property (cfg_pending |-> !s_axi_awready && !s_axi_arready)
  else $error("request accepted while a change is pending");

  a_isolated_stops_accept :
  assert property (tile_isolated |-> !s_axi_awready && !s_axi_arready && !s_axi_wready)
  else $error("request accepted while isolated");

  a_wlast :
  assert property (s_axi_wvalid && s_axi_wready |-> s_axi_wlast == pack_last_beat)
  else $error("WLAST does not match the burst length");

  // Tables and buffers
  a_rd_admit :
  assert property (rd_admit |-> rd_admit_allowed)
  else $error("read admitted without a free entry");

  // Cut the staged AR again, to check the first piece staged with it
  logic [`MAR_LEN_W:0] ar_left;
  logic [`MAR_LEN_W:0] ar_beats;
  logic [`MAR_LEN_W-1:0] ar_cut_len;
  logic [`MAR_FLITS_W-1:0] ar_cut_flits;
  logic [`MAR_ADDR_W-1:0] ar_cut_next;
  logic ar_cut_last;

  assign ar_left = {1'b0, ar_len} + 1'b1;

  mar_ni_req_split u_ar_cut (
      .addr(ar_addr),
      .left(ar_left),
      .size(ar_size),
      .burst(ar_burst),
      .wrap_mask(ar_wrap),
      .beats(ar_beats),
      .len(ar_cut_len),
      .flits(ar_cut_flits),
      .next_addr(ar_cut_next),
      .last(ar_cut_last)
  );

  a_ar_first_piece :
  assert property (ar_valid |-> ar_piece_len == ar_cut_len && ar_piece_flits == ar_cut_flits &&
      ar_piece_last == ar_cut_last && ar_after_addr == ar_cut_next && ar_after_left == ar_left - ar_beats)
  else $error("first piece staged with the AR differs from the AR's own split");

  a_wr_admit :
  assert property (wr_admit |-> wr_admit_allowed)
  else $error("write admitted without a free entry");

  a_rd_free_once :
  assert property (rd_free_now |-> rd_free_active)
  else $error("read entry freed twice");

  a_wr_free_once :
  assert property (wr_free_now |-> wr_free_active)
  else $error("write entry freed twice");

  a_rd_group_count :
  assert property (rd_group_free |-> rd_group_held)
  else $error("read group count underflow");

  a_wr_group_count :
  assert property (wr_group_free |-> wr_group_held)
  else $error("write group count underflow");

  a_admit_after_isolation :
  assert property (rd_admit || wr_admit |-> !$past(tile_isolated))
  else $error("request admitted a cycle after isolation was seen");

  // A register-file read of the row written in the same cycle returns the old row
  a_rd_log_collide :
  assert property (!rd_log_collide)
  else $error("read entry record read in the cycle it is written");

  a_wr_log_collide :
  assert property (!wr_log_collide)
  else $error("write entry record read in the cycle it is written");

  a_b_order_overflow :
  assert property (b_push |-> b_room)
  else $error("B order queue overflow");

  a_rob_room :
  assert property (rd_issue_valid |-> rob_handle_ready && (rob_slot_run >= rd_issue_slots) &&
      ((rd_issue_slots == 0) == rd_issue_decerr))
  else $error("read issued without reorder slots, or a decode error with slots");

  a_data_overflow :
  assert property (data_push |-> data_room)
  else $error("write data buffer overflow");

  a_packet_overflow :
  assert property (packet_push |-> packet_room)
  else $error("write packet queue overflow");

  a_data_underflow :
  assert property ((data_pop & ~data_valid) == '0)
  else $error("write data buffer underflow");

  a_ahead_overflow :
  assert property ((ahead_push & ~ahead_room) == '0)
  else $error("write data read ahead without room");

  a_buffer_bank_conflict :
  assert property (bank_write && bank_read |-> bank_write_odd != bank_read_odd)
  else $error("write data bank written and read in one cycle");

  // A strobe read in the cycle its row is written would return the old strobes
  a_strobe_collide :
  assert property (!strobe_collide)
  else $error("write strobe row read in the cycle it is written");

  a_buffer_level :
  assert property ((buffer_stored0 <= buffer_level0) && (buffer_level0 <= 32) &&
      (buffer_stored1 <= buffer_level1) && (buffer_level1 <= 32))
  else $error("write data buffer count out of range");

endmodule

bind mar_ni_req mar_ni_req_checker u_req_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tile_isolated(tile_isolated),
    .cfg_pending(cfg_pending),
    .cfg_mode(cfg_mode),
    .node_x(node_x),
    .node_y(node_y),
    .s_axi_awready(s_axi_awready),
    .s_axi_arready(s_axi_arready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wlast(s_axi_wlast),
    .pack_last_beat(u_wr.u_pack.last_beat && u_wr.u_pack.record_reg[u_wr.R_LAST]),
    .m_flit_valid(m_flit_valid),
    .m_flit_ready(m_flit_ready),
    .m_flit_head(m_flit_head),
    .m_flit_tail(m_flit_tail),
    .m_flit_data(m_flit_data),
    .m_flit_credit(m_flit_credit),
    .m_b_valid(m_b_valid),
    .m_b_ready(m_b_ready),
    .m_b_id(m_b_id),
    .m_b_resp(m_b_resp),
    .rd_send(rd_send),
    .wr_send(wr_send),
    .wr_drop(wr_drop),
    .rd_head_lane(rd_head_lane),
    .wr_lane(wr_lane),
    .wr_open(wr_open),
    .wr_choice(wr_choice),
    .wr_record_lane(pkt_lane),
    .lane_boundary(boundary),
    .lane_drain(drain_reg),
    .rd_admit(u_rd.rd_admit),
    .rd_admit_allowed(u_rd.rd_admit_allowed),
    .ar_valid(u_rd.ar_valid),
    .ar_addr(u_rd.ar_addr),
    .ar_len(u_rd.ar_len),
    .ar_size(u_rd.ar_size),
    .ar_burst(u_rd.ar_burst),
    .ar_wrap(u_rd.ar_wrap),
    .ar_piece_len(u_rd.ar_piece_len),
    .ar_piece_flits(u_rd.ar_flits),
    .ar_piece_last(u_rd.ar_last),
    .ar_after_addr(u_rd.ar_after_addr),
    .ar_after_left(u_rd.ar_after_left),
    .wr_admit(u_wr.wr_admit),
    .wr_admit_allowed(u_wr.wr_admit_allowed),
    .rd_issue_valid(rd_issue_valid),
    .rd_issue_slots(rd_issue_slots),
    .rob_slot_run(rob_slot_run),
    .rob_handle_ready(rob_handle_ready),
    .rd_issue_decerr(u_rd.rd_decerr_reg),
    .data_push(u_wr.u_pack.flit_push),
    .data_room(u_wr.u_pack.data_ready),
    .packet_push(u_wr.u_pack.pkt_push),
    .packet_room(u_wr.u_pack.pkt_ready[u_wr.u_pack.lane_reg]),
    .data_pop(data_ready),
    .data_valid(data_valid),
    .ahead_push(u_wr.u_pack.u_buffer.fetching | u_wr.u_pack.u_buffer.bypass),
    .ahead_room(u_wr.u_pack.u_buffer.ahead_ready),
    .bank_write(u_wr.u_pack.u_buffer.ram_write),
    .bank_read(u_wr.u_pack.u_buffer.ram_read),
    .bank_write_odd(u_wr.u_pack.u_buffer.write_bank),
    .bank_read_odd(u_wr.u_pack.u_buffer.read_bank),
    .strobe_collide(u_wr.u_pack.u_buffer.store && u_wr.u_pack.u_buffer.ram_read &&
                    (u_wr.u_pack.u_buffer.store_bank == u_wr.u_pack.u_buffer.read_bank) &&
                    (u_wr.u_pack.u_buffer.store_strb_row == u_wr.u_pack.u_buffer.read_strb_row)),
    .buffer_stored0(6'(u_wr.u_pack.u_buffer.stored_reg[0])),
    .buffer_level0(u_wr.u_pack.u_buffer.level_reg[0]),
    .buffer_stored1(6'(u_wr.u_pack.u_buffer.stored_reg[1])),
    .buffer_level1(u_wr.u_pack.u_buffer.level_reg[1]),
    .rd_free_now(u_rd.u_rd_table.free_now),
    .rd_free_active(u_rd.u_rd_table.active_reg[u_rd.u_rd_table.free_index]),
    .wr_free_now(u_wr.u_wr_table.free_now),
    .wr_free_active(u_wr.u_wr_table.active_reg[u_wr.u_wr_table.free_index]),
    .b_push(u_wr.u_wr_table.b_push),
    .b_room(u_wr.u_wr_table.b_ready),
    .rd_group_free(u_rd.u_rd_table.free_now),
    .rd_group_held(u_rd.u_rd_table.u_group.valid_reg[u_rd.u_rd_table.retire_rid] &&
                   (u_rd.u_rd_table.u_group.count_reg[u_rd.u_rd_table.retire_rid] != 0)),
    .wr_group_free(u_wr.u_wr_table.free_now),
    .wr_group_held(u_wr.u_wr_table.u_group.valid_reg[u_wr.u_wr_table.retire_rid] &&
                   (u_wr.u_wr_table.u_group.count_reg[u_wr.u_wr_table.retire_rid] != 0)),
    .rd_log_collide(u_rd.u_rd_table.admit_valid && u_rd.u_rd_table.land_valid &&
                    (u_rd.u_rd_table.free_entry == u_rd.u_rd_table.land_entry)),
    .wr_log_collide(u_wr.u_wr_table.admit_valid && u_wr.u_wr_table.land_valid &&
                    (u_wr.u_wr_table.free_entry == u_wr.u_wr_table.land_entry)),
    .rd_group_start(rd_group_start),
    .rd_group_node(rd_group_node),
    .rd_group_path(rd_group_path),
    .wr_group_start(wr_group_start),
    .wr_group_node(wr_group_node),
    .wr_group_path(wr_group_path)
);

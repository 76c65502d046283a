// Request side checker

`include "mar_defs.vh"

module mar_ni_req_checker (
    input logic clk,
    input logic rst_n,
    input logic tile_isolated,
    input logic cfg_pending,
    input logic s_axi_awready,
    input logic s_axi_arready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic pack_last_beat,
    input logic m_flit_valid,
    input logic m_flit_ready,
    input logic m_flit_lane,
    input logic m_flit_head,
    input logic m_flit_tail,
    input logic [`MAR_FLIT_W-1:0] m_flit_data,
    input logic m_b_valid,
    input logic m_b_ready,
    input logic [`MAR_AXI_ID_W-1:0] m_b_id,
    input logic [`MAR_RESP_W-1:0] m_b_resp,
    input logic rd_send,
    input logic wr_send,
    input logic rd_admit,
    input logic rd_admit_allowed,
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
    input logic data_pop,
    input logic data_valid,
    input logic ahead_push,
    input logic ahead_room,
    input logic bank_write,
    input logic bank_read,
    input logic bank_write_odd,
    input logic bank_read_odd,
    input logic [5:0] buffer_stored,
    input logic [5:0] buffer_level,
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
    input logic wr_log_collide
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic open_reg;
  logic open_lane_reg;

  // Track the packet open on the injection link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      open_lane_reg <= 1'b0;
    end else if (m_flit_valid && m_flit_ready) begin
      open_reg <= !m_flit_tail;
      open_lane_reg <= m_flit_lane;
    end
  end

  // Injection handshake and wormhole order
  a_flit_hold :
  assert property (m_flit_valid && !m_flit_ready |=> m_flit_valid && $stable(
      m_flit_data
  ) && $stable(
      m_flit_head
  ) && $stable(
      m_flit_tail
  ) && $stable(
      m_flit_lane
  ))
  else $error("request flit changed before it was taken");

  a_head_after_tail :
  assert property (m_flit_valid && !open_reg |-> m_flit_head)
  else $error("data flit outside a packet");

  a_packet_contiguous :
  assert property (m_flit_valid && open_reg |-> !m_flit_head && (m_flit_lane == open_lane_reg))
  else $error("packet interrupted on the injection link");

  a_head_upper_zero :
  assert property (m_flit_valid && m_flit_head |-> m_flit_data[`MAR_FLIT_W-1:`MAR_H_USED_W] == '0)
  else $error("head bits above the used fields are set");

  a_head_strict :
  assert property (m_flit_valid && m_flit_head |-> m_flit_data[`MAR_H_STRICT])
  else $error("request head not strict");

  a_one_packet :
  assert property (!(rd_send && wr_send))
  else $error("two packets issued in one cycle");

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
  assert property (data_pop |-> data_valid)
  else $error("write data buffer underflow");

  a_ahead_overflow :
  assert property (ahead_push |-> ahead_room)
  else $error("write data read ahead without room");

  a_buffer_bank_conflict :
  assert property (bank_write && bank_read |-> bank_write_odd != bank_read_odd)
  else $error("write data bank written and read in one cycle");

  a_buffer_level :
  assert property ((buffer_stored <= buffer_level) && (buffer_level <= 32))
  else $error("write data buffer count out of range");

endmodule

bind mar_ni_req mar_ni_req_checker u_req_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tile_isolated(tile_isolated),
    .cfg_pending(cfg_pending),
    .s_axi_awready(s_axi_awready),
    .s_axi_arready(s_axi_arready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wlast(s_axi_wlast),
    .pack_last_beat(u_wr.u_pack.last_beat && u_wr.u_pack.record_reg[u_wr.R_LAST]),
    .m_flit_valid(m_flit_valid),
    .m_flit_ready(m_flit_ready),
    .m_flit_lane(m_flit_lane),
    .m_flit_head(m_flit_head),
    .m_flit_tail(m_flit_tail),
    .m_flit_data(m_flit_data),
    .m_b_valid(m_b_valid),
    .m_b_ready(m_b_ready),
    .m_b_id(m_b_id),
    .m_b_resp(m_b_resp),
    .rd_send(rd_send),
    .wr_send(wr_send),
    .rd_admit(u_rd.rd_admit),
    .rd_admit_allowed(u_rd.rd_admit_allowed),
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
    .packet_room(u_wr.u_pack.pkt_ready),
    .data_pop(data_ready),
    .data_valid(data_valid),
    .ahead_push(u_wr.u_pack.u_buffer.fetch_reg || u_wr.u_pack.u_buffer.bypass),
    .ahead_room(u_wr.u_pack.u_buffer.ahead_ready),
    .bank_write(u_wr.u_pack.u_buffer.ram_write),
    .bank_read(u_wr.u_pack.u_buffer.ram_read),
    .bank_write_odd(u_wr.u_pack.u_buffer.write_bank),
    .bank_read_odd(u_wr.u_pack.u_buffer.read_ptr_reg[0]),
    .buffer_stored(6'(u_wr.u_pack.u_buffer.stored_reg)),
    .buffer_level(u_wr.u_pack.u_buffer.level_reg),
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
                    (u_wr.u_wr_table.free_entry == u_wr.u_wr_table.land_entry))
);

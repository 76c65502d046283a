// Target side checker

`include "mar_defs.vh"

module mar_ni_tgt_checker #(
    parameter int READ_PACKETS = 4,
    localparam int READ_SLOT_W = (READ_PACKETS > 1) ? $clog2(READ_PACKETS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic tile_isolated,
    input logic memory_clear,
    input logic request_accept,
    input logic request_write,
    input logic request_generated,
    input logic [`MAR_FLIT_W-1:0] request_head,
    input logic [READ_PACKETS-1:0] rtab_memory,
    input logic [READ_PACKETS-1:0] rtab_hit,
    input logic [`MAR_RESP_W-1:0] rtab_r_resp,
    input logic rtab_r_last,
    input logic [`MAR_RESP_W-1:0] rtab_resp[READ_PACKETS],
    input logic [15:0] wtab_memory,
    input logic store_queued,
    input logic ar_queued,
    input logic aw_queued,
    input logic s_flit_valid,
    input logic s_flit_lane,
    input logic s_credit_valid,
    input logic s_credit_lane,
    input logic m_flit_valid,
    input logic m_flit_lane,
    input logic m_flit_head,
    input logic m_flit_tail,
    input logic [`MAR_FLIT_W-1:0] m_flit_data,
    input logic m_flit_ready,
    input logic [1:0] m_flit_credit,
    input logic [`MAR_M_ID_W-1:0] m_axi_awid,
    input logic [`MAR_ADDR_W-1:0] m_axi_awaddr,
    input logic [`MAR_LEN_W-1:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`MAR_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`MAR_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bready,
    input logic [`MAR_M_ID_W-1:0] m_axi_arid,
    input logic [`MAR_ADDR_W-1:0] m_axi_araddr,
    input logic [`MAR_LEN_W-1:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rready,
    input logic [1:0] lane_push,
    input logic [1:0] lane_ready,
    input logic [1:0] lane_valid,
    input logic [1:0] lane_pop,
    input logic [1:0] lane_owed,
    input logic ar_push,
    input logic ar_ready,
    input logic aw_push,
    input logic aw_ready,
    input logic rtab_hit_any,
    input logic rtab_r_valid,
    input logic [READ_PACKETS-1:0] rtab_valid,
    input logic wtab_hit_any,
    input logic wtab_b_valid,
    input logic [15:0] wtab_valid,
    input logic [3:0] wtab_reserved0,
    input logic [3:0] wtab_reserved1,
    input logic [1:0] lane_out_valid,
    input logic [7:0] store_used,
    input logic store_write,
    input logic store_slot_filled,
    input logic store_write_bank,
    input logic store_read,
    input logic store_read_bank,
    input logic store_prefetch_push,
    input logic store_prefetch_ready,
    input logic rtab_word_write,
    input logic rtab_write_bank,
    input logic rtab_read,
    input logic rtab_read_bank,
    input logic [1:0] rtab_out_push,
    input logic [1:0] rtab_out_ready,
    input logic [1:0] eject_front_push,
    input logic [1:0] eject_front_ready,
    input logic [1:0] eject_front_level0,
    input logic [1:0] eject_front_level1,
    input logic [`MAR_CREDIT_W-1:0] eject_stored0,
    input logic [`MAR_CREDIT_W-1:0] eject_stored1,
    input logic [1:0] eject_fetching,
    input logic eject_write,
    input logic [4:0] eject_write_row,
    input logic eject_read,
    input logic [4:0] eject_read_row,
    input logic wtab_alloc,
    input logic [3:0] wtab_alloc_slot,
    input logic wtab_fetch,
    input logic [3:0] wtab_fetch_slot,
    input logic wtab_fetch_queued,
    input logic [1:0] wtab_fetching,
    input logic [1:0] wtab_out_ready,
    input logic rtab_alloc,
    input logic [READ_SLOT_W-1:0] rtab_alloc_slot,
    input logic rtab_release,
    input logic [READ_SLOT_W-1:0] rtab_release_slot
);

  // Start checking after the first reset, because the reset synchronizer
  // leaves random state on the first clock edge of a simulation
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // Count flits held per ejection lane
  int held[2];
  int lane_flits[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held[0] <= 0;
      held[1] <= 0;
      lane_flits[0] <= 0;
      lane_flits[1] <= 0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        lane_flits[lane] <= lane_flits[lane] + int'(lane_push[lane]) - int'(lane_pop[lane]);
        held[lane] <= held[lane] + int'(s_flit_valid && s_flit_lane == lane[0]) -
            int'(s_credit_valid && s_credit_lane == lane[0]);
      end
    end
  end

  // Ejection buffers and credits
  a_lane_no_overflow :
  assert property (@(posedge clk) disable iff (!checking) (lane_push & ~lane_ready) == 2'b00)
  else $error("request flit pushed into a full ejection lane");

  a_lane_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) (lane_pop & ~lane_valid) == 2'b00)
  else $error("ejection lane popped while empty");

  // Ejection lanes on the register file
  a_eject_front :
  assert property (@(posedge clk) disable iff (!checking) (eject_front_push & ~eject_front_ready) == 2'b00)
  else $error("ejection front pushed while full");

  a_eject_row :
  assert property (@(posedge clk) disable iff (!checking)
      eject_write && eject_read |-> eject_write_row != eject_read_row)
  else $error("ejection row %0d written and read in one cycle", eject_write_row);

  a_eject_held :
  assert property (@(posedge clk) disable iff (!checking)
      int'(eject_stored0) + int'(eject_front_level0) + int'(eject_fetching[0]) == lane_flits[0] &&
      int'(eject_stored1) + int'(eject_front_level1) + int'(eject_fetching[1]) == lane_flits[1])
  else $error("ejection lanes hold %0d and %0d flits, %0d and %0d were pushed and not popped",
              int'(eject_stored0) + int'(eject_front_level0) + int'(eject_fetching[0]),
              int'(eject_stored1) + int'(eject_front_level1) + int'(eject_fetching[1]), lane_flits[0], lane_flits[1]);

  a_held_range :
  assert property (@(posedge clk) disable iff (!checking)
      held[0] >= 0 && held[0] <= `MAR_VC_DEPTH && held[1] >= 0 && held[1] <= `MAR_VC_DEPTH)
  else $error("ejection credits out of range: %0d %0d", held[0], held[1]);

  // AXI request channels hold until accepted, unless the tile is isolated
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!checking || tile_isolated)
      m_axi_arvalid && !m_axi_arready |=> tile_isolated ||
      (m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  )))
  else $error("AR changed before it was accepted");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!checking || tile_isolated)
      m_axi_awvalid && !m_axi_awready |=> tile_isolated ||
      (m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  )))
  else $error("AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!checking || tile_isolated)
      m_axi_wvalid && !m_axi_wready |=> tile_isolated ||
      (m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  )))
  else $error("W changed before it was accepted");

  a_responses_always_taken :
  assert property (@(posedge clk) disable iff (!checking) m_axi_rready && m_axi_bready)
  else $error("RREADY or BREADY low");

  a_no_axi_while_isolated :
  assert property (@(posedge clk) disable iff (!checking)
      tile_isolated |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("m_axi request presented while the tile is isolated");

  // Internal queues and tables
  a_ar_queue :
  assert property (@(posedge clk) disable iff (!checking) ar_push |-> ar_ready)
  else $error("AR queue overflow");

  a_aw_queue :
  assert property (@(posedge clk) disable iff (!checking) aw_push |-> aw_ready)
  else $error("AW queue overflow");

  a_r_matched :
  assert property (@(posedge clk) disable iff (!checking) rtab_r_valid && !tile_isolated |-> rtab_hit_any)
  else $error("R beat with no outstanding read of its ID");

  a_b_matched :
  assert property (@(posedge clk) disable iff (!checking) wtab_b_valid && !tile_isolated |-> wtab_hit_any)
  else $error("B with no outstanding write of its ID");

  a_write_reserve :
  assert property (@(posedge clk) disable iff (!checking) wtab_reserved0 <= 4'd8 && wtab_reserved1 <= 4'd8)
  else $error("write response space over-reserved");

  a_write_fetch :
  assert property (@(posedge clk) disable iff (!checking) wtab_fetch |-> wtab_fetch_queued)
  else $error("write response head %0d read from an entry not released", wtab_fetch_slot);

  a_write_out :
  assert property (@(posedge clk) disable iff (!checking) (wtab_fetching & ~wtab_out_ready) == 2'b00)
  else $error("write response lane queue overflow");

  a_write_head_row :
  assert property (@(posedge clk) disable iff (!checking)
      wtab_alloc && wtab_fetch |-> wtab_alloc_slot != wtab_fetch_slot)
  else $error("write response head %0d written and read in one cycle", wtab_alloc_slot);

  a_read_head_row :
  assert property (@(posedge clk) disable iff (!checking)
      rtab_alloc && rtab_release |-> rtab_alloc_slot != rtab_release_slot)
  else $error("read response head %0d written and read in one cycle", rtab_alloc_slot);

  // Write data store
  a_store_bound :
  assert property (@(posedge clk) disable iff (!checking) store_used <= 8'd128)
  else $error("write data store over-allocated: %0d slots", store_used);

  a_store_slot_free :
  assert property (@(posedge clk) disable iff (!checking) store_write |-> !store_slot_filled)
  else $error("write data stored over a flit not yet sent");

  a_store_bank :
  assert property (@(posedge clk) disable iff (!checking)
      !(store_write && store_read && store_write_bank == store_read_bank))
  else $error("write data store bank written and read in one cycle");

  a_store_prefetch :
  assert property (@(posedge clk) disable iff (!checking) store_prefetch_push |-> store_prefetch_ready)
  else $error("write data prefetch overflow");

  // Read response buffer
  a_read_bank :
  assert property (@(posedge clk) disable iff (!checking)
      !(rtab_word_write && rtab_read && rtab_write_bank == rtab_read_bank))
  else $error("read response bank written and read in one cycle");

  a_read_out :
  assert property (@(posedge clk) disable iff (!checking) (rtab_out_push & ~rtab_out_ready) == 2'b00)
  else $error("read response lane queue overflow");

  // Follow the response packets per lane
  logic [1:0] in_packet;
  logic [1:0] order_next;
  int data_left[2];
  logic sent;
  logic [`MAR_STRB_W-1:0] sent_strobe;
  logic sent_header;
  logic [`MAR_TYPE_W-1:0] sent_type;
  logic [`MAR_RESP_W-1:0] sent_resp;
  logic [`MAR_FLITS_W-1:0] sent_flits;
  logic sent_error;
  logic [`MAR_TYPE_W-1:0] order_type;
  logic [`MAR_RESP_W-1:0] order_resp;
  logic [`MAR_FLITS_W-1:0] order_flits;

  assign sent = m_flit_valid && m_flit_ready;
  assign sent_strobe = m_flit_data[`MAR_F_STRB];
  assign sent_header = m_flit_data[`MAR_RT_HEADER];
  assign sent_type = m_flit_data[`MAR_H_TYPE];
  assign sent_resp = m_flit_data[`MAR_H_RESP];
  assign sent_flits = m_flit_data[`MAR_H_FLITS];
  assign sent_error = sent_resp == `MAR_RESP_SLVERR || sent_resp == `MAR_RESP_DECERR;
  assign order_type = sent_strobe[`MAR_H_TYPE];
  assign order_resp = sent_strobe[`MAR_H_RESP];
  assign order_flits = sent_strobe[`MAR_H_FLITS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 2'b00;
      order_next <= 2'b00;
      data_left[0] <= 0;
      data_left[1] <= 0;
    end else if (sent) begin
      in_packet[m_flit_lane] <= !m_flit_tail;
      order_next[m_flit_lane] <= m_flit_head && !sent_header;
      if (m_flit_head) begin
        data_left[m_flit_lane] <= !sent_header ? 1 :
            (sent_type == `MAR_PKT_RD_RSP && !sent_error) ? int'(sent_flits) : 0;
      end else if (order_next[m_flit_lane]) begin
        data_left[m_flit_lane] <= int'(order_flits) - 2;
      end else begin
        data_left[m_flit_lane] <= data_left[m_flit_lane] - 1;
      end
    end
  end

  a_packet_contiguous :
  assert property (@(posedge clk) disable iff (!checking) m_flit_valid |-> m_flit_head == !in_packet[m_flit_lane])
  else $error("response flit out of packet order");

  a_response_head :
  assert property (@(posedge clk) disable iff (!checking)
      m_flit_valid && m_flit_head && sent_header |->
      (sent_type == `MAR_PKT_WR_RSP && m_flit_tail && sent_flits == '0) ||
      (sent_type == `MAR_PKT_RD_RSP && sent_error && m_flit_tail) ||
      (sent_type == `MAR_PKT_RD_RSP && !sent_error && sent_flits == `MAR_FLITS_W'(1) && !m_flit_tail))
  else $error("response head flit of type %0d, RESP %0d, FLITS %0d and tail %0b", sent_type, sent_resp,
              sent_flits, m_flit_tail);

  a_headless_first :
  assert property (@(posedge clk) disable iff (!checking)
      m_flit_valid && m_flit_head && !sent_header |-> !m_flit_tail)
  else $error("read response without a head flit ends at its first flit");

  a_headless_order :
  assert property (@(posedge clk) disable iff (!checking)
      m_flit_valid && order_next[m_flit_lane] |->
      !m_flit_head && order_type == `MAR_PKT_RD_RSP && order_flits >= `MAR_FLITS_W'(2) &&
      order_flits <= `MAR_FLITS_W'(`MAR_PKT_FLITS) && (order_resp == `MAR_RESP_OKAY ||
      order_resp == `MAR_RESP_EXOKAY) && m_flit_tail == (order_flits == `MAR_FLITS_W'(2)))
  else $error("second flit of a read response without a head flit carries %08x", sent_strobe);

  a_read_flit_count :
  assert property (@(posedge clk) disable iff (!checking)
      m_flit_valid && !m_flit_head && !order_next[m_flit_lane] |-> data_left[m_flit_lane] > 0 &&
      (m_flit_tail == (data_left[m_flit_lane] == 1)) && sent_strobe == '0)
  else $error("read response data flit disagrees with FLITS or carries a strobe field");

  // Compute the admissible set of the target's router for a response
  function automatic logic [`MAR_SET_W-1:0] response_set(logic [`MAR_MODE_W-1:0] mode, int dst_x, int dst_y);
    int dx = dst_x - int'(node_x);
    int dy = dst_y - int'(node_y);
    logic [`MAR_SET_W-1:0] y_output = dy > 0 ? `MAR_SET_NORTH : (dy < 0 ? `MAR_SET_SOUTH : '0);
    logic current_odd = node_x[0];

    if (dx == 0 && dy == 0) return `MAR_SET_LOCAL;
    if (mode == `MAR_MODE_XY) return dx > 0 ? `MAR_SET_EAST : (dx < 0 ? `MAR_SET_WEST : y_output);
    if (dx == 0) return y_output;
    if (dx < 0) return `MAR_SET_WEST | (current_odd ? '0 : y_output);
    if (dy == 0) return `MAR_SET_EAST;

    // The source of a response is the target itself
    return y_output | ((dst_x % 2 == 1 || dx != 1) ? `MAR_SET_EAST : '0);
  endfunction

  // Record each accepted request, keyed as its response will be seen
  typedef struct {
    logic [`MAR_STRB_W-1:0] route;
    logic [`MAR_H_ORDER_W-1:0] order;
    logic generated;
    logic lane;
    logic [`MAR_AXI_ID_W-1:0] axi_id;
  } expected_t;

  expected_t expected[logic [31:0]][$];
  expected_t request_record;
  logic [31:0] request_key;

  function automatic logic [31:0] response_key(logic [`MAR_COORD_W-1:0] dst_x, logic [`MAR_COORD_W-1:0] dst_y,
                                               logic [`MAR_H_ORDER_W-1:0] order);
    return {dst_y, dst_x, order[`MAR_H_TYPE], order[`MAR_H_RID], order[`MAR_H_TAG], order[`MAR_H_PKT_NUM]};
  endfunction

  // Build the response that a request must get
  always_comb begin
    logic [`MAR_FLIT_W-1:0] build;
    logic [`MAR_PKT_NUM_W-1:0] packet_number;

    packet_number = request_head[`MAR_H_PKT_NUM];
    build = '0;
    build[`MAR_RT_SET] = response_set(request_head[`MAR_RT_MODE], int'(request_head[`MAR_RT_SRC_X]),
                                      int'(request_head[`MAR_H_SRC_Y]));
    build[`MAR_RT_DST_X] = request_head[`MAR_RT_SRC_X];
    build[`MAR_RT_DST_Y] = request_head[`MAR_H_SRC_Y];
    build[`MAR_RT_SRC_X] = node_x;
    build[`MAR_RT_MODE] = request_head[`MAR_RT_MODE];
    build[`MAR_RT_STRICT] = request_write;
    build[`MAR_RT_PATH] = request_write ? request_head[`MAR_RT_PATH] : packet_number[0];
    build[`MAR_RT_PRIO] = request_head[`MAR_RT_PRIO];
    build[`MAR_H_FLITS] = request_write ? '0 : request_head[`MAR_H_FLITS];
    build[`MAR_H_TAG] = request_head[`MAR_H_TAG];
    build[`MAR_H_RID] = request_head[`MAR_H_RID];
    build[`MAR_H_TYPE] = request_write ? `MAR_PKT_WR_RSP : `MAR_PKT_RD_RSP;
    build[`MAR_H_PKT_NUM] = packet_number;
    build[`MAR_H_RESP] = request_head[`MAR_H_RESP] == `MAR_RESP_DECERR ? `MAR_RESP_DECERR : `MAR_RESP_SLVERR;
    request_record.route = build[`MAR_F_STRB];
    request_record.order = build[`MAR_H_ORDER_W-1:0];
    request_record.generated = request_generated;
    request_record.lane = request_head[`MAR_H_LANE];
    request_record.axi_id = request_head[`MAR_H_AXI_ID];
    request_key = response_key(request_head[`MAR_RT_SRC_X], request_head[`MAR_H_SRC_Y], request_record.order);
  end

  // Compare each response head with its request, one cycle later
  logic [`MAR_STRB_W-1:0] route_seen[2];
  logic [`MAR_STRB_W-1:0] route_now;
  logic [`MAR_H_ORDER_W-1:0] order_now;
  logic [`MAR_FLIT_W-1:0] route_flit;
  logic check_now;
  logic [31:0] key_now;
  expected_t match;
  logic found_now;
  logic compared_reg;
  logic found_reg;
  logic route_ok_reg;
  logic order_ok_reg;
  logic header_ok_reg;
  logic lane_ok_reg;
  logic [`MAR_STRB_W-1:0] route_reg;
  logic [`MAR_STRB_W-1:0] route_expected_reg;
  logic [`MAR_H_ORDER_W-1:0] order_reg;
  logic [`MAR_H_ORDER_W-1:0] order_expected_reg;

  assign route_now = m_flit_head ? sent_strobe : route_seen[m_flit_lane];
  assign order_now = m_flit_head ? m_flit_data[`MAR_H_ORDER_W-1:0] : sent_strobe[`MAR_H_ORDER_W-1:0];
  assign check_now = sent && ((m_flit_head && sent_header) || order_next[m_flit_lane]);

  always_comb begin
    route_flit = '0;
    route_flit[`MAR_F_STRB] = route_now;
    key_now = response_key(route_flit[`MAR_RT_DST_X], route_flit[`MAR_RT_DST_Y], order_now);
    found_now = expected.exists(key_now) && expected[key_now].size() != 0;
    match = found_now ? expected[key_now][0] : '{default: '0};
  end

  // Push at acceptance and pop at the response in one process, as both change the table
  always_ff @(posedge clk) begin
    if (sent && m_flit_head) route_seen[m_flit_lane] <= sent_strobe;
    compared_reg <= 1'b0;
    if (!rst_n) begin
      found_reg <= 1'b0;
      expected.delete();
    end else if (check_now) begin
      compared_reg <= 1'b1;
      found_reg <= found_now;
      route_reg <= route_now;
      order_reg <= order_now;
      if (found_now) begin
        void'(expected[key_now].pop_front());
        if (expected[key_now].size() == 0) expected.delete(key_now);
        route_expected_reg <= match.route;
        order_expected_reg <= match.order;
        route_ok_reg <= (route_now & ~(`MAR_STRB_W'(1) << (`MAR_RT_HEADER - `MAR_DATA_W))) == match.route &&
            route_flit[`MAR_RT_HEADER] == !order_next[m_flit_lane];
        order_ok_reg <= order_now[`MAR_H_FLITS] == match.order[`MAR_H_FLITS] &&
            order_now[`MAR_H_TYPE] == match.order[`MAR_H_TYPE] &&
            (!match.generated || order_now[`MAR_H_RESP] == match.order[`MAR_H_RESP]);
        header_ok_reg <= !m_flit_head || (m_flit_data[`MAR_H_SRC_Y] == node_y &&
            m_flit_data[`MAR_H_LANE] == match.lane && m_flit_data[`MAR_H_AXI_ID] == match.axi_id &&
            m_flit_data[`MAR_DATA_W-1:`MAR_H_USED_W] == '0);
        lane_ok_reg <= order_now[`MAR_H_TYPE] != `MAR_PKT_WR_RSP || m_flit_lane == match.lane;
      end
    end
    if (rst_n && request_accept) expected[request_key].push_back(request_record);
  end

  a_response_has_request :
  assert property (@(posedge clk) disable iff (!checking) compared_reg |-> found_reg)
  else $error("response with router fields %08x and order fields %08x matches no request taken", route_reg,
              order_reg);

  a_response_route_echo :
  assert property (@(posedge clk) disable iff (!checking) compared_reg && found_reg |-> route_ok_reg)
  else $error("response router fields %08x, expected %08x from the request", route_reg, route_expected_reg);

  a_response_order_echo :
  assert property (@(posedge clk) disable iff (!checking) compared_reg && found_reg |-> order_ok_reg)
  else $error("response order fields %08x, expected %08x from the request", order_reg, order_expected_reg);

  a_response_header_echo :
  assert property (@(posedge clk) disable iff (!checking) compared_reg && found_reg |-> header_ok_reg)
  else $error("response header with order fields %08x disagrees with its request", order_reg);

  a_write_response_lane :
  assert property (@(posedge clk) disable iff (!checking) compared_reg && found_reg |-> lane_ok_reg)
  else $error("write response with order fields %08x left on a lane other than its request's", order_reg);

  a_lane_independent :
  assert property (@(posedge clk) disable iff (!checking) (lane_out_valid & m_flit_credit) != 2'b00 |-> m_flit_valid)
  else $error("a response lane with a credit is held by the other lane");

  // Track the lane taken the last time both lanes could send
  logic [1:0] lane_ready_to_send;
  logic contended;
  logic turn_seen;
  logic last_turn;

  assign lane_ready_to_send = lane_out_valid & m_flit_credit;
  assign contended = (lane_ready_to_send == 2'b11) && m_flit_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_seen <= 1'b0;
      last_turn <= 1'b0;
    end else if (checking && contended) begin
      turn_seen <= 1'b1;
      last_turn <= m_flit_lane;
      if (turn_seen) mar_tb_pkg::mar_probe::lane_turns++;
    end
  end

  a_lane_turns :
  assert property (@(posedge clk) disable iff (!checking) contended && turn_seen |-> m_flit_lane != last_turn)
  else $error("response lane %0d sent twice in a row while both lanes could send", m_flit_lane);

  a_no_send_without_credit :
  assert property (@(posedge clk) disable iff (!checking) m_flit_valid |-> m_flit_credit[m_flit_lane])
  else $error("response flit offered on a lane without a credit");

  // Give a read cut off by isolation SLVERR or a worse beat response
  logic [READ_PACKETS-1:0] rtab_cut;
  logic [READ_PACKETS-1:0][`MAR_RESP_W-1:0] rtab_worst;
  logic [READ_PACKETS-1:0] rtab_cut_reg;
  logic [READ_PACKETS-1:0][`MAR_RESP_W-1:0] rtab_worst_reg;

  always_comb begin
    for (int entry = 0; entry < READ_PACKETS; entry++) begin
      rtab_cut[entry] = tile_isolated && rtab_valid[entry] && rtab_memory[entry] &&
          !(rtab_hit[entry] && rtab_r_last);
      rtab_worst[entry] = rtab_resp[entry];
      if (rtab_hit[entry] && rtab_r_resp > rtab_worst[entry]) rtab_worst[entry] = rtab_r_resp;
      if (rtab_worst[entry] < `MAR_RESP_SLVERR) rtab_worst[entry] = `MAR_RESP_SLVERR;
    end
  end

  always_ff @(posedge clk) begin
    rtab_cut_reg   <= rst_n ? rtab_cut : '0;
    rtab_worst_reg <= rtab_worst;
  end

  for (genvar entry = 0; entry < READ_PACKETS; entry++) begin : g_rtab_cut
    a_read_cut_slverr :
    assert property (@(posedge clk) disable iff (!checking)
        rtab_cut_reg[entry] |-> rtab_resp[entry] == rtab_worst_reg[entry])
    else $error("read entry %0d cut off by isolation left with RESP %0d, expected %0d", entry,
                rtab_resp[entry], rtab_worst_reg[entry]);
  end

  // Match memory_clear to the tables' own state
  logic no_memory_work;

  assign no_memory_work = rtab_memory == '0 && wtab_memory == 16'd0 && !store_queued && !ar_queued &&
      !aw_queued;

  a_memory_clear_holds :
  assert property (@(posedge clk) disable iff (!checking) memory_clear |-> no_memory_work)
  else $error("memory_clear with work for the memory pending");

  a_memory_clear_rises :
  assert property (@(posedge clk) disable iff (!checking)
      tile_isolated && no_memory_work |-> ##[1:2] memory_clear)
  else $error("memory_clear still low with the tile isolated and no work for the memory");

endmodule

bind mar_ni_tgt mar_ni_tgt_checker #(
    .READ_PACKETS(READ_PACKETS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .tile_isolated(tile_isolated),
    .memory_clear(memory_clear),
    .request_accept(accept),
    .request_write(is_write),
    .request_generated(generated),
    .request_head(head),
    .rtab_memory(u_rtab.memory_reg),
    .rtab_hit(u_rtab.hit),
    .rtab_r_resp(u_rtab.r_resp_reg),
    .rtab_r_last(u_rtab.r_last_reg),
    .rtab_resp(u_rtab.resp_reg),
    .wtab_memory(u_wtab.memory_reg),
    .store_queued(u_wstore.queue_valid),
    .ar_queued(ar_valid),
    .aw_queued(aw_valid),
    .s_flit_valid(s_flit_valid),
    .s_flit_lane(s_flit_lane),
    .s_credit_valid(s_credit_valid),
    .s_credit_lane(s_credit_lane),
    .m_flit_valid(m_flit_valid),
    .m_flit_lane(m_flit_lane),
    .m_flit_head(m_flit_head),
    .m_flit_tail(m_flit_tail),
    .m_flit_data(m_flit_data),
    .m_flit_ready(m_flit_ready),
    .m_flit_credit(m_flit_credit),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready(m_axi_rready),
    .lane_push({s_flit_valid && s_flit_lane, s_flit_valid && !s_flit_lane}),
    .lane_ready(lane_room),
    .lane_valid(lane_valid),
    .lane_pop(lane_pop),
    .lane_owed(lane_owed),
    .ar_push(accept && !is_write && !generated),
    .ar_ready(ar_ready),
    .aw_push(accept && is_write && !generated),
    .aw_ready(aw_ready),
    .rtab_hit_any(|u_rtab.hit),
    .rtab_r_valid(u_rtab.r_valid_reg),
    .rtab_valid(u_rtab.valid_reg),
    .wtab_hit_any(|u_wtab.hit),
    .wtab_b_valid(u_wtab.b_valid_reg),
    .wtab_valid(u_wtab.valid_reg),
    .wtab_reserved0(u_wtab.reserved_reg[0]),
    .wtab_reserved1(u_wtab.reserved_reg[1]),
    .lane_out_valid(lane_out_valid),
    .store_used(u_wstore.used_reg),
    .store_write(u_wstore.move_write),
    .store_slot_filled(u_wstore.filled_reg[u_wstore.move_slot]),
    .store_write_bank(u_wstore.move_slot[0]),
    .store_read(u_wstore.read_issue),
    .store_read_bank(u_wstore.read_bank),
    .store_prefetch_push(u_wstore.read_pending_reg),
    .store_prefetch_ready(u_wstore.prefetch_ready),
    .rtab_word_write(u_rtab.word_write),
    .rtab_write_bank(u_rtab.hit_index[0]),
    .rtab_read(u_rtab.read_issue),
    .rtab_read_bank(u_rtab.read_index[0]),
    .rtab_out_push(u_rtab.out_push),
    .rtab_out_ready(u_rtab.out_ready),
    .eject_front_push(u_eject.front_push),
    .eject_front_ready(u_eject.front_ready),
    .eject_front_level0(u_eject.front_level[0]),
    .eject_front_level1(u_eject.front_level[1]),
    .eject_stored0(u_eject.stored_reg[0]),
    .eject_stored1(u_eject.stored_reg[1]),
    .eject_fetching(u_eject.fetching),
    .eject_write(u_eject.store_write),
    .eject_write_row({1'b0, s_flit_lane, u_eject.write_ptr_reg[s_flit_lane]}),
    .eject_read(u_eject.fetch_issue),
    .eject_read_row({1'b0, u_eject.fetch_lane, u_eject.read_ptr_reg[u_eject.fetch_lane]}),
    .wtab_alloc(u_wtab.alloc_valid),
    .wtab_alloc_slot(u_wtab.alloc_slot),
    .wtab_fetch(u_wtab.fetch_issue),
    .wtab_fetch_slot(u_wtab.fetch_slot),
    .wtab_fetch_queued(u_wtab.queued_reg[u_wtab.fetch_slot]),
    .wtab_fetching(u_wtab.fetching),
    .wtab_out_ready(u_wtab.queue_ready),
    .rtab_alloc(u_rtab.alloc_valid),
    .rtab_alloc_slot(u_rtab.alloc_slot),
    .rtab_release(u_rtab.release_take),
    .rtab_release_slot(u_rtab.release_slot)
);

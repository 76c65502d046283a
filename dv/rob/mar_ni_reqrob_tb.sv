// Request side and reorder buffer loopback testbench

`timescale 1ns / 1ps
`include "mar_defs.vh"

module mar_ni_reqrob_tb;

  localparam int NODE_X = 2;
  localparam int NODE_Y = 3;
  localparam int OWN_NODE = 6 * NODE_Y + NODE_X;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef logic [`MAR_FLIT_W-1:0] flit_t;
  typedef flit_t packet_t[$];

  typedef struct {
    logic [127:0] data;
    logic [15:0] lanes;
    logic [1:0] resp;
    bit last;
    int key;
  } beat_t;

  typedef struct {
    int serial;
    byte unsigned value;
  } byte_write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tile_isolated = 1'b0;
  logic cfg_pending = 1'b0;
  logic [`MAR_MODE_W-1:0] cfg_mode = `MAR_MODE_DP;
  logic req_idle;
  logic qos_rd_allow = 1'b1;
  logic qos_wr_allow = 1'b1;

  logic [7:0] awid = '0;
  logic [39:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = '0;
  logic [1:0] awburst = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [127:0] wdata = '0;
  logic [15:0] wstrb = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [7:0] arid = '0;
  logic [39:0] araddr = '0;
  logic [7:0] arlen = '0;
  logic [2:0] arsize = '0;
  logic [1:0] arburst = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b1;
  logic [7:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b1;

  logic [1:0] m_flit_valid;
  logic [1:0] m_flit_head;
  logic [1:0] m_flit_tail;
  logic [2*`MAR_FLIT_W-1:0] m_flit_data;
  logic [1:0] m_flit_ready = 2'b11;
  logic [2*`MAR_CREDIT_W-1:0] m_flit_credit;
  int link_credits[2];
  logic s_flit_valid = 1'b0;
  logic s_flit_lane = 1'b0;
  logic s_flit_head = 1'b0;
  logic s_flit_tail = 1'b0;
  flit_t s_flit_data = '0;
  logic s_credit_valid;
  logic s_credit_lane;
  logic err_valid;
  logic err_write;
  logic [1:0] err_resp;
  logic [39:0] err_addr;
  logic [7:0] err_id;
  logic [5:0] err_node;
  logic [3:0] qos_ar_qos;
  logic [3:0] qos_aw_qos;
  logic qos_rd_charge_valid;
  logic qos_wr_charge_valid;
  logic [3:0] qos_rd_charge_flits;
  logic [3:0] qos_wr_charge_flits;

  wire rd_issue_valid;
  wire [3:0] rd_issue_slots;
  wire [`MAR_RID_W-1:0] rd_issue_rid;
  wire [7:0] rd_issue_id;
  wire [4:0] rd_issue_entry;
  wire [7:0] rd_issue_addr;
  wire [7:0] rd_issue_len;
  wire [2:0] rd_issue_size;
  wire rd_issue_fixed;
  wire rd_issue_last;
  wire [3:0] rd_want_slots;
  wire [3:0] rob_slot_run;
  wire rob_handle_ready;
  wire [6:0] rob_next_handle;
  wire rsp_land_valid;
  wire rsp_land_write;
  wire [4:0] rsp_land_entry;
  wire [1:0] rsp_land_resp;
  wire rd_release_valid;
  wire [4:0] rd_release_entry;
  wire b_valid;
  wire [7:0] b_id;
  wire [1:0] b_resp;
  wire b_ready;

  mar_ni_req #(
      .MESH_X(6),
      .MESH_Y(6)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(3'(NODE_X)),
      .node_y(3'(NODE_Y)),
      .cfg_mode(cfg_mode),
      .cfg_tile_win_en(1'b1),
      .cfg_tile_base(40'h0),
      .cfg_tile_shift(6'd28),
      .cfg_ilv_en(1'b1),
      .cfg_ilv_base(40'h80_0000_0000),
      .cfg_ilv_shift(6'd32),
      .cfg_ilv_tiles({6'd35, 6'd30, 6'd5, 6'd0}),
      .cfg_ilv_count(2'd2),
      .cfg_pending(cfg_pending),
      .req_idle(req_idle),
      .tile_isolated(tile_isolated),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd9),
      .s_axi_arregion(4'd0),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .qos_ar_qos(qos_ar_qos),
      .qos_ar_prio(1'b1),
      .qos_aw_qos(qos_aw_qos),
      .qos_aw_prio(1'b0),
      .qos_rd_charge_valid(qos_rd_charge_valid),
      .qos_rd_charge_flits(qos_rd_charge_flits),
      .qos_wr_charge_valid(qos_wr_charge_valid),
      .qos_wr_charge_flits(qos_wr_charge_flits),
      .qos_rd_allow(qos_rd_allow),
      .qos_wr_allow(qos_wr_allow),
      .m_flit_valid(m_flit_valid),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .m_flit_ready(m_flit_ready),
      .m_flit_credit(m_flit_credit),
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
      .m_b_valid(b_valid),
      .m_b_id(b_id),
      .m_b_resp(b_resp),
      .m_b_ready(b_ready)
  );

  mar_ni_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .s_flit_valid(s_flit_valid),
      .s_flit_lane(s_flit_lane),
      .s_flit_head(s_flit_head),
      .s_flit_tail(s_flit_tail),
      .s_flit_data(s_flit_data),
      .s_credit_valid(s_credit_valid),
      .s_credit_lane(s_credit_lane),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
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
      .s_b_valid(b_valid),
      .s_b_id(b_id),
      .s_b_resp(b_resp),
      .s_b_ready(b_ready)
  );

  always #1.176 clk = ~clk;

  // Target model state
  byte unsigned memory[longint];
  packet_t write_queue[256][$];
  packet_t read_pool[$];
  packet_t request_queue[256][$];
  longint request_arrival[256][$];
  bit newest_first;
  packet_t lane_packet[2];
  int lane_position[2];
  int credits[2];
  longint pkt_next[64];
  longint pkt_skipped[64][$];
  longint pkt_lane_last[64][2];
  int write_hold;
  bit request_hold;
  int request_ready_percent;
  int lane_hold[2];
  int lane_flits[2];
  flit_t incoming_lane[2][$];
  int rready_percent;
  int bready_percent;
  int read_charge;
  int read_flits_seen;
  int isolated_requests;
  bit inject_errors;
  bit in_order_reads;
  bit write_burst;
  bit reverse_writes;
  longint write_land_cycles[$];
  logic [1:0] write_land_codes[$];

  // Port model state
  beat_t expected_r[256][$];
  logic [1:0] expected_b[256][$];
  byte_write_t history[longint][$];
  longint write_issue[int];
  longint write_done[int];
  int write_id[int];
  int aw_count;
  int w_count;
  int open_writes[256][$];
  byte unsigned read_values[longint][$];
  int read_beats;
  int outstanding_b;
  int error_events;
  bit last_err_write;
  logic [1:0] last_err_resp;
  logic [39:0] last_err_addr;
  logic [7:0] last_err_id;
  longint ar_cycles[$];
  longint aw_cycles[$];
  longint w_cycles[$];
  longint head_cycles[2][256][$];
  int groups_started[2][64];
  bit head_paths[2][256][$];
  longint done_cycles[2][256][$];
  int watch_id;
  int full_cycles[2];
  longint cycle;
  int errors;
  int test_errors;
  int passed;
  int failed;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: no progress after %0d cycles", cycle);
      $display("  aw %b/%b w %b/%b ar %b/%b idle %b ob %0d pool %0d lanes %0d %0d credits %0d %0d",
               awvalid, awready, wvalid, wready, arvalid, arready, req_idle, outstanding_b,
               read_pool.size(), lane_packet[0].size(), lane_packet[1].size(), credits[0],
               credits[1]);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  function automatic void report_error(string text);
    errors++;
    test_errors++;
    if (test_errors <= 10) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  function automatic byte unsigned initial_byte(longint address);
    return 8'(address * 7 + 3);
  endfunction

  // Address of beat n of a burst, by the AXI rules
  function automatic longint beat_address(longint start, int size, int len, int burst, int n);
    longint bytes = 1 << size;
    longint aligned = (start / bytes) * bytes;
    longint total = bytes * (len + 1);
    longint lower;
    longint address;
    if (burst == 0 || n == 0) return start;
    address = aligned + n * bytes;
    if (burst == 2) begin
      lower = (start / total) * total;
      if (address >= lower + total) address = address - total;
    end
    return address;
  endfunction

  function automatic logic [15:0] beat_lanes(longint start, int size, int n, longint address);
    longint bytes = 1 << size;
    int low;
    int high;
    logic [15:0] lanes = '0;
    if (n == 0) begin
      low  = int'(start % 16);
      high = int'(((start / bytes) * bytes + bytes - 1) % 16);
    end else begin
      low  = int'(address % 16);
      high = low + int'(bytes) - 1;
    end
    for (int k = low; k <= high; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  // Data flits of a piece: one per FIXED beat, else one per word touched
  function automatic int rule_flits(longint start, int size, int len, int burst);
    longint words[$];
    if (burst == 0) return len + 1;
    for (int n = 0; n <= len; n++) begin
      longint address = beat_address(start, size, len, burst, n);
      if (words.size() == 0 || words[$] != address / 32) words.push_back(address / 32);
    end
    return words.size();
  endfunction

  // Destination by the programmed map, -1 for a decode error
  function automatic int destination(longint address);
    int tiles[4] = '{0, 5, 30, 35};
    if (address[39:32] == 8'h80) return tiles[address[13:12]];
    if (address[39:34] != 0) return -1;
    if (((address >> 28) & 63) >= 36) return -1;
    return int'((address >> 28) & 63);
  endfunction

  // Memory response of a 256-byte window when errors are injected: in the aperture of tile 12,
  // window 1 of every 4 KB page answers SLVERR and window 2 answers DECERR
  function automatic logic [1:0] memory_resp(longint address);
    if (!inject_errors || destination(address) != 12) return 2'b00;
    if (((address >> 8) & 15) == 1) return 2'b10;
    if (((address >> 8) & 15) == 2) return 2'b11;
    return 2'b00;
  endfunction

  // Most severe response of a burst, as the port must return it
  function automatic logic [1:0] burst_resp(longint start, int size, int len, int burst);
    logic [1:0] worst = 2'b00;
    if (destination(start) < 0) return 2'b11;
    for (int n = 0; n <= len; n++) begin
      logic [1:0] resp = memory_resp(beat_address(start, size, len, burst, n));
      if (resp > worst) worst = resp;
    end
    return worst;
  endfunction

  // Router fields of a response, as the target sends them. TIME is left random, since
  // the ejection link carries the injection time and the interface ignores it.
  function automatic logic [`MAR_STRB_W-1:0] response_route(flit_t head, bit read, bit header);
    flit_t fields = '0;
    logic [`MAR_PKT_NUM_W-1:0] number = head[`MAR_H_PKT_NUM];
    fields[`MAR_RT_DST_X] = 3'(NODE_X);
    fields[`MAR_RT_DST_Y] = 3'(NODE_Y);
    fields[`MAR_RT_SRC_X] = head[`MAR_RT_DST_X];
    fields[`MAR_RT_MODE] = head[`MAR_RT_MODE];
    fields[`MAR_RT_STRICT] = !read;
    fields[`MAR_RT_PATH] = read ? number[0] : head[`MAR_RT_PATH];
    fields[`MAR_RT_PRIO] = head[`MAR_RT_PRIO];
    fields[`MAR_RT_HEADER] = header;
    fields[`MAR_RT_TIME] = 12'($urandom);
    return fields[`MAR_F_STRB];
  endfunction

  // Target: execute a request packet and queue its response
  task automatic execute(packet_t packet);
    flit_t head = packet[0];
    longint address = head[`MAR_H_ADDR];
    int len = head[`MAR_H_LEN];
    int size = head[`MAR_H_SIZE];
    int burst = head[`MAR_H_BURST];
    int resp = head[`MAR_H_RESP];
    int flits = head[`MAR_H_FLITS];
    int dst = 6 * head[`MAR_RT_DST_Y] + head[`MAR_RT_DST_X];
    int expected_dst = destination(address);
    bit read = head[`MAR_H_TYPE] == `MAR_PKT_RD_REQ;
    packet_t response;
    flit_t answer = '0;
    logic [`MAR_H_ORDER_W-1:0] order;

    // Check the head
    if (head[`MAR_DATA_W-1:`MAR_H_USED_W] != 0) report_error("header bits above the used fields");
    if (!head[`MAR_RT_HEADER]) report_error("request head without HEADER");
    if (head[`MAR_RT_TIME] != 0) report_error("request head with a TIME");
    if (!head[`MAR_RT_STRICT]) report_error("request not strict");
    if (head[`MAR_RT_SRC_X] != NODE_X || head[`MAR_H_SRC_Y] != NODE_Y) report_error("wrong source");
    if (head[`MAR_RT_MODE] != cfg_mode) report_error("wrong mode in head");
    if (expected_dst < 0 && (resp != 3 || dst != OWN_NODE))
      report_error("decode error not sent to the own node with DECERR");
    if (expected_dst >= 0 && (resp != 0 || dst != expected_dst))
      report_error($sformatf("address %h sent to node %0d", address, dst));
    if (cfg_mode != `MAR_MODE_DP && head[`MAR_RT_PATH])
      report_error("path 1 outside dual-path mode");

    // Echo the reorder fields and the header of the response. A response carries no meaning in
    // the burst fields, so they are filled with junk that the interface must ignore.
    if (resp == 0) resp = memory_resp(address);
    order = '0;
    order[`MAR_H_TYPE] = read ? `MAR_PKT_RD_RSP : `MAR_PKT_WR_RSP;
    order[`MAR_H_TAG] = head[`MAR_H_TAG];
    order[`MAR_H_RID] = head[`MAR_H_RID];
    order[`MAR_H_PKT_NUM] = head[`MAR_H_PKT_NUM];
    order[`MAR_H_RESP] = 2'(resp);
    order[`MAR_H_FLITS] = read ? 4'(flits) : 4'd0;
    answer[`MAR_H_ORDER_W-1:0] = order;
    answer[`MAR_H_SRC_Y] = head[`MAR_RT_DST_Y];
    answer[`MAR_H_LANE] = head[`MAR_H_LANE];
    answer[`MAR_H_AXI_ID] = head[`MAR_H_AXI_ID];
    answer[`MAR_H_ADDR] = {$urandom, $urandom};
    answer[`MAR_H_LEN] = $urandom;
    answer[`MAR_H_SIZE] = $urandom;
    answer[`MAR_H_BURST] = $urandom;
    answer[`MAR_H_LOCK] = $urandom;
    answer[`MAR_H_CACHE] = $urandom;
    answer[`MAR_H_PROT] = $urandom;
    answer[`MAR_H_QOS] = $urandom;
    answer[`MAR_H_REGION] = $urandom;
    answer[`MAR_F_STRB] = response_route(head, read, 1'b1);

    if (!read) begin
      if (packet.size() - 1 != flits) report_error("write data flits differ from FLITS");
      if (head[`MAR_H_RESP] == 0 && flits != rule_flits(address, size, len, burst))
        report_error(
            $sformatf(
            "write of %0d flits, the rule gives %0d", flits, rule_flits(address, size, len, burst)
            ));
      if (resp == 0) begin
        for (int k = 1; k < packet.size(); k++) begin
          longint word = (burst == 0) ? (address >> 5) : (address >> 5) + k - 1;
          for (int b = 0; b < 32; b++) begin
            if (packet[k][`MAR_DATA_W+b]) memory[word*32+b] = packet[k][8*b+:8];
          end
        end
      end
      response.push_back(answer);
      write_queue[queue_index(head)].push_back(response);
    end else begin
      longint word = -1;
      flit_t  data = '0;
      read_flits_seen += flits;

      // Gather the data words, which carry no strobes
      if (resp == 0) begin
        for (int n = 0; n <= len; n++) begin
          longint beat = beat_address(address, size, len, burst, n);
          longint bytes = 1 << size;
          longint aligned = (beat / bytes) * bytes;
          if (n > 0 && (burst == 0 || (beat >> 5) != word)) begin
            response.push_back(data);
            data = '0;
          end
          word = beat >> 5;
          for (longint b = beat; b < aligned + bytes; b++)
            data[8*(b%32)+:8] = memory.exists(b) ? memory[b] : initial_byte(b);
        end
        response.push_back(data);
        if (response.size() != flits)
          report_error($sformatf("read of %0d flits announced as %0d", response.size(), flits));
      end

      // Send an error or a single word behind a head flit, and two or more words without one,
      // with the router fields in the first word and the reorder fields in the second
      if (response.size() < 2) begin
        response.push_front(answer);
      end else begin
        response[0][`MAR_F_STRB] = response_route(head, 1'b1, 1'b0);
        response[1][`MAR_F_STRB] = order;
      end
      read_pool.push_back(response);
    end
  endtask

  // Strict traffic keeps its order per destination, path and lane
  function automatic int queue_index(flit_t head);
    return 4 * (6 * int'(head[`MAR_RT_DST_Y]) + int'(head[`MAR_RT_DST_X])) + 2 * int'(head[`MAR_RT_PATH]) +
        int'(head[`MAR_H_LANE]);
  endfunction

  // Check packet numbering. The count per destination advances in head issue order, and the two
  // lanes interleave on the link, so each number is unwrapped to the nearest count not yet seen.
  // Numbers must rise within a lane, and none may be skipped once the side is idle.
  function automatic void injected(flit_t head);
    int dst = 6 * head[`MAR_RT_DST_Y] + head[`MAR_RT_DST_X];
    int lane = int'(head[`MAR_H_LANE]);
    int number = int'(head[`MAR_H_PKT_NUM]);
    longint count = -1;
    foreach (pkt_skipped[dst][index]) begin
      if (pkt_skipped[dst][index] % 64 == number) begin
        count = pkt_skipped[dst][index];
        pkt_skipped[dst].delete(index);
        break;
      end
    end
    if (count < 0) begin
      int step = (number - int'(pkt_next[dst] % 64) + 64) % 64;
      if (step >= 32)
        report_error($sformatf("packet number %0d toward node %0d, %0d ahead of the count", number, dst, step));
      count = pkt_next[dst] + step;
      for (longint c = pkt_next[dst]; c < count; c++) pkt_skipped[dst].push_back(c);
      pkt_next[dst] = count + 1;
    end
    if (count <= pkt_lane_last[dst][lane])
      report_error($sformatf("packet number %0d on lane %0d toward node %0d after %0d", number, lane, dst,
                             pkt_lane_last[dst][lane] % 64));
    pkt_lane_last[dst][lane] = count;
    if (tile_isolated) isolated_requests++;
  endfunction

  // Requests keep their order per destination, path and lane only
  always @(negedge clk) begin
    int ready_queues[$];
    ready_queues.delete();
    if (rst_n && !request_hold && ($urandom % 2) == 0) begin
      for (int q = 0; q < 256; q++) if (request_queue[q].size() > 0) ready_queues.push_back(q);
      if (ready_queues.size() > 0) begin
        int pick;
        pick = ready_queues[$urandom%ready_queues.size()];

        // Take the latest arrival first when a test asks for requests out of issue order
        if (newest_first) begin
          foreach (ready_queues[r])
          if (request_arrival[ready_queues[r]][0] > request_arrival[pick][0]) pick = ready_queues[r];
        end
        void'(request_arrival[pick].pop_front());
        execute(request_queue[pick].pop_front());
      end
    end
  end

  function automatic int lane_percent(int lane);
    return lane_hold[lane] ? 0 : request_ready_percent;
  endfunction

  // Take request flits, one a cycle over both lanes, each against the lane's link credits
  always @(negedge clk) begin
    int first;
    m_flit_ready = 2'b00;
    first = int'($urandom % 2);
    for (int k = 0; k < 2; k++) begin
      int lane;
      lane = (first + k) % 2;
      if (m_flit_ready == 2'b00 && m_flit_valid[lane] && link_credits[lane] > 0 &&
          ($urandom % 100) < lane_percent(lane))
        m_flit_ready[lane] = 1'b1;
    end
    for (int lane = 0; lane < 2; lane++) m_flit_credit[lane*`MAR_CREDIT_W+:`MAR_CREDIT_W] = link_credits[lane];
  end

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      flit_t data;
      data = m_flit_data[lane*`MAR_FLIT_W+:`MAR_FLIT_W];
      if (!rst_n) begin
        link_credits[lane] = `MAR_VC_DEPTH;
      end else begin
        // Return a credit now and then, as a router input draining at random
        if (link_credits[lane] < `MAR_VC_DEPTH && ($urandom % 100) < lane_percent(lane))
          link_credits[lane]++;
        if (m_flit_valid[lane] && m_flit_ready[lane]) begin
          link_credits[lane]--;
          lane_flits[lane]++;
          incoming_lane[lane].push_back(data);
          if (m_flit_head[lane] != (incoming_lane[lane].size() == 1))
            report_error($sformatf("head flag out of place on lane %0d", lane));
          if (m_flit_head[lane]) begin
            if (data[`MAR_H_LANE] != lane) report_error("head on the wrong lane");
            injected(data);
            head_cycles[data[`MAR_H_TYPE]==`MAR_PKT_WR_REQ][data[`MAR_H_AXI_ID]].push_back(cycle);
            head_paths[data[`MAR_H_TYPE]==`MAR_PKT_WR_REQ][data[`MAR_H_AXI_ID]].push_back(data[`MAR_RT_PATH]);
          end
          if (m_flit_tail[lane]) begin
            request_queue[queue_index(incoming_lane[lane][0])].push_back(incoming_lane[lane]);
            request_arrival[queue_index(incoming_lane[lane][0])].push_back(cycle);
            incoming_lane[lane].delete();
          end
        end
        if (m_flit_valid[lane] && m_flit_head[lane] && !data[`MAR_H_TYPE] && !qos_rd_allow)
          report_error("read issued while the regulator holds it");
      end
    end
    if (rst_n && qos_rd_charge_valid) read_charge += qos_rd_charge_flits;
  end

  // Return responses: writes in order per destination, path and lane on their request's lane,
  // reads in any order on either lane, or in issue order on lane 1 when a test asks for it
  always @(negedge clk) begin
    int lane;
    s_flit_valid = 1'b0;
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (lane_packet[l].size() == 0) begin
          int ready_queues[$];
          lane_position[l] = 0;
          ready_queues.delete();
          if ((write_burst || ($urandom % 3) == 0) && write_hold == 0) begin
            for (int q = l; q < 256; q += 2) if (write_queue[q].size() > 0) ready_queues.push_back(q);
          end
          if (ready_queues.size() > 0) begin
            int pick;
            pick = ready_queues[$urandom%ready_queues.size()];
            if (reverse_writes) lane_packet[l] = write_queue[pick].pop_back();
            else lane_packet[l] = write_queue[pick].pop_front();
          end else if ((l == 1 || !in_order_reads) && read_pool.size() > 0 && ($urandom % 2) == 0) begin
            int pick;
            pick = in_order_reads ? 0 : int'($urandom % read_pool.size());
            lane_packet[l] = read_pool[pick];
            read_pool.delete(pick);
          end
        end
      end
      lane = int'($urandom % 2);
      if (lane_packet[lane].size() == 0 || credits[lane] == 0) lane = 1 - lane;
      if (lane_packet[lane].size() > 0 && credits[lane] > 0) begin
        s_flit_valid = 1'b1;
        s_flit_lane  = lane[0];
        s_flit_data  = lane_packet[lane].pop_front();
        s_flit_head  = lane_position[lane] == 0;
        s_flit_tail  = lane_packet[lane].size() == 0;
        lane_position[lane]++;
        credits[lane]--;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_credit_valid) credits[s_credit_lane]++;
  end

  // Check R and B at the port
  always @(negedge clk) begin
    rready = ($urandom % 100) < rready_percent;
    bready = ($urandom % 100) < bready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && tile_isolated && (rvalid || bvalid)) report_error("R or B valid while isolated");
    if (rst_n && rvalid && rready) check_r(int'(rid), rdata, rresp, rlast);
    if (rst_n && bvalid && bready) check_b(int'(bid), bresp);
    if (rst_n && err_valid) begin
      error_events++;
      last_err_write = err_write;
      last_err_resp = err_resp;
      last_err_addr = err_addr;
      last_err_id = err_id;
    end
    if (rst_n && arvalid && arready) ar_cycles.push_back(cycle);
    if (rst_n && awvalid && awready) aw_cycles.push_back(cycle);
    if (rst_n && wvalid && wready) w_cycles.push_back(cycle);
    if (rst_n && rvalid && rready && rlast) done_cycles[0][rid].push_back(cycle);
    if (rst_n && bvalid && bready) done_cycles[1][bid].push_back(cycle);
    if (rst_n && rsp_land_valid && rsp_land_write) begin
      write_land_cycles.push_back(cycle);
      write_land_codes.push_back(rsp_land_resp);
    end
  end

  // Count cycles in which the watched ID is looked up while every remap group is in flight
  always @(posedge clk) begin
    if (rst_n && watch_id >= 0) begin
      if (u_req.u_rd.ar_valid && u_req.u_rd.u_rd_table.u_group.lookup_id == 8'(watch_id) &&
          &u_req.u_rd.u_rd_table.u_group.valid_reg)
        full_cycles[0]++;
      if (u_req.u_wr.aw_valid && u_req.u_wr.u_wr_table.u_group.lookup_id == 8'(watch_id) &&
          &u_req.u_wr.u_wr_table.u_group.valid_reg)
        full_cycles[1]++;
    end
  end

  function automatic void check_r(int id, logic [127:0] data, logic [1:0] resp, logic last);
    beat_t beat;
    if (expected_r[id].size() == 0) begin
      report_error($sformatf("unexpected R for ID %0d", id));
      return;
    end
    beat = expected_r[id].pop_front();
    for (int k = 0; k < 16; k++) begin
      bit allowed;
      if (!beat.lanes[k]) continue;

      // Error beats carry zeros, data beats any value the byte may hold
      if (beat.resp != 0) allowed = data[8*k+:8] === 8'h00;
      else begin
        allowed = 0;
        foreach (read_values[16*beat.key+k][v])
        if (data[8*k+:8] === read_values[16*beat.key+k][v]) allowed = 1;
      end
      if (!allowed) begin
        report_error($sformatf("R ID %0d lane %0d data %h, allowed %p", id, k, data[8*k+:8],
                               read_values[16*beat.key+k]));
        break;
      end
    end
    for (int k = 0; k < 16; k++) read_values.delete(16 * beat.key + k);
    if (resp !== beat.resp)
      report_error($sformatf("R ID %0d RRESP %0d, expected %0d", id, resp, beat.resp));
    if (last !== beat.last)
      report_error($sformatf("R ID %0d RLAST %0b, expected %0b", id, last, beat.last));
  endfunction

  function automatic void check_b(int id, logic [1:0] resp);
    logic [1:0] expected;
    outstanding_b--;
    if (expected_b[id].size() == 0) begin
      report_error($sformatf("unexpected B for ID %0d", id));
      return;
    end
    expected = expected_b[id].pop_front();
    write_done[open_writes[id].pop_front()] = cycle;
    if (resp !== expected)
      report_error($sformatf("B ID %0d BRESP %0d, expected %0d", id, resp, expected));
  endfunction

  // AXI manager
  task automatic send_aw(int id, longint start, int size, int len, int burst);
    awid = id[7:0];
    awaddr = start[39:0];
    awlen = len[7:0];
    awsize = size[2:0];
    awburst = burst[1:0];
    awvalid = 1'b1;
    @(posedge clk);
    while (!awready) @(posedge clk);
    write_issue[aw_count] = cycle;
    write_done[aw_count] = -1;
    write_id[aw_count] = id;
    open_writes[id].push_back(aw_count);
    aw_count++;
    @(negedge clk);
    awvalid = 1'b0;
    expected_b[id].push_back(burst_resp(start, size, len, burst));
    outstanding_b++;
  endtask

  task automatic send_w(longint start, int size, int len, int burst);
    bit decode_error = destination(start) < 0;
    byte_write_t entry;
    entry.serial = w_count++;
    for (int n = 0; n <= len; n++) begin
      longint address = beat_address(start, size, len, burst, n);
      logic [15:0] lanes = beat_lanes(start, size, n, address);
      wdata  = {$urandom, $urandom, $urandom, $urandom};
      wstrb  = lanes & 16'($urandom | $urandom);
      wlast  = n == len;
      wvalid = 1'b1;
      @(posedge clk);
      while (!wready) @(posedge clk);
      if (!decode_error && memory_resp(address) == 0) begin
        for (int k = 0; k < 16; k++) begin
          if (wstrb[k]) begin
            entry.value = wdata[8*k+:8];
            history[(address&~64'hF)+k].push_back(entry);
          end
        end
      end
      @(negedge clk);
      wvalid = 1'b0;
    end
  endtask

  task automatic write(int id, longint start, int size, int len, int burst);
    send_aw(id, start, size, len, burst);
    send_w(start, size, len, burst);
  endtask

  // Count the bytes whose target memory holds the value of an ID's write where a later
  // write of another ID set a different value
  function automatic int count_reversed(longint start, int bytes, int first_id);
    int count = 0;
    for (longint address = start; address < start + bytes; address++) begin
      int first = -1;
      int second = -1;
      if (!history.exists(address) || !memory.exists(address)) continue;
      foreach (history[address][e]) begin
        if (write_id[history[address][e].serial] == first_id) first = e;
        else second = e;
      end
      if (first >= 0 && second >= 0 && history[address][first].serial < history[address][second].serial &&
          history[address][first].value != history[address][second].value &&
          memory[address] == history[address][first].value)
        count++;
    end
    return count;
  endfunction

  // Decide whether a later write surely replaced an earlier one by now
  function automatic bit replaced(int earlier, int later);
    if (write_done[later] < 0) return 0;
    if (write_done[earlier] >= 0 && write_done[earlier] < write_issue[later]) return 1;
    return write_id[earlier] == write_id[later] && later > earlier;
  endfunction

  // List the values a byte may hold for a read accepted from now on, under the key of its lane. Writes of two IDs that
  // were in flight together may land in either order, and a write that was never answered
  // may or may not have landed. Entries that are replaced for good are dropped.
  function automatic void possible_values(longint address, longint key);
    bit initial_live = 1;
    byte_write_t kept[$];
    read_values[key].delete();
    if (history.exists(address)) begin
      foreach (history[address][e]) begin
        bit live = 1;
        if (write_done[history[address][e].serial] >= 0) initial_live = 0;
        foreach (history[address][o])
        if (o != e && replaced(history[address][e].serial, history[address][o].serial)) live = 0;
        if (live) begin
          kept.push_back(history[address][e]);
          read_values[key].push_back(history[address][e].value);
        end
      end
      history[address] = kept;
    end
    if (initial_live) read_values[key].push_back(initial_byte(address));
  endfunction

  task automatic read(int id, longint start, int size, int len, int burst);
    bit decode_error = destination(start) < 0;
    for (int n = 0; n <= len; n++) begin
      beat_t  beat;
      longint address = beat_address(start, size, len, burst, n);
      beat.lanes = beat_lanes(start, size, n, address);
      beat.resp  = decode_error ? 2'b11 : memory_resp(address);
      beat.last  = n == len;
      beat.key   = read_beats++;
      for (int k = 0; k < 16; k++) begin
        if (beat.lanes[k] && beat.resp == 0)
          possible_values((address & ~64'hF) + k, 16 * beat.key + k);
      end
      expected_r[id].push_back(beat);
    end
    arid = id[7:0];
    araddr = start[39:0];
    arlen = len[7:0];
    arsize = size[2:0];
    arburst = burst[1:0];
    arvalid = 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  // Random legal burst inside one 4 KB page of a random tile
  task automatic random_burst(output longint start, output int size, output int len,
                              output int burst);
    longint base;
    int tile;
    tile = int'($urandom % 40);
    base = (longint'(tile) << 28) + (longint'($urandom % 4) << 12);
    if (($urandom % 10) == 0) base = 40'h80_0000_0000 + (longint'($urandom % 4) << 12);
    burst = int'($urandom % 3);
    size  = int'($urandom % 5);
    if (burst == 2) begin
      len   = (1 << (1 + $urandom % 4)) - 1;
      start = base + ((longint'($urandom) & 64'hFFF) & ~((64'd1 << size) - 1));
    end else begin
      len   = (burst == 0) ? int'($urandom % 16) : int'($urandom % 64);
      start = longint'($urandom) & 64'hFFF;
      if (burst == 0) start = start & ~((64'd1 << size) - 1);
      if (start + ((len + 1) << size) > 4096) start = 4096 - ((len + 1) << size);
      if (start < 0) start = 0;
      start = base + start;
    end
  endtask

  function automatic bit rob_empty();
    return u_rob.u_alloc.used == 0 && u_rob.u_alloc.handle_busy_reg == '0;
  endfunction

  task automatic wait_idle(int limit);
    int waited = 0;
    bit busy = 1;
    while (busy && waited < limit) begin
      @(negedge clk);
      waited++;
      busy = outstanding_b != 0 || !req_idle || read_pool.size() != 0 || lane_packet[0].size() != 0 ||
          lane_packet[1].size() != 0;
      for (int i = 0; i < 256; i++)
      if (write_queue[i].size() != 0 || request_queue[i].size() != 0) busy = 1;
      for (int i = 0; i < 256; i++) if (expected_r[i].size() != 0) busy = 1;
    end
    repeat (20) @(negedge clk);
    if (busy) report_error("traffic did not drain");
    for (int d = 0; d < 64; d++)
      if (pkt_skipped[d].size() != 0)
        report_error($sformatf("packet number %0d toward node %0d never seen", pkt_skipped[d][0] % 64, d));
    if (!req_idle) report_error("request side not idle");
    if (!rob_empty()) report_error("reorder slots still held");
  endtask

  // Hold every remap group of both directions in flight, then present one more ID on AR and AW,
  // and the first ID again toward another tile. R and B stay held at the port after the responses
  // land, because a landing must not end a group.
  task automatic group_limit();
    int groups = `MAR_REMAP_ENTRIES;
    int first_id = 100;
    int late_id = first_id + groups;
    int waited;
    bit all_issued;

    // Fill every remap group of both directions
    request_hold   = 1;
    rready_percent = 0;
    bready_percent = 0;
    fork
      for (int g = 0; g < groups; g++) read(first_id + g, (longint'(g) << 28) + 64'h300 + 16 * g, 4, 0, 1);
      for (int g = 0; g < groups; g++) write(first_id + g, (longint'(g) << 28) + 64'h700 + 16 * g, 4, 0, 1);
    join
    waited = 0;
    all_issued = 0;
    while (!all_issued && waited < 4000) begin
      @(negedge clk);
      waited++;
      all_issued = 1;
      for (int d = 0; d < 2; d++)
        for (int g = 0; g < groups; g++) if (head_cycles[d][first_id+g].size() == 0) all_issued = 0;
    end
    if (!all_issued) report_error($sformatf("%0d read and %0d write IDs not all issued", groups, groups));
    $display("  %0d read and %0d write IDs issued and held at their targets", groups, groups);

    // Present one more ID, then the first ID toward another tile, on both channels
    watch_id = late_id;
    fork
      begin
        fork
          begin
            send_aw(late_id, 64'(32) << 28, 4, 0, 1);
            send_aw(first_id, 64'(33) << 28, 4, 0, 1);
          end
          begin
            send_w(64'(32) << 28, 4, 0, 1);
            send_w(64'(33) << 28, 4, 0, 1);
          end
          begin
            read(late_id, (64'(32) << 28) + 64'h100, 4, 0, 1);
            read(first_id, (64'(33) << 28) + 64'h100, 4, 0, 1);
          end
        join
      end
    join_none
    repeat (300) @(negedge clk);

    // Let the responses land but keep them at the port
    request_hold = 0;
    repeat (300) @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      string kind = d ? "write" : "read";
      $display("  ID %0d looked up for %0d cycles with all %s groups in flight", late_id,
               full_cycles[d], kind);
      if (full_cycles[d] == 0)
        report_error($sformatf("%s lookup of ID %0d did not meet %0d busy groups", kind, late_id, groups));
      if (head_cycles[d][late_id].size() != 0)
        report_error($sformatf("%s ID %0d issued with %0d groups in flight", kind, late_id, groups));
    end

    // Take the responses
    rready_percent = 70;
    bready_percent = 70;
    wait fork;
    wait_idle(20000);
    watch_id = -1;

    // Check issue against the end of each group
    for (int d = 0; d < 2; d++) begin
      string kind = d ? "write" : "read";
      longint first_done = -1;
      for (int g = 0; g < groups; g++) begin
        if (done_cycles[d][first_id+g].size() == 0)
          report_error($sformatf("%s ID %0d never completed", kind, first_id + g));
        else if (first_done < 0 || done_cycles[d][first_id+g][0] < first_done)
          first_done = done_cycles[d][first_id+g][0];
      end
      if (head_cycles[d][late_id].size() != 1 || done_cycles[d][late_id].size() != 1)
        report_error($sformatf("%s ID %0d did not complete once", kind, late_id));
      else if (head_cycles[d][late_id][0] <= first_done)
        report_error($sformatf("%s ID %0d issued at cycle %0d, first group ended at cycle %0d", kind,
                               late_id, head_cycles[d][late_id][0], first_done));
      else
        $display("  %s ID %0d issued %0d cycles after the first group ended", kind, late_id,
                 head_cycles[d][late_id][0] - first_done);
      if (head_cycles[d][first_id].size() != 2 || done_cycles[d][first_id].size() != 2)
        report_error($sformatf("%s ID %0d did not complete twice", kind, first_id));
      else if (head_cycles[d][first_id][1] <= done_cycles[d][first_id][0])
        report_error($sformatf("%s ID %0d to another tile issued at cycle %0d, before its group ended at cycle %0d",
                               kind, first_id, head_cycles[d][first_id][1], done_cycles[d][first_id][0]));
    end
  endtask

  // Wait for the n-th head of an ID and return its PATH
  task automatic head_path(bit write_side, int id, int n, output bit path);
    int waited = 0;
    while (head_paths[write_side][id].size() <= n && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (head_paths[write_side][id].size() <= n) begin
      report_error($sformatf("%s ID %0d never issued head %0d", write_side ? "write" : "read", id, n));
      path = 0;
    end else begin
      path = head_paths[write_side][id][n];
    end
  endtask

  // PATH that the next group of a direction toward a node must take
  function automatic bit expected_path(bit write_side, int node);
    return (cfg_mode == `MAR_MODE_DP) && groups_started[write_side][node][0];
  endfunction

  // Start a group of one single-beat request and check its PATH against the count of its
  // direction's groups started toward its node. A decode error counts toward the own node.
  task automatic start_group(bit write_side, int id, int tile);
    bit path;
    bit expected;
    longint start = (longint'(tile) << 28) + 64'h800 + 16 * (id % 64);
    int node = destination(start) < 0 ? OWN_NODE : tile;
    int n = head_paths[write_side][id].size();
    expected = expected_path(write_side, node);
    if (write_side) write(id, start, 4, 0, 1);
    else read(id, start, 4, 0, 1);
    head_path(write_side, id, n, path);
    if (path != expected)
      report_error($sformatf("%s ID %0d, group %0d toward node %0d, took PATH %0d", write_side ? "write" : "read",
                             id, groups_started[write_side][node], node, path));
    groups_started[write_side][node]++;
  endtask

  // Groups toward one node take PATH from the parity of their own direction's groups started
  // toward it
  task automatic group_paths();
    int tile = 33;
    int other = 20;
    int no_tile = 40;
    int ones[2];
    bit read_path;
    bit write_path;
    bit read_expected;
    bit write_expected;
    foreach (groups_started[d, t]) groups_started[d][t] = 0;
    request_hold   = 1;
    rready_percent = 0;
    bready_percent = 0;

    // Alternate reads and writes as a copy loop does
    for (int k = 0; k < 4; k++) start_group(k % 2, 140 + k, tile);
    $display("  copy loop toward node %0d took read PATHs %0d %0d and write PATHs %0d %0d", tile,
             head_paths[0][140][0], head_paths[0][142][0], head_paths[1][141][0], head_paths[1][143][0]);
    start_group(1, 144, other);

    // A request of a group in flight keeps its PATH and starts nothing
    begin
      bit path;
      read(140, (longint'(tile) << 28) + 64'h900, 4, 0, 1);
      head_path(0, 140, 1, path);
      if (path != head_paths[0][140][0]) report_error("second read of a group in flight changed PATH");
    end

    // Run back-to-back read groups, back-to-back write groups, then a read between two writes
    start_group(0, 145, tile);
    start_group(0, 146, tile);
    start_group(1, 147, tile);
    start_group(1, 148, tile);
    start_group(1, 149, tile);
    start_group(0, 150, tile);
    start_group(1, 151, tile);

    // Start a read and a write group toward one node in one cycle, each on its own count
    for (int round = 0; round < 2; round++) begin
      int read_id = 152 + 2 * round;
      int write_id = 153 + 2 * round;
      read_expected  = expected_path(0, tile);
      write_expected = expected_path(1, tile);
      fork
        read(read_id, (longint'(tile) << 28) + 64'hA00 + 64'h40 * round, 4, 0, 1);
        write(write_id, (longint'(tile) << 28) + 64'hA20 + 64'h40 * round, 4, 0, 1);
      join
      head_path(0, read_id, 0, read_path);
      head_path(1, write_id, 0, write_path);
      if (ar_cycles[$] != aw_cycles[$])
        report_error($sformatf("AR and AW accepted %0d cycles apart", ar_cycles[$] - aw_cycles[$]));
      else if (read_path != read_expected || write_path != write_expected)
        report_error($sformatf("read and write groups of one cycle took PATH %0d and %0d, expected %0d and %0d",
                               read_path, write_path, read_expected, write_expected));
      groups_started[0][tile]++;
      groups_started[1][tile]++;

      // Give the next round unequal parities
      if (round == 0) start_group(1, 156, tile);
    end

    // Start six groups back to back on each channel
    begin
      int read_base = groups_started[0][tile];
      int write_base = groups_started[1][tile];
      fork
        for (int k = 0; k < 6; k++) read(160 + k, (longint'(tile) << 28) + 64'hB00 + 16 * k, 4, 0, 1);
        for (int k = 0; k < 6; k++) write(170 + k, (longint'(tile) << 28) + 64'hC00 + 16 * k, 4, 0, 1);
      join
      ones = '{0, 0};
      for (int k = 0; k < 6; k++) begin
        for (int d = 0; d < 2; d++) begin
          bit path;
          int count = (d ? write_base : read_base) + k;
          head_path(d, (d ? 170 : 160) + k, 0, path);
          ones[d] += path;
          if (path != count[0])
            report_error($sformatf("%s group %0d of a back-to-back run took PATH %0d", d ? "write" : "read",
                                   count, path));
        end
      end
      $display("  6 read and 6 write groups back to back, %0d and %0d on PATH 1", ones[0], ones[1]);
      groups_started[0][tile] += 6;
      groups_started[1][tile] += 6;
    end
    start_group(0, 180, tile);

    // Count a decode-error group toward the own node
    start_group(0, 184, OWN_NODE);
    start_group(0, 185, no_tile);
    start_group(0, 186, OWN_NODE);
    start_group(1, 187, no_tile);

    // Groups that ended start anew on the next count
    request_hold   = 0;
    rready_percent = 100;
    bready_percent = 100;
    wait_idle(20000);
    start_group(0, 140, tile);
    start_group(1, 141, tile);
    wait_idle(20000);

    // The counts also advance outside dual-path mode, where PATH stays 0
    cfg_mode = `MAR_MODE_OE;
    start_group(0, 181, tile);
    start_group(1, 182, tile);
    wait_idle(20000);
    cfg_mode = `MAR_MODE_DP;
    start_group(1, 182, tile);
    start_group(0, 183, tile);
    start_group(0, 188, other);
    wait_idle(20000);
  endtask

  task automatic start_test(string name);
    $display("RUN  %s", name);
    test_errors = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    credits[0] = `MAR_VC_DEPTH;
    credits[1] = `MAR_VC_DEPTH;
    lane_packet[0].delete();
    lane_packet[1].delete();
    read_pool.delete();
    incoming_lane[0].delete();
    incoming_lane[1].delete();
    lane_hold[0] = 0;
    lane_hold[1] = 0;
    for (int i = 0; i < 256; i++) begin
      write_queue[i].delete();
      request_queue[i].delete();
      request_arrival[i].delete();
      open_writes[i].delete();
    end
    newest_first = 0;
    w_count = aw_count;
    for (int i = 0; i < 64; i++) begin
      pkt_next[i] = 0;
      pkt_skipped[i].delete();
      pkt_lane_last[i] = '{-1, -1};
    end
    for (int i = 0; i < 256; i++) begin
      expected_r[i].delete();
      expected_b[i].delete();
    end
    outstanding_b = 0;
    error_events = 0;
    write_hold = 0;
    request_hold = 0;
    request_ready_percent = 75;
    rready_percent = 70;
    bready_percent = 70;
    read_charge = 0;
    read_flits_seen = 0;
    isolated_requests = 0;
    inject_errors = 0;
    in_order_reads = 0;
    write_burst = 0;
    reverse_writes = 0;
    write_land_cycles.delete();
    write_land_codes.delete();
    ar_cycles.delete();
    aw_cycles.delete();
    w_cycles.delete();
    for (int i = 0; i < 256; i++) begin
      for (int d = 0; d < 2; d++) begin
        head_cycles[d][i].delete();
        head_paths[d][i].delete();
        done_cycles[d][i].delete();
      end
    end
    watch_id = -1;
    full_cycles[0] = 0;
    full_cycles[1] = 0;
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, test_errors);
    end
  endtask

  initial begin
    cycle  = 0;
    aw_count = 0;
    w_count = 0;
    read_beats = 0;
    passed = 0;
    failed = 0;
    errors = 0;

    // Random writes, then reads of what was written
    start_test("random_write_read");
    for (int t = 0; t < 150; t++) begin
      longint start;
      int size;
      int len;
      int burst;
      random_burst(start, size, len, burst);
      write(int'($urandom % 4), start, size, len, burst);
    end
    wait_idle(100000);
    $display("  %0d error events after the writes", error_events);
    for (int t = 0; t < 300; t++) begin
      longint start;
      int size;
      int len;
      int burst;
      random_burst(start, size, len, burst);
      read(int'($urandom % 6) * 3, start, size, len, burst);
    end
    wait_idle(100000);
    if (read_charge != read_flits_seen)
      report_error($sformatf(
                   "read charge %0d flits, requests carried %0d", read_charge, read_flits_seen));
    end_test("random_write_read");

    // Same ID toward three destinations, with the first destination's responses held back
    start_test("same_id_other_destination");
    write_hold = 1;
    write(7, 64'h01_0000_0000, 4, 31, 1);
    fork
      write(7, 64'h02_0000_0040, 4, 3, 1);
      begin
        repeat (200) @(negedge clk);
        write_hold = 0;
      end
    join
    write(7, 64'h03_F000_0000, 4, 3, 1);
    write(7, 64'h02_0000_0080, 2, 0, 1);
    wait_idle(20000);
    end_test("same_id_other_destination");

    // Two single-beat writes of one ID, both Bs landed before BREADY
    start_test("c1_write_order");
    bready_percent = 0;
    write(4, 64'h00_7000_0000, 4, 0, 1);
    write(4, 64'h00_7000_0010, 4, 0, 1);
    repeat (200) @(negedge clk);
    bready_percent = 100;
    wait_idle(20000);
    end_test("c1_write_order");

    // Reads of one ID back to back to one tile, with varying gaps
    start_test("c2_read_reuse");
    rready_percent = 100;
    for (int gap = 0; gap < 40; gap++) begin
      read(9, 64'h00_4000_0100, 4, 1, 1);
      repeat (gap) @(negedge clk);
      read(9, 64'h00_4000_0200, 4, 0, 1);
      read(10, 64'h00_4000_0300, 3, 3, 1);
    end
    wait_idle(40000);
    end_test("c2_read_reuse");

    // Writes of one ID to one tile, with other groups opening between them
    start_test("c4_same_id_same_tile");
    for (int round = 0; round < 20; round++) begin
      write_hold   = 1;
      request_hold = 1;
      for (int t = 0; t < 6; t++) begin
        write(8, 64'h00_9000_0000 + 64 * ((t / 2) % 2), 4, 1 + (t % 3), 1);
        for (int other = 0; other <= (t + round) % 2; other++) begin
          write(20 + 2 * t + other, 64'h01_1000_0000 + 4096 * (t % 7), 3, 2, 1);
        end
      end
      repeat (100) @(negedge clk);
      request_hold = 0;
      write_hold   = 0;
      wait_idle(40000);
    end
    read(8, 64'h00_9000_0000, 4, 15, 1);
    wait_idle(20000);
    end_test("c4_same_id_same_tile");

    // A 512-byte read held at R until both packets landed, then the same ID to another tile
    start_test("c3_split_read");
    rready_percent = 0;
    read(11, 64'h00_5000_0000, 4, 31, 1);
    repeat (300) @(negedge clk);
    rready_percent = 100;
    read(11, 64'h00_6000_0000, 4, 15, 1);
    wait_idle(20000);
    end_test("c3_split_read");

    // A decode error burst over two windows, then the same ID to the own tile
    start_test("c5_decode_error_order");
    write(12, 64'h10_0000_00C0, 4, 15, 1);
    write(12, longint'(OWN_NODE) << 28, 4, 1, 1);
    wait_idle(20000);
    if (error_events != 1) report_error($sformatf("%0d error events, expected 1", error_events));
    end_test("c5_decode_error_order");

    // Writes of two IDs to one address reach the memory in the reverse of their AW order,
    // then a read of a third ID must return what the memory kept
    start_test("two_id_same_address");
    for (int round = 0; round < 8; round++) begin
      longint start = 64'h00_B000_0000 + 64'(96 * round);
      int reversed;
      request_hold = 1;
      newest_first = 1;
      write(60, start, 4, 1 + round % 3, 1);
      write(61, start, 4, 1 + round % 3, 1);
      repeat (100) @(negedge clk);
      request_hold = 0;
      wait_idle(20000);
      newest_first = 0;
      reversed = count_reversed(start, 16 * (2 + round % 3), 60);
      if (reversed == 0) report_error($sformatf("round %0d: no byte kept the first write", round));
      read(62 + round % 2, start, 4, 1 + round % 3, 1);
      wait_idle(20000);
    end
    end_test("two_id_same_address");

    // One more AXI ID than the remap table holds waits for a free group in each direction
    start_test("remap_groups_full");
    group_limit();
    end_test("remap_groups_full");

    // Groups started toward one tile alternate their PATH
    start_test("group_path_split");
    group_paths();
    end_test("group_path_split");

    // A pending change stops acceptance but lets accepted bursts finish
    start_test("pending_change");
    fork
      write(1, 64'h00_1000_0000, 4, 63, 1);
      begin
        repeat (10) @(negedge clk);
        cfg_pending = 1'b1;
      end
    join
    begin
      int waited;
      waited = 0;
      while (!req_idle && waited < 20000) begin
        @(negedge clk);
        if (awready || arready) report_error("request accepted while a change is pending");
        waited++;
      end
    end
    cfg_pending = 1'b0;
    write(1, 64'h00_1000_1000, 4, 3, 1);
    wait_idle(20000);
    end_test("pending_change");

    // The regulator holds reads back and is charged what they carry
    start_test("regulator_hold");
    qos_rd_allow = 1'b0;
    fork
      for (int t = 0; t < 10; t++) read(t, 64'h00_2000_0000 + 64 * t, 4, 3, 1);
      begin
        repeat (100) @(negedge clk);
        if (expected_r[0].size() == 0) report_error("read not accepted");
        qos_rd_allow = 1'b1;
      end
    join
    wait_idle(20000);
    if (read_charge != read_flits_seen)
      report_error("read charge differs from the flits requested");
    end_test("regulator_hold");

    // Isolation in the middle of a write burst drops what was not injected
    start_test("isolation_mid_write");
    request_ready_percent = 0;
    fork
      begin
        fork
          write(2, 64'h00_3000_0000, 4, 255, 1);
          read(3, 64'h00_3000_1000, 4, 63, 1);
        join
      end
      begin
        repeat (80) @(negedge clk);
        tile_isolated = 1'b1;
      end
    join_any
    disable fork;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    request_ready_percent = 75;
    wvalid = 1'b0;
    w_count = aw_count;
    for (int i = 0; i < 256; i++) begin
      expected_r[i].delete();
      expected_b[i].delete();
      open_writes[i].delete();
    end
    outstanding_b = 0;
    begin
      int waited;
      waited = 0;
      while ((!req_idle || !rob_empty()) && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
    end
    if (!req_idle) report_error("request side not idle after isolation");
    repeat (50) @(negedge clk);
    if (isolated_requests > 2)
      report_error($sformatf("%0d packets injected while isolated", isolated_requests));
    tile_isolated = 1'b0;
    write(6, 64'h00_3000_3000, 4, 3, 1);
    wait_idle(20000);
    read(6, 64'h00_3000_3000, 4, 3, 1);
    wait_idle(20000);

    // Read back the dropped write, whose bytes may be old or new
    read(6, 64'h00_3000_0000, 4, 63, 1);
    wait_idle(20000);
    end_test("isolation_mid_write");

    // Single-beat reads and writes back to back, each channel accepting one request per cycle
    start_test("back_to_back_accept");
    request_ready_percent = 100;
    rready_percent = 100;
    bready_percent = 100;
    repeat (20) @(negedge clk);
    for (int t = 0; t < 16; t++) read(t % 4, 64'h00_4000_0000 + 16 * t, 4, 0, 1);
    wait_idle(20000);
    for (int t = 1; t < ar_cycles.size(); t++) begin
      if (ar_cycles[t] != ar_cycles[t-1] + 1)
        report_error(
            $sformatf(
            "AR %0d accepted %0d cycles after the one before", t, ar_cycles[t] - ar_cycles[t-1]));
    end
    if (ar_cycles.size() != 16) report_error($sformatf("%0d ARs seen", ar_cycles.size()));
    fork
      for (int t = 0; t < 6; t++) send_aw(t % 4, 64'h00_4000_1000 + 16 * t, 4, 0, 1);
      for (int t = 0; t < 6; t++) send_w(64'h00_4000_1000 + 16 * t, 4, 0, 1);
    join
    wait_idle(20000);
    for (int t = 1; t < aw_cycles.size(); t++) begin
      if (aw_cycles[t] != aw_cycles[t-1] + 1)
        report_error(
            $sformatf(
            "AW %0d accepted %0d cycles after the one before", t, aw_cycles[t] - aw_cycles[t-1]));
    end
    if (aw_cycles.size() != 6) report_error($sformatf("%0d AWs seen", aw_cycles.size()));
    for (int t = 0; t < 6; t++) read(1, 64'h00_4000_1000 + 16 * t, 4, 0, 1);
    wait_idle(20000);
    $display("  16 ARs over %0d cycles, 6 AWs over %0d cycles", ar_cycles[15] - ar_cycles[0] + 1,
             aw_cycles[5] - aw_cycles[0] + 1);

    // Full 256-byte writes back to back: the link drains each packet while the next one's
    // beats arrive, so W must take all 64 beats in consecutive cycles
    w_cycles.delete();
    fork
      for (int t = 0; t < 4; t++) send_aw(5, 64'h00_4000_2000 + 256 * t, 4, 15, 1);
      for (int t = 0; t < 4; t++) send_w(64'h00_4000_2000 + 256 * t, 4, 15, 1);
    join
    wait_idle(20000);
    $display("  64 W beats over %0d cycles", w_cycles[63] - w_cycles[0] + 1);
    if (w_cycles.size() != 64 || w_cycles[63] - w_cycles[0] != 63)
      report_error("W beats of back-to-back 256-byte writes were stalled");
    end_test("back_to_back_accept");

    // Hold lane 0 at the link: the groups opened after it take lane 1 and pass it
    start_test("lane_stall_passing");
    request_ready_percent = 100;
    lane_hold[0] = 1;
    repeat (20) @(negedge clk);
    for (int t = 0; t < 3; t++) write(8, 64'h00_5000_0000 + 256 * t, 4, 15, 1);
    repeat (20) @(negedge clk);
    lane_flits[0] = 0;
    lane_flits[1] = 0;
    for (int t = 0; t < 3; t++) write(9 + t, 64'h00_5000_1000 + 256 * t, 4, 15, 1);
    repeat (300) @(negedge clk);
    $display("  flits taken while lane 0 was held: lane 0 %0d, lane 1 %0d", lane_flits[0], lane_flits[1]);
    if (lane_flits[0] != 0) report_error("held lane sent flits");
    if (lane_flits[1] != 27)
      report_error($sformatf("%0d flits passed on lane 1, expected three packets of 9", lane_flits[1]));
    lane_hold[0] = 0;
    wait_idle(20000);
    for (int t = 0; t < 3; t++) read(8, 64'h00_5000_0000 + 256 * t, 4, 15, 1);
    for (int t = 0; t < 3; t++) read(9 + t, 64'h00_5000_1000 + 256 * t, 4, 15, 1);
    wait_idle(20000);
    end_test("lane_stall_passing");

    // The error log takes the most severe response of a split burst, once.
    // SLVERR windows land before DECERR windows, so a log of the first failure would differ.
    start_test("error_log_severity");
    inject_errors  = 1;
    in_order_reads = 1;
    begin
      struct {
        bit write;
        int id;
        longint start;
        int len;
        logic [1:0] resp;
      } cases[4] = '{
          '{0, 21, 64'h00_C000_0000, 47, 2'b11},
          '{1, 22, 64'h00_C000_1000, 47, 2'b11},
          '{0, 23, 64'h00_C000_2080, 15, 2'b10},
          '{1, 24, 64'h00_C000_3000, 15, 2'b00}
      };
      foreach (cases[c]) begin
        error_events = 0;
        if (cases[c].write) write(cases[c].id, cases[c].start, 4, cases[c].len, 1);
        else read(cases[c].id, cases[c].start, 4, cases[c].len, 1);
        wait_idle(20000);
        if (cases[c].resp == 2'b00) begin
          if (error_events != 0) report_error("error logged for an OKAY burst");
        end else if (error_events != 1) begin
          report_error($sformatf("case %0d logged %0d errors, expected 1", c, error_events));
        end else if (last_err_resp !== cases[c].resp || last_err_addr !== cases[c].start[39:0] ||
                     last_err_id !== cases[c].id[7:0] || last_err_write !== cases[c].write) begin
          report_error($sformatf(
                       "case %0d logged resp %0d addr %h id %0d write %0b",
                       c,
                       last_err_resp,
                       last_err_addr,
                       last_err_id,
                       last_err_write
                       ));
        end
      end
    end
    end_test("error_log_severity");

    // The two answers of a write split over an OKAY and an SLVERR window land in
    // consecutive cycles, in either order, and the one B carries SLVERR
    start_test("split_write_b_back_to_back");
    inject_errors  = 1;
    bready_percent = 100;
    for (int order = 0; order < 2; order++) begin
      int queued;
      int waited;
      write_land_cycles.delete();
      write_land_codes.delete();
      write_hold = 1;
      write(25, 64'h00_C000_00F0 + 64'h1000 * order, 4, 1, 1);
      queued = 0;
      waited = 0;
      while (queued < 2 && waited < 2000) begin
        @(negedge clk);
        waited++;
        queued = 0;
        for (int q = 0; q < 256; q++) queued += write_queue[q].size();
      end
      if (queued != 2) report_error($sformatf("%0d write answers queued, expected 2", queued));
      reverse_writes = order == 0;
      write_burst = 1;
      write_hold = 0;
      wait_idle(4000);
      write_burst = 0;
      reverse_writes = 0;
      if (write_land_cycles.size() != 2) begin
        report_error($sformatf("%0d write answers landed, expected 2", write_land_cycles.size()));
      end else begin
        if (write_land_cycles[1] != write_land_cycles[0] + 1)
          report_error($sformatf("write answers landed %0d cycles apart",
                                 write_land_cycles[1] - write_land_cycles[0]));
        if (write_land_codes[0] !== (order == 0 ? 2'b10 : 2'b00) ||
            write_land_codes[1] !== (order == 0 ? 2'b00 : 2'b10))
          report_error($sformatf("write answers landed as %0d then %0d",
                                 write_land_codes[0], write_land_codes[1]));
      end
    end
    end_test("split_write_b_back_to_back");

    // Odd-even mode keeps every path bit at zero
    start_test("odd_even_mode");
    cfg_mode = `MAR_MODE_OE;
    for (int t = 0; t < 60; t++) begin
      longint start;
      int size;
      int len;
      int burst;
      random_burst(start, size, len, burst);
      if ((t % 2) == 0) write(int'($urandom % 4), start, size, len, burst);
      else read(int'($urandom % 4), start, size, len, burst);
    end
    wait_idle(40000);
    cfg_mode = `MAR_MODE_DP;
    end_test("odd_even_mode");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

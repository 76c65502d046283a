// Target write response probe

`include "mar_defs.vh"

module mar_target_lane_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic s_flit_valid,
    input logic s_flit_lane,
    input logic s_flit_head,
    input logic [`MAR_FLIT_W-1:0] s_flit_data,
    input logic m_flit_valid,
    input logic m_flit_ready,
    input logic m_flit_lane,
    input logic m_flit_head,
    input logic [`MAR_FLIT_W-1:0] m_flit_data,
    input logic [`MAR_M_ID_W-1:0] m_axi_bid,
    input logic [`MAR_RESP_W-1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  import mar_tb_pkg::*;

  // Module variables, assigned before each use, since they keep no value between cycles
  int node;
  mar_lane_event_t entry;
  mar_packet_t packet;

  // Log the Bs the target takes, the decode-error writes it receives and the write responses it sends
  always @(posedge clk) begin : log_lanes
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    entry.cycle = mar_probe::mesh_cycle;
    if (rst_n && mar_probe::lane_log_on) begin
      if (m_axi_bvalid && m_axi_bready) begin
        entry.kind = MAR_LANE_MEMORY_B;
        entry.lane = -1;
        entry.id = int'(m_axi_bid[`MAR_AXI_ID_W-1:0]);
        entry.requester = int'(m_axi_bid[`MAR_M_ID_W-1:`MAR_AXI_ID_W]);
        entry.resp = m_axi_bresp;
        mar_probe::lane_events[node].push_back(entry);
      end
      if (s_flit_valid && s_flit_head && s_flit_data[`MAR_RT_HEADER] &&
          s_flit_data[`MAR_H_TYPE] == `MAR_PKT_WR_REQ && s_flit_data[`MAR_H_RESP] == `MAR_RESP_DECERR) begin
        packet = mar_flit::decode(s_flit_data);
        entry.kind = MAR_LANE_DECODE_ERROR;
        entry.lane = int'(s_flit_lane);
        entry.id = packet.axi_id;
        entry.requester = packet.src_y * mar_probe::mesh_x + packet.src_x;
        entry.resp = packet.resp;
        mar_probe::lane_events[node].push_back(entry);
      end
      if (m_flit_valid && m_flit_ready && m_flit_head && m_flit_data[`MAR_RT_HEADER] &&
          m_flit_data[`MAR_H_TYPE] == `MAR_PKT_WR_RSP) begin
        packet = mar_flit::decode(m_flit_data);
        entry.kind = MAR_LANE_RESPONSE;
        entry.lane = int'(m_flit_lane);
        entry.id = packet.axi_id;
        entry.requester = packet.dst_y * mar_probe::mesh_x + packet.dst_x;
        entry.resp = packet.resp;
        mar_probe::lane_events[node].push_back(entry);
      end
    end
  end

endmodule

bind mar_ni_tgt mar_target_lane_probe u_target_lane_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .s_flit_valid(s_flit_valid),
    .s_flit_lane(s_flit_lane),
    .s_flit_head(s_flit_head),
    .s_flit_data(s_flit_data),
    .m_flit_valid(m_flit_valid),
    .m_flit_ready(m_flit_ready),
    .m_flit_lane(m_flit_lane),
    .m_flit_head(m_flit_head),
    .m_flit_data(m_flit_data),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);

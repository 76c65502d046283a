// Write path stall probe

`include "mar_defs.vh"

module mar_write_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic aw_valid,
    input logic aw_admit,
    input logic entry_free,
    input logic group_hit,
    input logic group_same_destination,
    input logic group_free,
    input logic split_active,
    input logic split_done,
    input logic w_valid,
    input logic w_ready,
    input logic piece_active,
    input logic flit_room,
    input logic pkt_room,
    input logic [`MAR_LANES-1:0] pkt_valid,
    input logic [`MAR_LANES-1:0] pkt_dropped,
    input logic [`MAR_LANES-1:0] boundary,
    input logic wr_send,
    input logic wr_lane,
    input logic regulator_allow,
    input logic [`MAR_LANES-1:0] out_held,
    input logic [`MAR_LANES-1:0] drain,
    input logic [`MAR_LANES-1:0] data_valid,
    input logic [`MAR_LANES-1:0] data_send,
    input logic [`MAR_LANES-1:0] port_req_valid,
    input logic port_req_eligible,
    input logic port_req_grant,
    input logic [`MAR_OUTSTANDING-1:0] table_active
);
  import mar_tb_pkg::*;

  int node;

  always @(posedge clk) begin
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (rst_n) begin
      // Count why a staged AW waits for admission
      if (aw_admit) mar_perf::write_count[node][mar_perf::AW_ADMITTED]++;
      if (aw_valid && !aw_admit) begin
        mar_perf::write_count[node][mar_perf::AW_WAIT]++;
        if (!entry_free) mar_perf::write_count[node][mar_perf::AW_TABLE_FULL]++;
        else if (group_hit && !group_same_destination) mar_perf::write_count[node][mar_perf::AW_SAME_ID]++;
        else if (!group_hit && !group_free) mar_perf::write_count[node][mar_perf::AW_NO_GROUP]++;
        else if (split_active && !split_done) mar_perf::write_count[node][mar_perf::AW_SPLIT_BUSY]++;
      end

      // Count why W waits at the mesh side of the crossing
      if (w_valid && !w_ready) begin
        mar_perf::write_count[node][mar_perf::W_WAIT]++;
        if (!piece_active) mar_perf::write_count[node][mar_perf::W_NO_PIECE]++;
        else if (!flit_room) mar_perf::write_count[node][mar_perf::W_BUFFER_FULL]++;
        else if (!pkt_room) mar_perf::write_count[node][mar_perf::W_RECORDS_FULL]++;
      end

      // Count, per lane, why a complete packet waits for its head to go
      for (int lane = 0; lane < `MAR_LANES; lane++) begin
        if (pkt_valid[lane] && !pkt_dropped[lane] && !(wr_send && wr_lane == lane)) begin
          mar_perf::write_count[node][mar_perf::PKT_WAIT]++;
          if (!boundary[lane]) mar_perf::write_count[node][mar_perf::PKT_LINK_BUSY]++;
          else if (!regulator_allow) mar_perf::write_count[node][mar_perf::PKT_REGULATOR]++;
          else if (out_held[lane]) mar_perf::write_count[node][mar_perf::PKT_LINK_HELD]++;
        end

        // Count gaps inside a packet being sent on the lane
        if (!boundary[lane] && !drain[lane] && !data_send[lane]) begin
          mar_perf::write_count[node][mar_perf::DATA_GAP]++;
          if (!data_valid[lane]) mar_perf::write_count[node][mar_perf::DATA_EMPTY]++;
        end
      end

      // Count why the local link refuses a request flit
      if (port_req_valid != '0 && !port_req_grant) begin
        if (!port_req_eligible) mar_perf::write_count[node][mar_perf::PORT_NO_CREDIT]++;
        else mar_perf::write_count[node][mar_perf::PORT_RESPONSE]++;
      end

      // Sum write table occupancy
      mar_perf::write_count[node][mar_perf::TABLE_SUM] += $countones(table_active);
    end
  end

endmodule

bind mar_ni mar_write_probe u_write_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .aw_valid(u_req.u_wr.aw_valid),
    .aw_admit(u_req.u_wr.wr_admit),
    .entry_free(u_req.u_wr.u_wr_table.entry_free),
    .group_hit(u_req.u_wr.u_wr_table.u_group.hit),
    .group_same_destination(u_req.u_wr.u_wr_table.u_group.same_destination),
    .group_free(u_req.u_wr.u_wr_table.u_group.free),
    .split_active(u_req.u_wr.wr_active_reg),
    .split_done(u_req.u_wr.piece_ready && u_req.u_wr.wr_last),
    .w_valid(u_req.u_wr.s_axi_wvalid),
    .w_ready(u_req.u_wr.s_axi_wready),
    .piece_active(u_req.u_wr.u_pack.active_reg),
    .flit_room(u_req.u_wr.u_pack.flit_room),
    .pkt_room(u_req.u_wr.u_pack.pkt_room),
    .pkt_valid(u_req.u_wr.pkt_valid),
    .pkt_dropped(u_req.u_wr.pkt_dropped),
    .boundary(u_req.boundary),
    .wr_send(u_req.wr_send),
    .wr_lane(u_req.wr_lane),
    .regulator_allow(u_req.u_wr.qos_wr_allow),
    .out_held(~u_req.out_free),
    .drain(u_req.drain_reg),
    .data_valid(u_req.data_valid),
    .data_send(u_req.data_send),
    .port_req_valid(u_port.s_req_flit_valid),
    .port_req_eligible(u_port.request_eligible),
    .port_req_grant(u_port.request_grant),
    .table_active(u_req.u_wr.u_wr_table.active_reg)
);

// Group issue and crossing entry probe

`include "mar_defs.vh"

module mar_crossing_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic b_valid,
    input logic b_ready,
    input logic [`MAR_AXI_ID_W-1:0] b_id,
    input logic r_valid,
    input logic r_ready,
    input logic r_last,
    input logic [`MAR_AXI_ID_W-1:0] r_id,
    input logic aw_issue,
    input logic [`MAR_AXI_ID_W-1:0] aw_issue_id,
    input logic ar_issue,
    input logic [`MAR_AXI_ID_W-1:0] ar_issue_id
);
  import mar_tb_pkg::*;

  int node;

  // Log each B and RLAST beat written into the crossing toward the tile, per group
  always @(posedge clk) begin
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (rst_n && mar_probe::group_events_on) begin
      if (b_valid && b_ready) mar_probe::crossing_entries[{1'b1, 8'(node), 8'(b_id)}].push_back(mar_probe::mesh_cycle);
      if (r_valid && r_ready && r_last)
        mar_probe::crossing_entries[{1'b0, 8'(node), 8'(r_id)}].push_back(mar_probe::mesh_cycle);
    end
  end

  // Log each request as it takes its outstanding entry, which is when it joins or starts its group
  always @(posedge clk) begin
    if (rst_n && mar_probe::group_events_on) begin
      if (aw_issue) mar_probe::group_issues[{1'b1, 8'(node), 8'(aw_issue_id)}].push_back(mar_probe::mesh_cycle);
      if (ar_issue) mar_probe::group_issues[{1'b0, 8'(node), 8'(ar_issue_id)}].push_back(mar_probe::mesh_cycle);
    end
  end

endmodule

bind mar_ni mar_crossing_probe u_crossing_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .b_valid(u_cdc.m_req_bvalid),
    .b_ready(u_cdc.m_req_bready),
    .b_id(u_cdc.m_req_bid),
    .r_valid(u_cdc.m_req_rvalid),
    .r_ready(u_cdc.m_req_rready),
    .r_last(u_cdc.m_req_rlast),
    .r_id(u_cdc.m_req_rid),
    .aw_issue(u_req.u_wr.u_wr_table.admit_valid),
    .aw_issue_id(u_req.u_wr.u_wr_table.admit_id),
    .ar_issue(u_req.u_rd.u_rd_table.admit_valid),
    .ar_issue_id(u_req.u_rd.u_rd_table.admit_id)
);

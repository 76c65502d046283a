// Request lane probe

`include "mar_defs.vh"

module mar_lane_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic inject_valid,
    input logic inject_head,
    input logic [`MAR_VC_W-1:0] inject_vc,
    input logic [`MAR_FLIT_W-1:0] inject_data
);
  import mar_tb_pkg::*;

  // Module variables, assigned before each use, since they keep no value between cycles
  int node;
  int id;
  int lane;

  // Note the lane of each write head injected here, per AXI ID
  always @(posedge clk) begin : count
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (rst_n && inject_valid && inject_head && inject_data[`MAR_H_TYPE] == `MAR_PKT_WR_REQ) begin
      id   = int'(inject_data[`MAR_H_AXI_ID]);
      lane = int'(inject_vc[`MAR_VC_LANE]);
      if (mar_perf::write_heads[node][id][0] + mar_perf::write_heads[node][id][1] != 0 &&
          mar_perf::last_lane[node][id] != lane)
        mar_perf::lane_changes[node][id]++;
      mar_perf::write_heads[node][id][lane]++;
      mar_perf::last_lane[node][id] = lane;
    end
  end

endmodule

bind mar_router mar_lane_probe u_lane_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .inject_valid(s_flit_valid),
    .inject_head(s_flit_head),
    .inject_vc(s_flit_vc),
    .inject_data(s_flit_data)
);

// Allocation loss probe

`include "mar_defs.vh"

module mar_alloc_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] sa_request,
    input logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input logic [`MAR_PORTS-1:0] used,
    input logic [`MAR_PORTS-1:0] out_fire,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] vc_routing,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] front_strict,
    input logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] route_port,
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] busy,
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
  int index;
  bit ready;
  bit missed;

  always @(posedge clk) begin : count
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (rst_n) begin

      // Note the lane of each write head injected here, per AXI ID
      if (inject_valid && inject_head && inject_data[`MAR_H_TYPE] == `MAR_PKT_WR_REQ) begin
        id   = int'(inject_data[`MAR_H_AXI_ID]);
        lane = int'(inject_vc[`MAR_VC_LANE]);
        if (mar_perf::write_heads[node][id][0] + mar_perf::write_heads[node][id][1] != 0 &&
            mar_perf::last_lane[node][id] != lane)
          mar_perf::lane_changes[node][id]++;
        mar_perf::write_heads[node][id][lane]++;
        mar_perf::last_lane[node][id] = lane;
      end
      for (int p = 0; p < `MAR_PORTS; p++) begin
        ready  = 0;
        missed = 0;

        // Count inputs that send nothing while a VC could have gone to an idle output
        for (int v = 0; v < `MAR_NUM_VC; v++) begin
          index = p * `MAR_NUM_VC + v;
          if (sa_request[index] && (vc_active[index] || vca_grant[index])) begin
            ready = 1;
            for (int o = 0; o < `MAR_PORTS; o++)
            if (sa_port[index*`MAR_PORTS+o] && (o != p || o == `MAR_PORT_LOCAL) && !out_fire[o])
              missed = 1;
          end
        end
        if (ready) mar_perf::alloc_count[node][mar_perf::INPUT_READY]++;
        if (ready && missed && !used[p]) mar_perf::alloc_count[node][mar_perf::INPUT_MISSED]++;

        // Count strict request heads that wait for their own lane while the other lane is free
        for (int v = 0; v < 2; v++) begin
          index = p * `MAR_NUM_VC + v;
          if (vc_routing[index] && front_strict[index] && !vca_grant[index]) begin
            mar_perf::alloc_count[node][mar_perf::STRICT_WAIT]++;
            for (int o = 0; o < `MAR_PORTS; o++)
            if (route_port[index*`MAR_PORTS+o] && busy[o*`MAR_NUM_VC+v] && !busy[o*`MAR_NUM_VC+(1-v)])
              mar_perf::alloc_count[node][mar_perf::STRICT_OTHER_FREE]++;
          end
        end
      end
    end
  end

endmodule

bind mar_router mar_alloc_probe u_alloc_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .sa_request(sa_request),
    .sa_port(sa_port),
    .vc_active(vc_active),
    .vca_grant(vca_grant),
    .used(u_swa.used),
    .out_fire(u_swa.out_fire),
    .vc_routing(vc_routing),
    .front_strict(front_strict),
    .route_port(route_port),
    .busy(u_vca.busy_reg),
    .inject_valid(s_flit_valid[`MAR_PORT_LOCAL]),
    .inject_head(s_flit_head[`MAR_PORT_LOCAL]),
    .inject_vc(s_flit_vc[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W]),
    .inject_data(s_flit_data[`MAR_PORT_LOCAL*`MAR_FLIT_W+:`MAR_FLIT_W])
);

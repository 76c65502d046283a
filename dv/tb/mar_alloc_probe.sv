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
    input logic [`MAR_PORTS*`MAR_NUM_VC-1:0] busy
);
  import mar_tb_pkg::*;

  // Module variables, assigned before each use, since they keep no value between cycles
  int node;
  int index;
  bit ready;
  bit missed;

  always @(posedge clk) begin : count
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    mar_perf::alloc_sampled = 1;
    if (rst_n) begin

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
    .busy(u_vca.busy_reg)
);

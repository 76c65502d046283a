// Reorder buffer slot probe

`include "mar_defs.vh"

module mar_rob_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic [`MAR_ROB_SLOT_W:0] used
);
  import mar_tb_pkg::*;

  always @(posedge clk) begin
    mar_perf::rob_used[int'(node_y)*mar_probe::mesh_x+int'(node_x)] = rst_n ? int'(used) : 0;
    mar_perf::rob_sampled = 1;
  end

endmodule

bind mar_ni mar_rob_probe u_rob_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .used(u_rob.u_alloc.used)
);

// Target read table probe

`include "mar_defs.vh"

module mar_trip_probe #(
    parameter SLOTS = 4,
    parameter SLOT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic alloc_valid,
    input logic [SLOT_W-1:0] alloc_slot,
    input logic alloc_memory,
    input logic [`MAR_M_ID_W-1:0] alloc_id,
    input logic [`MAR_FLIT_W-1:0] alloc_head,
    input logic [SLOTS-1:0] hit,
    input logic r_last,
    input logic release_take,
    input logic [SLOT_W-1:0] release_slot
);
  import mar_tb_pkg::*;

  // Module variables, assigned before each use, since they keep no value between cycles
  int node;

  always @(posedge clk) begin : stamp
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (rst_n && mar_perf::trips_on) begin

      // Note the last beat of a read before its slot is taken again
      if (r_last)
        for (int slot = 0; slot < SLOTS; slot++) if (hit[slot]) mar_perf::note_target_slot(node, slot, mar_trip::RESPONSE_DONE);
      if (release_take) mar_perf::note_target_slot(node, int'(release_slot), mar_trip::RESPONSE_RELEASED);
      if (alloc_valid) mar_perf::note_target_accepted(node, int'(alloc_slot), alloc_head[`MAR_H_TAG], alloc_id, alloc_memory);
    end
  end

endmodule

bind mar_ni_tgt mar_trip_probe #(
    .SLOTS(READ_PACKETS),
    .SLOT_W($clog2(READ_PACKETS))
) u_trip_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_x(node_x),
    .node_y(node_y),
    .alloc_valid(u_rtab.alloc_valid),
    .alloc_slot(u_rtab.alloc_slot),
    .alloc_memory(u_rtab.alloc_memory),
    .alloc_id(u_rtab.alloc_id),
    .alloc_head(u_rtab.alloc_head),
    .hit(u_rtab.hit),
    .r_last(u_rtab.r_last_reg),
    .release_take(u_rtab.release_take),
    .release_slot(u_rtab.release_slot)
);

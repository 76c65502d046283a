// Address map decode

`include "mar_defs.vh"

module mar_ni_req_decode #(
    parameter MESH_X  = 6,
    parameter MESH_Y  = 6,
    parameter SHIFT_W = 6
) (
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire [`MAR_ADDR_W-1:0] addr,
    input wire cfg_tile_win_en,
    input wire [`MAR_ADDR_W-1:0] cfg_tile_base,
    input wire [SHIFT_W-1:0] cfg_tile_shift,
    input wire cfg_ilv_en,
    input wire [`MAR_ADDR_W-1:0] cfg_ilv_base,
    input wire [SHIFT_W-1:0] cfg_ilv_shift,
    input wire [4*`MAR_NODE_W-1:0] cfg_ilv_tiles,
    input wire [1:0] cfg_ilv_count,
    output wire [`MAR_COORD_W-1:0] dst_x,
    output wire [`MAR_COORD_W-1:0] dst_y,
    output wire [`MAR_NODE_W-1:0] dst_node,
    output wire decode_error
);

  localparam TILES = MESH_X * MESH_Y;
  localparam TILE_FIELD_W = 6;
  localparam GRANULE_LSB = 12;

  // Index to coordinates, constant table
  wire [`MAR_COORD_W-1:0] table_x[0:(1<<`MAR_NODE_W)-1];
  wire [`MAR_COORD_W-1:0] table_y[0:(1<<`MAR_NODE_W)-1];

  genvar k;
  generate
    for (k = 0; k < (1 << `MAR_NODE_W); k = k + 1) begin : g_table
      localparam integer X = k % MESH_X;
      localparam integer Y = k / MESH_X;
      assign table_x[k] = X[`MAR_COORD_W-1:0];
      assign table_y[k] = Y[`MAR_COORD_W-1:0];
    end
  endgenerate

  wire [`MAR_ADDR_W-1:0] ilv_mask;
  wire ilv_hit;
  wire [1:0] granule;
  wire [1:0] ilv_pick;
  wire [`MAR_NODE_W-1:0] ilv_node;
  wire ilv_valid;
  wire [SHIFT_W:0] tile_high;
  wire [`MAR_ADDR_W-1:0] tile_mask;
  wire tile_hit;
  // Only the index field above the shift is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_ADDR_W-1:0] tile_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TILE_FIELD_W-1:0] tile_index;
  wire tile_valid;
  wire [`MAR_NODE_W-1:0] own_node;
  wire [`MAR_NODE_W-1:0] pick_node;

  // Check the interleaved window
  assign ilv_mask = {`MAR_ADDR_W{1'b1}} << cfg_ilv_shift;
  assign ilv_hit = cfg_ilv_en && (((addr ^ cfg_ilv_base) & ilv_mask) == {`MAR_ADDR_W{1'b0}});
  assign granule = addr[GRANULE_LSB+1:GRANULE_LSB];

  // Pick the memory tile by granule
  assign ilv_pick = (cfg_ilv_count == 2'd0) ? 2'd0 : (cfg_ilv_count == 2'd1) ? {1'b0, granule[0]} : granule;
  assign ilv_node = cfg_ilv_tiles[ilv_pick*`MAR_NODE_W+:`MAR_NODE_W];
  assign ilv_valid = ilv_node < TILES;

  // Check the tile window
  assign tile_high = {1'b0, cfg_tile_shift} + 7'd6;
  assign tile_mask = {`MAR_ADDR_W{1'b1}} << tile_high;
  assign tile_hit = cfg_tile_win_en && (((addr ^ cfg_tile_base) & tile_mask) == {`MAR_ADDR_W{1'b0}});
  assign tile_shifted = addr >> cfg_tile_shift;
  assign tile_index = tile_shifted[TILE_FIELD_W-1:0];
  assign tile_valid = tile_index < TILES;

  // Resolve, a miss goes to the own node
  assign own_node = node_y * MESH_X[`MAR_NODE_W-1:0] + {{(`MAR_NODE_W - `MAR_COORD_W) {1'b0}}, node_x};
  assign decode_error = ilv_hit ? !ilv_valid : !(tile_hit && tile_valid);
  assign pick_node = ilv_hit ? ilv_node : tile_index;
  assign dst_node = decode_error ? own_node : pick_node;
  assign dst_x = decode_error ? node_x : table_x[pick_node];
  assign dst_y = decode_error ? node_y : table_y[pick_node];

endmodule

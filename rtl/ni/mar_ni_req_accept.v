// Address channel acceptance

`include "mar_defs.vh"

module mar_ni_req_accept #(
    parameter MESH_X  = 6,
    parameter MESH_Y  = 6,
    parameter SHIFT_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire cfg_tile_win_en,
    input wire [`MAR_ADDR_W-1:0] cfg_tile_base,
    input wire [SHIFT_W-1:0] cfg_tile_shift,
    input wire cfg_ilv_en,
    input wire [`MAR_ADDR_W-1:0] cfg_ilv_base,
    input wire [SHIFT_W-1:0] cfg_ilv_shift,
    input wire [4*`MAR_NODE_W-1:0] cfg_ilv_tiles,
    input wire [1:0] cfg_ilv_count,
    input wire cfg_pending,
    input wire tile_isolated,
    input wire tile_was_isolated,
    input wire [`MAR_AXI_ID_W-1:0] s_axi_axid,
    input wire [`MAR_ADDR_W-1:0] s_axi_axaddr,
    input wire [`MAR_LEN_W-1:0] s_axi_axlen,
    input wire [`MAR_SIZE_W-1:0] s_axi_axsize,
    input wire [`MAR_BURST_W-1:0] s_axi_axburst,
    input wire s_axi_axlock,
    input wire [`MAR_CACHE_W-1:0] s_axi_axcache,
    input wire [`MAR_PROT_W-1:0] s_axi_axprot,
    input wire [`MAR_QOS_W-1:0] s_axi_axqos,
    input wire [`MAR_REGION_W-1:0] s_axi_axregion,
    input wire s_axi_axvalid,
    output wire s_axi_axready,
    output wire m_valid,
    input wire m_ready,
    output wire [`MAR_AXI_ID_W-1:0] m_id,
    output wire [`MAR_ADDR_W-1:0] m_addr,
    output wire [`MAR_LEN_W-1:0] m_len,
    output wire [`MAR_SIZE_W-1:0] m_size,
    output wire [`MAR_BURST_W-1:0] m_burst,
    output wire [$clog2(`MAR_PKT_BYTES)-1:0] m_wrap,
    output wire m_lock,
    output wire [`MAR_CACHE_W-1:0] m_cache,
    output wire [`MAR_PROT_W-1:0] m_prot,
    output wire [`MAR_QOS_W-1:0] m_qos,
    output wire [`MAR_REGION_W-1:0] m_region,
    output wire [`MAR_COORD_W-1:0] m_dst_x,
    output wire [`MAR_COORD_W-1:0] m_dst_y,
    output wire [`MAR_NODE_W-1:0] m_node,
    output wire m_decerr,
    output wire [`MAR_LEN_W-1:0] m_piece_len,
    output wire [`MAR_FLITS_W-1:0] m_piece_flits,
    output wire m_piece_last,
    output wire [`MAR_ADDR_W-1:0] m_after_addr,
    output wire [`MAR_LEN_W:0] m_after_left,
    output wire busy
);

  localparam WINDOW_W = $clog2(`MAR_PKT_BYTES);

  // Staged request fields and first piece, low to high
  localparam S_AFTER_LEFT = 0;
  localparam S_AFTER_ADDR = S_AFTER_LEFT + `MAR_LEN_W + 1;
  localparam S_LAST = S_AFTER_ADDR + `MAR_ADDR_W;
  localparam S_FLITS = S_LAST + 1;
  localparam S_PIECE_LEN = S_FLITS + `MAR_FLITS_W;
  localparam S_WRAP = S_PIECE_LEN + `MAR_LEN_W;
  localparam S_DECERR = S_WRAP + WINDOW_W;
  localparam S_NODE = S_DECERR + 1;
  localparam S_DST_Y = S_NODE + `MAR_NODE_W;
  localparam S_DST_X = S_DST_Y + `MAR_COORD_W;
  localparam S_REGION = S_DST_X + `MAR_COORD_W;
  localparam S_QOS = S_REGION + `MAR_REGION_W;
  localparam S_PROT = S_QOS + `MAR_QOS_W;
  localparam S_CACHE = S_PROT + `MAR_PROT_W;
  localparam S_LOCK = S_CACHE + `MAR_CACHE_W;
  localparam S_BURST = S_LOCK + 1;
  localparam S_SIZE = S_BURST + `MAR_BURST_W;
  localparam S_LEN = S_SIZE + `MAR_SIZE_W;
  localparam S_ADDR = S_LEN + `MAR_LEN_W;
  localparam S_ID = S_ADDR + `MAR_ADDR_W;
  localparam STAGE_W = S_ID + `MAR_AXI_ID_W;

  // Staged requests, the older one always at the head
  reg head_valid_reg;
  reg [STAGE_W-1:0] head_reg;
  reg spare_valid_reg;
  reg [STAGE_W-1:0] spare_reg;

  wire [`MAR_COORD_W-1:0] decode_x;
  wire [`MAR_COORD_W-1:0] decode_y;
  wire [`MAR_NODE_W-1:0] decode_node;
  wire decode_error;
  wire [WINDOW_W-1:0] wrap_mask;
  wire [`MAR_LEN_W:0] left;
  wire [`MAR_LEN_W:0] beats;
  wire [`MAR_LEN_W-1:0] piece_len;
  wire [`MAR_FLITS_W-1:0] piece_flits;
  wire [`MAR_ADDR_W-1:0] next_addr;
  wire piece_last;
  wire [STAGE_W-1:0] stage_in;
  wire stage_push;
  wire stage_pop;
  wire head_load;
  wire head_from_spare;
  wire spare_load;

  // Decode on acceptance, the map cannot change while a request is staged
  mar_ni_req_decode #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SHIFT_W(SHIFT_W)
  ) u_decode (
      .node_x(node_x),
      .node_y(node_y),
      .addr(s_axi_axaddr),
      .cfg_tile_win_en(cfg_tile_win_en),
      .cfg_tile_base(cfg_tile_base),
      .cfg_tile_shift(cfg_tile_shift),
      .cfg_ilv_en(cfg_ilv_en),
      .cfg_ilv_base(cfg_ilv_base),
      .cfg_ilv_shift(cfg_ilv_shift),
      .cfg_ilv_tiles(cfg_ilv_tiles),
      .cfg_ilv_count(cfg_ilv_count),
      .dst_x(decode_x),
      .dst_y(decode_y),
      .dst_node(decode_node),
      .decode_error(decode_error)
  );

  // Take the wrap mask ahead of the stage
  assign wrap_mask = ((s_axi_axlen + 1'b1) << s_axi_axsize) - 1'b1;

  // Cut the first piece on acceptance and stage it with the request.
  // Admission is decided late in the cycle, so it only selects the staged piece and never
  // waits for the split.
  assign left = {1'b0, s_axi_axlen} + 1'b1;

  mar_ni_req_split #(
      .WINDOW_W(WINDOW_W)
  ) u_split (
      .addr(s_axi_axaddr),
      .left(left),
      .size(s_axi_axsize),
      .burst(s_axi_axburst),
      .wrap_mask(wrap_mask),
      .beats(beats),
      .len(piece_len),
      .flits(piece_flits),
      .next_addr(next_addr),
      .last(piece_last)
  );

  // Stage two requests so that one can be accepted while the other is admitted.
  // READY comes from the registered spare slot only, to keep it off the admission path.
  assign s_axi_axready = !spare_valid_reg && !cfg_pending && !tile_isolated;

  assign stage_in = {
    s_axi_axid,
    s_axi_axaddr,
    s_axi_axlen,
    s_axi_axsize,
    s_axi_axburst,
    s_axi_axlock,
    s_axi_axcache,
    s_axi_axprot,
    s_axi_axqos,
    s_axi_axregion,
    decode_x,
    decode_y,
    decode_node,
    decode_error,
    wrap_mask,
    piece_len,
    piece_flits,
    piece_last,
    next_addr,
    left - beats
  };
  assign stage_push = s_axi_axvalid && s_axi_axready;
  assign stage_pop = head_valid_reg && (m_ready || tile_isolated);

  // Keep the head in one register, so admission reads it without a pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (stage_pop) begin
      head_valid_reg  <= spare_valid_reg || stage_push;
      spare_valid_reg <= 1'b0;
    end else if (stage_push) begin
      head_valid_reg  <= 1'b1;
      spare_valid_reg <= head_valid_reg;
    end
  end

  assign head_load = stage_pop || (stage_push && !head_valid_reg);
  assign head_from_spare = stage_pop && spare_valid_reg;
  assign spare_load = stage_push && head_valid_reg && !stage_pop;

  always @(posedge clk) begin
    if (head_load) begin
      head_reg <= head_from_spare ? spare_reg : stage_in;
    end
    if (spare_load) begin
      spare_reg <= stage_in;
    end
  end


  // Drop staged requests while the tile is isolated
  assign m_valid = head_valid_reg && !tile_was_isolated;
  assign m_id = head_reg[S_ID+:`MAR_AXI_ID_W];
  assign m_addr = head_reg[S_ADDR+:`MAR_ADDR_W];
  assign m_len = head_reg[S_LEN+:`MAR_LEN_W];
  assign m_size = head_reg[S_SIZE+:`MAR_SIZE_W];
  assign m_burst = head_reg[S_BURST+:`MAR_BURST_W];
  assign m_wrap = head_reg[S_WRAP+:WINDOW_W];
  assign m_lock = head_reg[S_LOCK];
  assign m_cache = head_reg[S_CACHE+:`MAR_CACHE_W];
  assign m_prot = head_reg[S_PROT+:`MAR_PROT_W];
  assign m_qos = head_reg[S_QOS+:`MAR_QOS_W];
  assign m_region = head_reg[S_REGION+:`MAR_REGION_W];
  assign m_dst_x = head_reg[S_DST_X+:`MAR_COORD_W];
  assign m_dst_y = head_reg[S_DST_Y+:`MAR_COORD_W];
  assign m_node = head_reg[S_NODE+:`MAR_NODE_W];
  assign m_decerr = head_reg[S_DECERR];
  assign m_piece_len = head_reg[S_PIECE_LEN+:`MAR_LEN_W];
  assign m_piece_flits = head_reg[S_FLITS+:`MAR_FLITS_W];
  assign m_piece_last = head_reg[S_LAST];
  assign m_after_addr = head_reg[S_AFTER_ADDR+:`MAR_ADDR_W];
  assign m_after_left = head_reg[S_AFTER_LEFT+:`MAR_LEN_W+1];
  assign busy = head_valid_reg;

endmodule

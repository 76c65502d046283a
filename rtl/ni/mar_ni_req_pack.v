// Write data packing

`include "mar_defs.vh"

module mar_ni_req_pack #(
    parameter REC_W = 64,
    parameter LEVEL_W = 6,
    parameter WINDOW_W = $clog2(`MAR_PKT_BYTES)
) (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,
    input wire piece_valid,
    output wire piece_ready,
    input wire [WINDOW_W-1:0] piece_addr,
    input wire [`MAR_LEN_W:0] piece_beats,
    input wire [`MAR_SIZE_W-1:0] piece_size,
    input wire piece_fixed,
    input wire piece_drop_data,
    input wire piece_lane,
    input wire [REC_W-1:0] piece_record,
    input wire [`MAR_AXI_DATA_W-1:0] s_axi_wdata,
    input wire [`MAR_AXI_STRB_W-1:0] s_axi_wstrb,
    // WLAST follows from the beat count, the bound checker compares the two
    /* verilator lint_off UNUSEDSIGNAL */
    input wire s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    input wire m_pkt_lane,
    output wire [`MAR_LANES-1:0] m_pkt_valid,
    output wire [`MAR_LANES-1:0] m_pkt_dropped,
    input wire m_pkt_ready,
    output wire [REC_W-1:0] m_pkt_record,
    output wire [`MAR_FLITS_W-1:0] m_pkt_flits,
    output wire [`MAR_LANES-1:0] m_flit_valid,
    input wire [`MAR_LANES-1:0] m_flit_ready,
    output wire [`MAR_LANES*`MAR_FLIT_W-1:0] m_flit_data,
    output wire [`MAR_LANES*LEVEL_W-1:0] m_flit_level,
    output wire busy
);

  localparam WORD_LSB = 5;
  localparam HALF_BIT = 4;
  localparam LANE_W = 4;
  localparam BUFFER_FLITS = 32;
  localparam BUFFER_COUNT_W = LEVEL_W;
  localparam PKT_DEPTH = 4;
  localparam PKT_COUNT_W = 3;
  localparam PKT_W = REC_W + `MAR_FLITS_W + 1;

  // Piece being packed
  reg active_reg;
  reg [WINDOW_W-1:0] addr_reg;
  reg [`MAR_LEN_W:0] left_reg;
  reg [`MAR_SIZE_W-1:0] size_reg;
  reg fixed_reg;
  reg drop_data_reg;
  reg lane_reg;
  reg [REC_W-1:0] record_reg;
  reg [`MAR_FLITS_W-1:0] pushed_reg;

  // Flit being assembled
  reg open_reg;
  reg [`MAR_DATA_W-1:0] word_data_reg;
  reg [`MAR_STRB_W-1:0] word_strb_reg;

  wire flit_room;
  wire pkt_room;
  wire beat;
  wire last_beat;
  wire drop_piece;
  wire [WINDOW_W-1:0] size_mask;
  wire [WINDOW_W-1:0] aligned;
  wire [LANE_W-1:0] lane_low;
  wire [LANE_W-1:0] lane_high;
  wire [`MAR_AXI_STRB_W-1:0] lane_mask;
  wire [`MAR_AXI_STRB_W-1:0] beat_strb;
  wire [`MAR_STRB_W-1:0] placed_strb;
  wire [`MAR_STRB_W-1:0] base_strb;
  wire [`MAR_DATA_W-1:0] merged_data;
  wire [`MAR_STRB_W-1:0] merged_strb;
  wire [WINDOW_W-1:0] next_addr;
  wire closes;
  wire flit_push;
  wire pkt_push;
  wire [`MAR_FLITS_W-1:0] pkt_flits;
  wire [`MAR_LANES*PKT_W-1:0] pkt_head;
  wire [PKT_W-2:0] pkt_chosen;
  wire [`MAR_LANES*BUFFER_COUNT_W-1:0] flit_level;
  wire [`MAR_LANES*PKT_COUNT_W-1:0] pkt_level;
  wire [BUFFER_COUNT_W-1:0] lane_flit_level;
  wire [PKT_COUNT_W-1:0] lane_pkt_level;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_ready;
  wire [`MAR_LANES-1:0] pkt_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gate W on the room of the piece's own lane
  assign lane_flit_level = flit_level[lane_reg*BUFFER_COUNT_W+:BUFFER_COUNT_W];
  assign lane_pkt_level = pkt_level[lane_reg*PKT_COUNT_W+:PKT_COUNT_W];
  assign flit_room = lane_flit_level < BUFFER_FLITS;
  assign pkt_room = lane_pkt_level < PKT_DEPTH;
  assign s_axi_wready = active_reg && !tile_isolated && flit_room && pkt_room;
  assign beat = s_axi_wvalid && s_axi_wready;
  assign last_beat = left_reg == {{`MAR_LEN_W{1'b0}}, 1'b1};

  // Give up a piece whose beats will never come
  assign drop_piece = active_reg && tile_isolated && pkt_room;

  // Keep only the lanes this beat covers
  assign size_mask = ~({WINDOW_W{1'b1}} << size_reg);
  assign aligned = addr_reg & ~size_mask;
  assign lane_low = addr_reg[LANE_W-1:0];
  assign lane_high = aligned[LANE_W-1:0] + size_mask[LANE_W-1:0];
  assign lane_mask = ({`MAR_AXI_STRB_W{1'b1}} << lane_low) & ({`MAR_AXI_STRB_W{1'b1}} >> (4'd15 - lane_high));
  assign beat_strb = s_axi_wstrb & lane_mask;
  assign placed_strb = addr_reg[HALF_BIT] ? {beat_strb, {`MAR_AXI_STRB_W{1'b0}}} : {{`MAR_AXI_STRB_W{1'b0}}, beat_strb};

  // Merge the beat into its word by strobe
  assign base_strb = open_reg ? word_strb_reg : {`MAR_STRB_W{1'b0}};
  assign merged_strb = base_strb | placed_strb;

  genvar k;
  generate
    for (k = 0; k < `MAR_STRB_W; k = k + 1) begin : g_merge
      assign merged_data[8*k+:8] = placed_strb[k] ? s_axi_wdata[8*(k%`MAR_AXI_STRB_W)+:8] : word_data_reg[8*k+:8];
    end
  endgenerate

  // Close the word when the next beat leaves it
  assign next_addr = fixed_reg ? addr_reg : aligned + size_mask + 1'b1;
  assign closes = fixed_reg || last_beat || (next_addr[WINDOW_W-1:WORD_LSB] != addr_reg[WINDOW_W-1:WORD_LSB]);
  assign flit_push = beat && closes && !drop_data_reg;
  assign pkt_push = (beat && last_beat) || drop_piece;
  assign pkt_flits = pushed_reg + {{(`MAR_FLITS_W - 1) {1'b0}}, flit_push};

  assign piece_ready = !active_reg || (beat && last_beat) || drop_piece;

  // Step the piece
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      open_reg   <= 1'b0;
      pushed_reg <= {`MAR_FLITS_W{1'b0}};
    end else begin
      if (piece_ready) begin
        active_reg <= piece_valid;
        open_reg   <= 1'b0;
        pushed_reg <= {`MAR_FLITS_W{1'b0}};
      end else if (beat) begin
        open_reg   <= !closes;
        pushed_reg <= pkt_flits;
      end
    end
  end

  always @(posedge clk) begin
    if (piece_ready && piece_valid) begin
      addr_reg      <= piece_addr;
      left_reg      <= piece_beats;
      size_reg      <= piece_size;
      fixed_reg     <= piece_fixed;
      drop_data_reg <= piece_drop_data;
      lane_reg      <= piece_lane;
      record_reg    <= piece_record;
    end else if (beat) begin
      addr_reg <= next_addr;
      left_reg <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      word_data_reg <= merged_data;
      word_strb_reg <= merged_strb;
    end
  end

  // Packed data flits per lane, in RAM banks behind short register queues
  assign data_ready = lane_flit_level != BUFFER_FLITS[BUFFER_COUNT_W-1:0];

  mar_ni_req_buffer #(
      .FLITS  (BUFFER_FLITS),
      .COUNT_W(BUFFER_COUNT_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(flit_push),
      .s_lane(lane_reg),
      .s_data(merged_data),
      .s_strb(merged_strb),
      .m_valid(m_flit_valid),
      .m_ready(m_flit_ready),
      .m_flit(m_flit_data),
      .level(flit_level)
  );

  // Packets whose data is all buffered, per lane
  genvar lane;
  generate
    for (lane = 0; lane < `MAR_LANES; lane = lane + 1) begin : g_packets
      mar_fifo #(
          .WIDTH  (PKT_W),
          .DEPTH  (PKT_DEPTH),
          .COUNT_W(PKT_COUNT_W)
      ) u_packets (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(pkt_push && (lane_reg == lane)),
          .s_ready(pkt_ready[lane]),
          .s_data({drop_piece, pkt_flits, record_reg}),
          .m_valid(m_pkt_valid[lane]),
          .m_ready(m_pkt_ready && (m_pkt_lane == lane)),
          .m_data(pkt_head[lane*PKT_W+:PKT_W]),
          .level(pkt_level[lane*PKT_COUNT_W+:PKT_COUNT_W])
      );

      assign m_pkt_dropped[lane] = pkt_head[lane*PKT_W+PKT_W-1];
    end
  endgenerate

  // Show the record of the lane chosen for the next head
  assign pkt_chosen = pkt_head[m_pkt_lane*PKT_W+:PKT_W-1];
  assign m_pkt_flits = pkt_chosen[REC_W+`MAR_FLITS_W-1:REC_W];
  assign m_pkt_record = pkt_chosen[REC_W-1:0];
  assign m_flit_level = flit_level;
  assign busy = active_reg || (|m_pkt_valid) || (|m_flit_valid);

endmodule

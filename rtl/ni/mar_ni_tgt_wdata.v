// Target write data unpacker

`include "mar_defs.vh"

module mar_ni_tgt_wdata (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,

    input wire cmd_valid,
    output wire cmd_ready,
    input wire cmd_lane,
    input wire cmd_drop,
    input wire [7:0] cmd_addr,
    input wire [`MAR_LEN_W-1:0] cmd_len,
    input wire [`MAR_SIZE_W-1:0] cmd_size,
    input wire [`MAR_BURST_W-1:0] cmd_burst,

    input wire [1:0] lane_valid,
    input wire [1:0] lane_tail,
    input wire [`MAR_FLIT_W-1:0] lane0_data,
    input wire [`MAR_FLIT_W-1:0] lane1_data,
    output wire [1:0] lane_pop,
    output wire [1:0] lane_owed,

    output wire [`MAR_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`MAR_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,

    output wire idle
);

  localparam CMD_W = 1 + 1 + 8 + `MAR_LEN_W + `MAR_SIZE_W + `MAR_BURST_W;

  reg [1:0] owed_reg;
  reg [1:0] owed_next;
  reg [`MAR_LEN_W-1:0] beat_count_reg;
  reg [7:0] beat_addr_reg;

  wire [CMD_W-1:0] queue_in;
  wire [CMD_W-1:0] queue_out;
  wire queue_valid;
  wire queue_pop;
  wire lane;
  wire drop;
  wire [7:0] start_addr;
  wire [`MAR_LEN_W-1:0] burst_len;
  wire [`MAR_SIZE_W-1:0] burst_size;
  wire [`MAR_BURST_W-1:0] burst_type;
  wire [7:0] addr;
  wire [7:0] size_mask;
  wire [7:0] aligned_addr;
  wire [7:0] next_addr;
  wire [`MAR_FLIT_W-1:0] flit;
  wire flit_valid;
  wire flit_tail;
  wire discard;
  wire last_beat;
  wire word_done;
  wire beat_fire;
  wire [`MAR_AXI_STRB_W-1:0] lane_span;
  // Status outputs of the FIFOs are read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_AXI_STRB_W-1:0] lane_mask;
  wire [`MAR_AXI_STRB_W-1:0] flit_strobe;

  // Queue write packets in AW order
  assign queue_in = {cmd_lane, cmd_drop, cmd_addr, cmd_len, cmd_size, cmd_burst};

  mar_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(cmd_valid),
      .s_ready(cmd_ready),
      .s_data(queue_in),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_out),
      .level(queue_level)
  );

  assign {lane, drop, start_addr, burst_len, burst_size, burst_type} = queue_out;

  // Select the current beat
  assign addr = (beat_count_reg == {`MAR_LEN_W{1'b0}}) ? start_addr : beat_addr_reg;
  assign size_mask = (8'd1 << burst_size) - 8'd1;
  assign aligned_addr = addr & ~size_mask;
  assign next_addr = (burst_type == `MAR_BURST_FIXED) ? addr : (aligned_addr + size_mask + 8'd1);
  assign flit = lane ? lane1_data : lane0_data;
  assign flit_valid = lane_valid[lane];
  assign flit_tail = lane_tail[lane];

  // Drop packets flit by flit up to the tail flag, so a packet cut off by
  // isolation in the middle of a word is still consumed to its end.
  assign discard = drop || tile_isolated;
  assign last_beat = discard ? flit_tail : (beat_count_reg == burst_len);
  assign word_done = last_beat || discard || (burst_type == `MAR_BURST_FIXED) ||
      (next_addr[7:5] != addr[7:5]);
  assign beat_fire = queue_valid && flit_valid && (discard || m_axi_wready);
  assign queue_pop = beat_fire && last_beat;
  assign lane_pop[0] = beat_fire && word_done && !lane;
  assign lane_pop[1] = beat_fire && word_done && lane;

  // Take the beat lanes from the flit
  assign lane_span = ~({`MAR_AXI_STRB_W{1'b1}} << (5'd1 << burst_size)) << aligned_addr[3:0];
  assign lane_mask = lane_span & ({`MAR_AXI_STRB_W{1'b1}} << addr[3:0]);
  assign flit_strobe = addr[4] ? flit[`MAR_DATA_W+`MAR_STRB_W-1:`MAR_DATA_W+`MAR_AXI_STRB_W] :
      flit[`MAR_DATA_W+`MAR_AXI_STRB_W-1:`MAR_DATA_W];

  assign m_axi_wvalid = queue_valid && flit_valid && !discard;
  assign m_axi_wdata = addr[4] ? flit[`MAR_DATA_W-1:`MAR_AXI_DATA_W] : flit[`MAR_AXI_DATA_W-1:0];
  assign m_axi_wstrb = flit_strobe & lane_mask;
  assign m_axi_wlast = last_beat;

  // Track lanes that still owe data flits
  always @(*) begin
    owed_next = owed_reg;
    if (queue_pop) begin
      owed_next[lane] = 1'b0;
    end
    if (cmd_valid && cmd_ready) begin
      owed_next[cmd_lane] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= 2'b00;
      beat_count_reg <= {`MAR_LEN_W{1'b0}};
      beat_addr_reg <= 8'd0;
    end else begin
      owed_reg <= owed_next;
      if (beat_fire) begin
        beat_count_reg <= last_beat ? {`MAR_LEN_W{1'b0}} : beat_count_reg + 1'b1;
        beat_addr_reg  <= next_addr;
      end
    end
  end

  assign lane_owed = owed_reg;
  assign idle = !queue_valid;

endmodule

// Asynchronous FIFO

`include "mar_defs.vh"

module mar_cdc_fifo #(
    parameter WIDTH = 8
) (
    input wire wr_clk,
    input wire wr_rst_n,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire wr_frozen,
    output wire wr_open,
    input wire rd_clk,
    input wire rd_rst_n,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire rd_frozen,
    output wire rd_open
);

  localparam PTR_W = `MAR_CDC_PTR_W;
  localparam ADDR_W = PTR_W - 1;
  localparam DEPTH = `MAR_CDC_DEPTH;

  reg [WIDTH-1:0] store_reg[0:DEPTH-1];
  wire push;
  wire pop;
  wire full;
  wire empty;
  wire wr_flag;
  wire wr_ack;
  wire [PTR_W-1:0] wr_gray;
  wire [ADDR_W-1:0] wr_address;
  wire [PTR_W-1:0] rd_gray_sync;
  wire rd_flag;
  wire rd_ack;
  wire [PTR_W-1:0] rd_gray;
  wire [ADDR_W-1:0] rd_address;
  wire [PTR_W-1:0] wr_gray_sync;

  // Write half
  mar_cdc_side u_wr_side (
      .clk(wr_clk),
      .rst_n(wr_rst_n),
      .peer_rst_n(rd_rst_n),
      .advance(push),
      .peer_flag(rd_flag),
      .peer_ack(rd_ack),
      .peer_gray(rd_gray),
      .flag(wr_flag),
      .ack(wr_ack),
      .gray(wr_gray),
      .address(wr_address),
      .peer_gray_sync(rd_gray_sync),
      .frozen(wr_frozen),
      .open(wr_open)
  );

  assign full = wr_gray == {~rd_gray_sync[PTR_W-1:PTR_W-2], rd_gray_sync[PTR_W-3:0]};
  assign s_ready = wr_open && !full;
  assign push = s_valid && s_ready;

  always @(posedge wr_clk) begin
    if (push) begin
      store_reg[wr_address] <= s_data;
    end
  end

  // Read half
  mar_cdc_side u_rd_side (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .peer_rst_n(wr_rst_n),
      .advance(pop),
      .peer_flag(wr_flag),
      .peer_ack(wr_ack),
      .peer_gray(wr_gray),
      .flag(rd_flag),
      .ack(rd_ack),
      .gray(rd_gray),
      .address(rd_address),
      .peer_gray_sync(wr_gray_sync),
      .frozen(rd_frozen),
      .open(rd_open)
  );

  assign empty = rd_gray == wr_gray_sync;
  assign m_valid = rd_open && !empty;
  assign pop = m_valid && m_ready;
  assign m_data = store_reg[rd_address];

endmodule

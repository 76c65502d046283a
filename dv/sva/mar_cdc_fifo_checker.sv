// Asynchronous FIFO checker

`include "mar_defs.vh"

module mar_cdc_fifo_checker #(
    parameter WIDTH = 8
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic s_ready,
    input logic wr_open,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic rd_open,
    input logic [`MAR_CDC_PTR_W-1:0] wr_gray,
    input logic [`MAR_CDC_PTR_W-1:0] rd_gray
);

  // Start checking once both domains have been through reset, because the design's flops
  // start random. These flags are the only state here with an initial value.
  /* verilator lint_off PROCASSINIT */
  logic wr_started = 1'b0;
  logic rd_started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic started;

  always @(posedge wr_clk) begin
    if (!wr_rst_n) wr_started <= 1'b1;
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) rd_started <= 1'b1;
  end

  assign started = wr_started && rd_started;

  // Closed halves accept and present nothing
  wr_closed_not_ready :
  assert property (@(posedge wr_clk) disable iff (!started) !wr_open |-> !s_ready);
  wr_reset_not_ready :
  assert property (@(posedge wr_clk) disable iff (!started) !wr_rst_n |-> !s_ready);
  rd_closed_not_valid :
  assert property (@(posedge rd_clk) disable iff (!started) !rd_open |-> !m_valid);
  rd_reset_not_valid :
  assert property (@(posedge rd_clk) disable iff (!started) !rd_rst_n |-> !m_valid);

  // Hold a presented entry until it is taken or the half closes
  rd_valid_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !started)
      (m_valid && !m_ready) |=> (m_valid && $stable(
      m_data
  )) || !rd_open);

  // Gray pointers step one bit at a time, except when the other half is closed
  wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!started) ($countones(
      wr_gray ^ $past(wr_gray)
  ) > 1) |-> !rd_open);
  rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!started) ($countones(
      rd_gray ^ $past(rd_gray)
  ) > 1) |-> !wr_open);

endmodule

bind mar_cdc_fifo mar_cdc_fifo_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .s_ready (s_ready),
    .wr_open (wr_open),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_data  (m_data),
    .rd_open (rd_open),
    .wr_gray (wr_gray),
    .rd_gray (rd_gray)
);

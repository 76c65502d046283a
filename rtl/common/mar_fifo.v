// Synchronous FIFO

module mar_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] level
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [  WIDTH-1:0] store_reg [0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] tail_reg;
  reg  [COUNT_W-1:0] count_reg;
  wire               push;
  wire               pop;

  assign s_ready = count_reg != DEPTH[COUNT_W-1:0];
  assign m_valid = count_reg != {COUNT_W{1'b0}};
  assign m_data  = store_reg[head_reg];
  assign level   = count_reg;
  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // Advance pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Write data
  always @(posedge clk) begin
    if (push) begin
      store_reg[tail_reg] <= s_data;
    end
  end

endmodule

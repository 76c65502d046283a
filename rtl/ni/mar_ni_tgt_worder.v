// Write answer order queue

module mar_ni_tgt_worder #(
    parameter WIDTH   = 4,
    parameter DEPTH   = 8,
    parameter PTR_W   = 3,
    parameter COUNT_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire             first_valid,
    input wire [WIDTH-1:0] first_data,
    input wire             second_valid,
    input wire [WIDTH-1:0] second_data,
    input wire             third_valid,
    input wire [WIDTH-1:0] third_data,

    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] level
);

  reg [WIDTH-1:0] store_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;
  wire [PTR_W-1:0] tail_plus_one;
  wire [PTR_W-1:0] second_tail;
  wire [PTR_W-1:0] third_tail;
  wire [COUNT_W-1:0] push_count;
  wire pop;

  assign m_valid = count_reg != {COUNT_W{1'b0}};
  assign m_data = store_reg[head_reg];
  assign level = count_reg;
  assign pop = m_valid && m_ready;
  assign tail_plus_one = tail_reg + 1'b1;
  assign push_count = {{(COUNT_W - 1) {1'b0}}, first_valid} +
      {{(COUNT_W - 1) {1'b0}}, second_valid} + {{(COUNT_W - 1) {1'b0}}, third_valid};
  assign second_tail = first_valid ? tail_plus_one : tail_reg;
  assign third_tail = second_valid ? second_tail + 1'b1 : second_tail;

  // Advance pointers and count. DEPTH is a power of two, so the pointers wrap
  // on their own. The caller reserves room, so there is no ready output.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      tail_reg <= tail_reg + push_count[PTR_W-1:0];
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + push_count - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // Write the entries in port order
  always @(posedge clk) begin
    if (first_valid) begin
      store_reg[tail_reg] <= first_data;
    end
    if (second_valid) begin
      store_reg[second_tail] <= second_data;
    end
    if (third_valid) begin
      store_reg[third_tail] <= third_data;
    end
  end

endmodule

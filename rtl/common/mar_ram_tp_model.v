// Two-port register file simulation model

module mar_ram_tp_model #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 288,
    parameter ADDR_W = 5
) (
    input wire clk,

    input wire              write,
    input wire [ADDR_W-1:0] write_addr,
    input wire [ WIDTH-1:0] write_data,

    input  wire              read,
    input  wire [ADDR_W-1:0] read_addr,
    output reg  [ WIDTH-1:0] read_data
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // Write one row
  always @(posedge clk) begin
    if (write) begin
      memory[write_addr] <= write_data;
    end
  end

  // Read one row a cycle after its address. The output is unknown after a cycle without a
  // read, as the macro's is, and a read of the row being written returns the old row.
  always @(posedge clk) begin
    if (read) begin
      read_data <= memory[read_addr];
    end else begin
      read_data <= {WIDTH{1'bx}};
    end
  end

endmodule

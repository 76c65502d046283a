// Two-port register file wrapper

module mar_ram_tp #(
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
    output wire [ WIDTH-1:0] read_data
);

`ifdef MAR_ASAP7_MACROS
  localparam MACRO_W = (DEPTH == 128) ? 64 : 46;
  localparam MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam FLOP_BITS = 4096;

  wire [MACROS*MACRO_W-1:0] macro_write_data;
  wire [MACROS*MACRO_W-1:0] macro_read_data;

  // Pad the row to a whole number of macros
  generate
    if (MACROS * MACRO_W > WIDTH) begin : g_pad
      assign macro_write_data = {{(MACROS * MACRO_W - WIDTH) {1'b0}}, write_data};
    end else begin : g_full
      assign macro_write_data = write_data;
    end
  endgenerate

  // Place the macros side by side, each holding a slice of every row
  genvar m;
  generate
    if (DEPTH == 32 && ADDR_W == 5) begin : g_fakeregfile
      for (m = 0; m < MACROS; m = m + 1) begin : g_slice
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (read),
            .raddr_in (read_addr),
            .rdata_out(macro_read_data[m*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (write),
            .waddr_in (write_addr),
            .wdata_in (macro_write_data[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end else if (DEPTH == 128 && ADDR_W == 7) begin : g_fakeregfile_128
      for (m = 0; m < MACROS; m = m + 1) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read),
            .raddr_in (read_addr),
            .rdata_out(macro_read_data[m*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (write),
            .waddr_in (write_addr),
            .wdata_in (macro_write_data[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end else if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      // Synthesis builds an array this small from flops, so the model is the design here
      mar_ram_tp_model #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_flops (
          .clk       (clk),
          .write     (write),
          .write_addr(write_addr),
          .write_data(write_data),
          .read      (read),
          .read_addr (read_addr),
          .read_data (macro_read_data[WIDTH-1:0])
      );
      if (MACROS * MACRO_W > WIDTH) begin : g_pad_read
        assign macro_read_data[MACROS*MACRO_W-1:WIDTH] = {(MACROS * MACRO_W - WIDTH) {1'b0}};
      end
    end else begin : g_unsupported
      mar_ram_tp_unsupported_size u_error ();
    end
  endgenerate

  assign read_data = macro_read_data[WIDTH-1:0];
`else
  mar_ram_tp_model #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_model (
      .clk       (clk),
      .write     (write),
      .write_addr(write_addr),
      .write_data(write_data),
      .read      (read),
      .read_addr (read_addr),
      .read_data (read_data)
  );
`endif

endmodule

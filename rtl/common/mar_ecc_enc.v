// SECDED encoder

module mar_ecc_enc #(
    parameter DATA_W  = 41,
    parameter CHECK_W = 7
) (
    input  wire [ DATA_W-1:0] data,
    // Hamming bit i (position 2^i) in bit i, overall parity in the top bit
    output wire [CHECK_W-1:0] check
);

  localparam HAMMING_W = CHECK_W - 1;
  localparam CODE_W = DATA_W + HAMMING_W;

  // Find the Hamming width the data width needs
  function integer hamming_width;
    input integer data_width;
    integer width;
    begin
      width = 1;
      while ((1 << width) < data_width + width + 1) begin
        width = width + 1;
      end
      hamming_width = width;
    end
  endfunction

  // Select the data bits that enter one check bit
  function [DATA_W-1:0] check_row;
    input integer row;
    integer position;
    integer index;
    integer weight;
    integer bit_index;
    begin
      check_row = {DATA_W{1'b0}};
      index = 0;
      for (position = 1; position <= CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          weight = 0;
          for (bit_index = 0; bit_index < HAMMING_W; bit_index = bit_index + 1) begin
            weight = weight + ((position >> bit_index) & 1);
          end
          if (row < HAMMING_W) begin
            check_row[index] = ((position >> row) & 1) != 0;
          end else begin
            check_row[index] = (weight & 1) == 0;
          end
          index = index + 1;
        end
      end
    end
  endfunction

  // Refuse a check width that does not match the data width
  generate
    if (HAMMING_W != hamming_width(DATA_W)) begin : g_width_mismatch
      mar_ecc_check_width_mismatch u_error ();
    end
  endgenerate

  // Form the Hamming bits
  genvar i;
  generate
    for (i = 0; i < HAMMING_W; i = i + 1) begin : g_check
      localparam [DATA_W-1:0] ROW = check_row(i);
      assign check[i] = ^(data & ROW);
    end
  endgenerate

  // The overall parity is taken from the data alone. A data bit at a position of odd
  // weight also enters an odd number of Hamming bits and cancels, so only the even-weight
  // positions remain, and the parity tree is no deeper than the Hamming trees.
  localparam [DATA_W-1:0] PARITY_ROW = check_row(HAMMING_W);
  assign check[HAMMING_W] = ^(data & PARITY_ROW);

endmodule

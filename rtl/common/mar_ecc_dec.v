// SECDED decoder

module mar_ecc_dec #(
    parameter DATA_W  = 41,
    parameter CHECK_W = 7
) (
    input  wire [ DATA_W-1:0] data,
    // Hamming bit i (position 2^i) in bit i, overall parity in the top bit
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] corrected_data,
    output wire [CHECK_W-1:0] corrected_check,
    // Position of the flipped bit below, overall parity error in the top bit
    output wire [CHECK_W-1:0] syndrome,
    output wire               corrected,
    output wire               uncorrectable
);

  localparam HAMMING_W = CHECK_W - 1;
  localparam CODE_W = DATA_W + HAMMING_W;

  wire [HAMMING_W-1:0] error_position;
  wire                 parity_error;
  wire                 outside;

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

  // Select the data bits under one Hamming bit
  function [DATA_W-1:0] check_row;
    input integer row;
    integer position;
    integer index;
    begin
      check_row = {DATA_W{1'b0}};
      index = 0;
      for (position = 1; position <= CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          check_row[index] = ((position >> row) & 1) != 0;
          index = index + 1;
        end
      end
    end
  endfunction

  // Find the codeword position of one data bit
  function [HAMMING_W-1:0] data_position;
    input integer data_index;
    integer position;
    integer index;
    begin
      data_position = {HAMMING_W{1'b0}};
      index = 0;
      for (position = 1; position <= CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (index == data_index) begin
            data_position = position[HAMMING_W-1:0];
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

  // Recompute each Hamming bit against the received one
  genvar i;
  generate
    for (i = 0; i < HAMMING_W; i = i + 1) begin : g_syndrome
      localparam [DATA_W-1:0] ROW = check_row(i);
      assign error_position[i] = check[i] ^ (^(data & ROW));
    end
  endgenerate

  // Check the parity of the whole word
  assign parity_error = ^{check, data};
  assign syndrome = {parity_error, error_position};

  // Flag a syndrome past the last position
  generate
    if (CODE_W + 1 < (1 << HAMMING_W)) begin : g_outside
      localparam [HAMMING_W-1:0] LAST_POSITION = CODE_W[HAMMING_W-1:0];
      assign outside = error_position > LAST_POSITION;
    end else begin : g_no_outside
      assign outside = 1'b0;
    end
  endgenerate

  // Classify the word
  assign corrected = parity_error && !outside;
  assign uncorrectable = parity_error ? outside : (|error_position);

  // Flip the data bit the syndrome names
  genvar j;
  generate
    for (j = 0; j < DATA_W; j = j + 1) begin : g_data
      localparam [HAMMING_W-1:0] DATA_POSITION = data_position(j);
      assign corrected_data[j] = data[j] ^ (parity_error && (error_position == DATA_POSITION));
    end
  endgenerate

  // Flip the check bit the syndrome names
  generate
    for (i = 0; i < HAMMING_W; i = i + 1) begin : g_check
      localparam [HAMMING_W-1:0] CHECK_POSITION = 1 << i;
      assign corrected_check[i] = check[i] ^ (parity_error && (error_position == CHECK_POSITION));
    end
  endgenerate

  // A lone parity error leaves the syndrome at zero, which names the parity bit
  assign corrected_check[HAMMING_W] = check[HAMMING_W] ^ (parity_error && !(|error_position));

endmodule

// Switch ranking key from packet age

`include "mar_defs.vh"

module mar_rt_age_key #(
    parameter KEY_W = 5,
    parameter [KEY_W-1:0] PRIO_BONUS = 2
) (
    input  wire [`MAR_CYCLE_W-1:0] mesh_time,
    input  wire [ `MAR_TIME_W-1:0] packet_time,
    input  wire                    packet_prio,
    output reg  [       KEY_W-1:0] key
);

  localparam [KEY_W-1:0] KEY_MAX = {KEY_W{1'b1}};

  wire    [`MAR_CYCLE_W-1:0] age;
  reg     [       KEY_W-1:0] age_key;
  integer                    bit_index;

  // Age in cycles as seen in the cycle the key is used, one cycle after this one
  assign age = mesh_time + 1'b1 - {packet_time, {`MAR_TIME_SHIFT{1'b0}}};

  // Bucket by the leading one and the bit below it, two buckets per octave
  always @(*) begin
    age_key = {{(KEY_W - 2) {1'b0}}, age[1:0]};
    for (bit_index = 2; bit_index < `MAR_CYCLE_W; bit_index = bit_index + 1) begin
      if (age[bit_index]) begin
        age_key = {bit_index[KEY_W-2:0], age[bit_index-1]};
      end
    end
  end

  // Add the priority bonus to the key, saturating at the largest key
  always @(*) begin
    if (!packet_prio) begin
      key = age_key;
    end else if (age_key > KEY_MAX - PRIO_BONUS) begin
      key = KEY_MAX;
    end else begin
      key = age_key + PRIO_BONUS;
    end
  end

endmodule

// Switch ranking key from packet age

`include "mar_defs.vh"

module mar_rt_age_key #(
    parameter KEY_W = 5,
    parameter [`MAR_TIME_W-1:0] PRIO_BONUS = 16'd64
) (
    input  wire [`MAR_TIME_W-1:0] mesh_time,
    input  wire [`MAR_TIME_W-1:0] packet_time,
    input  wire                   packet_prio,
    output reg  [      KEY_W-1:0] key
);

  wire    [`MAR_TIME_W-1:0] age;
  wire    [  `MAR_TIME_W:0] boosted;
  wire    [`MAR_TIME_W-1:0] rank_age;
  integer                   bit_index;

  // Age as seen in the cycle the key is used, one cycle after this one
  assign age = mesh_time + 1'b1 - packet_time;

  // Add the priority bonus, saturating at the largest age
  assign boosted = {1'b0, age} + (packet_prio ? {1'b0, PRIO_BONUS} : {(`MAR_TIME_W + 1) {1'b0}});
  assign rank_age = boosted[`MAR_TIME_W] ? {`MAR_TIME_W{1'b1}} : boosted[`MAR_TIME_W-1:0];

  // Bucket by the leading one and the bit below it, two buckets per octave
  always @(*) begin
    key = {{(KEY_W - 2) {1'b0}}, rank_age[1:0]};
    for (bit_index = 2; bit_index < `MAR_TIME_W; bit_index = bit_index + 1) begin
      if (rank_age[bit_index]) begin
        key = {bit_index[KEY_W-2:0], rank_age[bit_index-1]};
      end
    end
  end

endmodule

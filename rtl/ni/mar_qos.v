// QoS priority and injection regulators

`include "mar_defs.vh"

module mar_qos (
    input wire clk,
    input wire rst_n,
    input wire [`MAR_QOS_W-1:0] cfg_qos_level,
    input wire cfg_rd_reg_en,
    input wire [7:0] cfg_rd_reg_rate,
    input wire [11:0] cfg_rd_reg_depth,
    input wire cfg_wr_reg_en,
    input wire [7:0] cfg_wr_reg_rate,
    input wire [11:0] cfg_wr_reg_depth,
    input wire [`MAR_QOS_W-1:0] ar_qos,
    output wire ar_prio,
    input wire [`MAR_QOS_W-1:0] aw_qos,
    output wire aw_prio,
    input wire rd_charge_valid,
    input wire [`MAR_FLITS_W-1:0] rd_charge_flits,
    input wire wr_charge_valid,
    input wire [`MAR_FLITS_W-1:0] wr_charge_flits,
    output wire rd_allow,
    output wire wr_allow
);

  // Tokens are counted in 1/256 flit and signed, so a charge can take a bucket below zero
  localparam FRACTION_W = 8;
  localparam DEPTH_W = 12;
  localparam RATE_W = 8;
  localparam LEVEL_W = DEPTH_W + FRACTION_W + 2;
  localparam DIRECTIONS = 2;
  localparam DIR_READ = 0;
  localparam DIR_WRITE = 1;
  localparam signed [LEVEL_W-1:0] FLOOR = -(`MAR_PKT_FLITS <<< FRACTION_W);

  wire [DIRECTIONS-1:0] enable;
  wire [RATE_W-1:0] rate[0:DIRECTIONS-1];
  wire [DEPTH_W-1:0] depth[0:DIRECTIONS-1];
  wire [DIRECTIONS-1:0] charge_valid;
  wire [`MAR_FLITS_W-1:0] charge_flits[0:DIRECTIONS-1];
  wire [DIRECTIONS-1:0] allow;

  // Map AxQOS to two levels
  assign ar_prio = ar_qos >= cfg_qos_level;
  assign aw_prio = aw_qos >= cfg_qos_level;

  // Gather both directions
  assign enable[DIR_READ] = cfg_rd_reg_en;
  assign rate[DIR_READ] = cfg_rd_reg_rate;
  assign depth[DIR_READ] = cfg_rd_reg_depth;
  assign charge_valid[DIR_READ] = rd_charge_valid;
  assign charge_flits[DIR_READ] = rd_charge_flits;
  assign enable[DIR_WRITE] = cfg_wr_reg_en;
  assign rate[DIR_WRITE] = cfg_wr_reg_rate;
  assign depth[DIR_WRITE] = cfg_wr_reg_depth;
  assign charge_valid[DIR_WRITE] = wr_charge_valid;
  assign charge_flits[DIR_WRITE] = wr_charge_flits;
  assign rd_allow = allow[DIR_READ];
  assign wr_allow = allow[DIR_WRITE];

  genvar dir;
  genvar flits;
  generate
    for (dir = 0; dir < DIRECTIONS; dir = dir + 1) begin : g_bucket
      reg signed [LEVEL_W-1:0] last_level_reg;
      reg [`MAR_FLITS_W-1:0] last_charge_reg;
      reg last_enable_reg;
      reg [RATE_W-1:0] last_rate_reg;
      reg allow_reg;
      reg signed [LEVEL_W-1:0] level;
      wire signed [LEVEL_W-1:0] full_level;
      wire signed [LEVEL_W-1:0] refill;
      wire signed [LEVEL_W-1:0] charge;
      wire signed [LEVEL_W-1:0] sum;
      wire fraction_carry;
      wire signed [LEVEL_W-FRACTION_W-1:0] spare;
      wire [`MAR_FLITS_W-1:0] charge_now;
      wire [(1<<`MAR_FLITS_W)-1:0] enough;
      wire depth_nonzero;
      wire allow_next;
      wire allow_charged;
      wire allow_idle;

      // Rebuild this cycle's level from last cycle's bucket and inputs
      // The charge of an issuing packet arrives late in the cycle, so the level, charge and
      // rate are registered first and the level is computed one cycle later. DEPTH is used
      // as it reads now, so a write that sets EN and DEPTH together fills to the new DEPTH.
      assign full_level = $signed({2'b00, depth[dir], {FRACTION_W{1'b0}}});
      assign refill = $signed({{(LEVEL_W - RATE_W) {1'b0}}, last_rate_reg});
      assign charge = $signed(
          {{(LEVEL_W - `MAR_FLITS_W - FRACTION_W) {1'b0}}, last_charge_reg, {FRACTION_W{1'b0}}}
      );
      assign sum = last_level_reg + refill - charge;

      // Hold a disabled bucket full, so enabling it starts from DEPTH
      always @(*) begin
        if (!last_enable_reg) begin
          level = full_level;
        end else if (sum > full_level) begin
          level = full_level;
        end else if (sum < FLOOR) begin
          level = FLOOR;
        end else begin
          level = sum;
        end
      end

      // Decide next cycle's issue against every possible charge of this cycle
      // Next cycle's level holds a whole token exactly when the whole tokens in
      // level + RATE, less one, cover this cycle's charge and next cycle's DEPTH is not 0.
      // A write can still change DEPTH, so DEPTH 0 is tested in the cycle of the issue.
      assign charge_now = charge_valid[dir] ? charge_flits[dir] : {`MAR_FLITS_W{1'b0}};
      assign fraction_carry = ({1'b0, level[FRACTION_W-1:0]} + {1'b0, rate[dir]}) >
          {1'b0, {FRACTION_W{1'b1}}};
      assign spare = level[LEVEL_W-1:FRACTION_W] + fraction_carry - 1'b1;
      for (flits = 0; flits < (1 << `MAR_FLITS_W); flits = flits + 1) begin : g_enough
        assign enough[flits] = spare >= flits;
      end
      // Select on the late charge only after both outcomes are known
      assign allow_charged = !enable[dir] || enough[charge_flits[dir]];
      assign allow_idle = !enable[dir] || enough[0];
      assign allow_next = charge_valid[dir] ? allow_charged : allow_idle;

      // Resetting the last inputs to an enabled, empty bucket gives a level of zero
      always @(posedge clk) begin
        if (!rst_n) begin
          last_level_reg <= {LEVEL_W{1'b0}};
          last_charge_reg <= {`MAR_FLITS_W{1'b0}};
          last_enable_reg <= 1'b1;
          last_rate_reg <= {RATE_W{1'b0}};
          allow_reg <= 1'b0;
        end else begin
          last_level_reg <= level;
          last_charge_reg <= charge_now;
          last_enable_reg <= enable[dir];
          last_rate_reg <= rate[dir];
          allow_reg <= allow_next;
        end
      end

      // Issue while one whole token remains
      assign depth_nonzero = depth[dir] != {DEPTH_W{1'b0}};
      assign allow[dir] = !enable[dir] || (allow_reg && depth_nonzero);
    end
  endgenerate

endmodule

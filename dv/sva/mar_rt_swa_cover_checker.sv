// Switch arbitration cover points

`include "mar_defs.vh"

module mar_rt_swa_cover_checker #(
    parameter RANK_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [           `MAR_PORTS-1:0] in_valid,
    input logic [`MAR_PORTS*`MAR_PORTS-1:0] in_port,
    input logic [    `MAR_PORTS*RANK_W-1:0] in_rank,
    input logic [`MAR_PORTS*`MAR_PORTS-1:0] out_select,
    input logic [           `MAR_PORTS-1:0] out_fire
);

  // The rank holds the non-speculative flag on top, the age in the middle and QoS priority at the bottom.
  localparam int AGE_LOW = 1;
  localparam int AGE_W = RANK_W - 2;

  function automatic logic [AGE_W-1:0] age_of(input logic [RANK_W-1:0] rank);
    return rank[AGE_LOW+:AGE_W];
  endfunction

  genvar o;
  genvar w;
  genvar l;
  generate
    for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_output
      for (w = 0; w < `MAR_PORTS; w = w + 1) begin : g_winner
        for (l = 0; l < `MAR_PORTS; l = l + 1) begin : g_loser
          if ((w != l) && (w != o || o == `MAR_PORT_LOCAL) && (l != o || o == `MAR_PORT_LOCAL)) begin : g_pair
            wire [RANK_W-1:0] win_rank = in_rank[w*RANK_W+:RANK_W];
            wire [RANK_W-1:0] lose_rank = in_rank[l*RANK_W+:RANK_W];
            wire contest = out_fire[o] && out_select[o*`MAR_PORTS+w] && in_valid[l] && in_port[l*`MAR_PORTS+o] &&
                win_rank[RANK_W-1] == lose_rank[RANK_W-1];

            // Cover age and priority deciding a contested output
            c_age_decides :
            cover property (@(posedge clk) disable iff (!rst_n) contest && (age_of(win_rank) > age_of(lose_rank)));
            c_priority_decides :
            cover property (@(posedge clk) disable iff (!rst_n)
              contest && (age_of(win_rank) == age_of(lose_rank)) && win_rank[0] && !lose_rank[0]);
          end
        end
      end
    end
  endgenerate

endmodule

bind mar_rt_swa mar_rt_swa_cover_checker #(.RANK_W(RANK_W)) u_swa_cover_checker (.*);

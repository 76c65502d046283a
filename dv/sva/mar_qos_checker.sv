// Regulator checker

`include "mar_defs.vh"

module mar_qos_checker (
    input logic clk,
    input logic rst_n,
    input logic cfg_rd_reg_en,
    input logic [11:0] cfg_rd_reg_depth,
    input logic cfg_wr_reg_en,
    input logic [11:0] cfg_wr_reg_depth,
    input logic rd_allow,
    input logic wr_allow,
    input logic signed [21:0] rd_level,
    input logic signed [21:0] wr_level
);

  localparam logic signed [21:0] WHOLE_FLIT = 22'sd256;

  logic signed [21:0] rd_full;
  logic signed [21:0] wr_full;
  logic rd_enable_before;
  logic wr_enable_before;

  // Scale DEPTH to 1/256 flit
  assign rd_full = $signed({2'b00, cfg_rd_reg_depth, 8'h00});
  assign wr_full = $signed({2'b00, cfg_wr_reg_depth, 8'h00});

  // Keep last cycle's EN in flops rather than $past, so the first cycle after a reset is clear
  always_ff @(posedge clk) begin
    rd_enable_before <= rst_n && cfg_rd_reg_en;
    wr_enable_before <= rst_n && cfg_wr_reg_en;
  end

  // The bucket never holds more than DEPTH as it reads
  rd_level_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) rd_level <= rd_full);
  wr_level_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) wr_level <= wr_full);

  // Enabling a regulator fills it to the DEPTH written with EN
  rd_refill_on_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rd_reg_en && !rd_enable_before |-> rd_level == rd_full);
  wr_refill_on_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_reg_en && !wr_enable_before |-> wr_level == wr_full);

  // An enabled regulator lets a packet issue exactly while one whole flit is in the bucket
  rd_allow_on_whole_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rd_reg_en |-> rd_allow == (rd_level >= WHOLE_FLIT));
  wr_allow_on_whole_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_reg_en |-> wr_allow == (wr_level >= WHOLE_FLIT));

  // A disabled regulator holds nothing back
  rd_disabled_allows :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_rd_reg_en |-> rd_allow);
  wr_disabled_allows :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_wr_reg_en |-> wr_allow);

  // Cover a refill and an empty enabled bucket
  cover_rd_refill :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_rd_reg_en && !rd_enable_before);
  cover_rd_held :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_rd_reg_en && !rd_allow);
  cover_wr_held :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_wr_reg_en && !wr_allow);

endmodule

bind mar_qos mar_qos_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_rd_reg_en(cfg_rd_reg_en),
    .cfg_rd_reg_depth(cfg_rd_reg_depth),
    .cfg_wr_reg_en(cfg_wr_reg_en),
    .cfg_wr_reg_depth(cfg_wr_reg_depth),
    .rd_allow(rd_allow),
    .wr_allow(wr_allow),
    .rd_level(g_bucket[0].level),
    .wr_level(g_bucket[1].level)
);

// Register block checker

`include "mar_defs.vh"

module mar_regs_checker (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic irq,
    input logic err_logged_reg,
    input logic irq_enable_reg,
    input logic [`MAR_MODE_W-1:0] cfg_mode,
    input logic [`MAR_THRESH_W-1:0] cfg_threshold,
    input logic [`MAR_ADDR_W-1:0] cfg_tile_base,
    input logic [5:0] cfg_tile_shift,
    input logic [`MAR_ADDR_W-1:0] cfg_ilv_base,
    input logic [5:0] cfg_ilv_shift,
    input logic [4*`MAR_NODE_W-1:0] cfg_ilv_tiles,
    input logic [1:0] cfg_ilv_count,
    input logic cfg_tile_win_en,
    input logic cfg_ilv_en,
    input logic cfg_pending,
    input logic ni_idle
);

  // No wait states, and errors only in the access phase
  apb_ready :
  assert property (@(posedge clk) s_apb_pready);
  apb_error_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  // Legal configuration values
  threshold_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_threshold <= `MAR_THRESH_MAX);
  mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mode != 2'd3);
  ilv_count_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ilv_count != 2'd3);
  tile_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tile_shift >= 6'd12 && cfg_tile_shift <= 6'd33);

  // Mode and address map change only when a pending change meets an idle interface
  map_changes_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ($changed(
      cfg_mode
  ) || $changed(
      cfg_tile_base
  ) || $changed(
      cfg_tile_shift
  ) || $changed(
      cfg_ilv_base
  ) || $changed(
      cfg_ilv_shift
  ) || $changed(
      cfg_ilv_tiles
  ) || $changed(
      cfg_ilv_count
  ) || $changed(
      cfg_tile_win_en
  ) || $changed(
      cfg_ilv_en
  )) |-> $past(
      cfg_pending && ni_idle
  ));
  pending_clears_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(cfg_pending) |-> $past(ni_idle));

  // Interrupt follows the log
  irq_level :
  assert property (@(posedge clk) irq == (err_logged_reg && irq_enable_reg));

  // Cover a change applied
  cover_change_applied :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(cfg_pending));

endmodule

bind mar_regs mar_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .err_logged_reg(err_logged_reg),
    .irq_enable_reg(irq_enable_reg),
    .cfg_mode(cfg_mode),
    .cfg_threshold(cfg_threshold),
    .cfg_tile_base(cfg_tile_base),
    .cfg_tile_shift(cfg_tile_shift),
    .cfg_ilv_base(cfg_ilv_base),
    .cfg_ilv_shift(cfg_ilv_shift),
    .cfg_ilv_tiles(cfg_ilv_tiles),
    .cfg_ilv_count(cfg_ilv_count),
    .cfg_tile_win_en(cfg_tile_win_en),
    .cfg_ilv_en(cfg_ilv_en),
    .cfg_pending(cfg_pending),
    .ni_idle(ni_idle)
);

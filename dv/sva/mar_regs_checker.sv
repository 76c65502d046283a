// Register block checker

`include "mar_defs.vh"

module mar_regs_checker (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`MAR_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`MAR_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`MAR_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic irq,
    input logic err_logged_reg,
    input logic irq_err_enable_reg,
    input logic irq_link_enable_reg,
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
    input logic ni_idle,
    input logic clear_log,
    input logic clear_counters,
    input logic [15:0] err_count_reg,
    input logic link_fail_logged_reg,
    input logic [`MAR_DIRS-1:0] link_failed,
    input logic [`MAR_DIRS-1:0] link_failed_reg,
    input logic [`MAR_DIRS-1:0] link_fail_event,
    input logic [`MAR_DIRS-1:0] link_inject_done,
    input logic [`MAR_DIRS-1:0] word_corrected_reg,
    input logic [`MAR_DIRS-1:0] replay_requested_reg,
    input logic [`MAR_LINK_COUNT_W-1:0] corrected_count_reg[`MAR_DIRS],
    input logic [`MAR_LINK_COUNT_W-1:0] requests_count_reg[`MAR_DIRS],
    input logic inject_arm_reg,
    input logic inject_late_reg,
    input logic [`MAR_LINK_FAIL_W-1:0] cfg_link_fail_threshold,
    input logic [`MAR_DIRS-1:0] cfg_inject_arm,
    input logic [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_a,
    input logic [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_b
);

  localparam logic [`MAR_LINK_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [15:0] LOG_COUNT_MAX = 16'hFFFF;
  localparam logic [`MAR_FWD_BIT_W-1:0] BIT_LAST = `MAR_FWD_W - 1;
  localparam logic [`MAR_FWD_BIT_W-1:0] BIT_NONE = '1;

  logic arm_write;

  // Wait states only in reset, and errors only as a transfer completes
  apb_ready :
  assert property (@(posedge clk) s_apb_pready == rst_n);
  apb_error_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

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
  fail_threshold_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_link_fail_threshold != '0);
  inject_bits_in_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_inject_bit_a <= BIT_LAST || cfg_inject_bit_a == BIT_NONE) &&
      cfg_inject_bit_b <= BIT_LAST);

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

  // Interrupt follows the log and the link failure flag
  irq_level :
  assert property (@(posedge clk)
      irq == ((err_logged_reg && irq_err_enable_reg) ||
              (link_fail_logged_reg && irq_link_enable_reg)));

  // Mark an accepted write that sets ARM
  assign arm_write = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr &&
      ({s_apb_paddr[`MAR_APB_ADDR_W-1:2], 2'b00} == `MAR_REG_LINK_INJECT) &&
      s_apb_pstrb[0] && s_apb_pwdata[0];

  // ARM is set by its write, reads 1 for exactly two cycles and arms one output
  arm_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(inject_arm_reg) |-> $past(arm_write));
  arm_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_write |=> inject_arm_reg ##1 inject_arm_reg ##1 !inject_arm_reg);
  arm_never_three :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_arm_reg && $past(inject_arm_reg) |-> !$past(inject_arm_reg, 2));
  arm_one_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(cfg_inject_arm) && ((cfg_inject_arm != '0) == inject_arm_reg));

  // The link unit answers only in the second cycle of ARM, on the armed output
  inject_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_inject_done != '0 |-> inject_late_reg && link_inject_done == cfg_inject_arm);

  // LINK_STATUS follows the router one cycle late
  link_status_live :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> link_failed_reg == $past(link_failed));

  // Every link failure sets LINK_FAIL, which rises for no other reason
  link_fail_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_fail_event != '0 |-> ##3 link_fail_logged_reg);
  link_fail_from_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(link_fail_logged_reg) |-> $past(link_fail_event != '0, 3));

  // The log count saturates and drops only on a clear. The cycle after a mesh reset is left
  // out, because $past still holds the count from before the reset there.
  log_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(err_count_reg) == LOG_COUNT_MAX && !$past(clear_log) |->
      err_count_reg == LOG_COUNT_MAX);
  log_count_drops_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && err_count_reg < $past(err_count_reg) |-> $past(clear_log));

  // Link counts step by one per event, saturate and never wrap
  // The previous values are kept in flops here, because $past inside this generate loop
  // compared the wrong instance in Verilator.
  genvar dir;
  generate
    for (dir = 0; dir < `MAR_DIRS; dir++) begin : g_link_count
      logic [`MAR_LINK_COUNT_W-1:0] corrected;
      logic [`MAR_LINK_COUNT_W-1:0] requests;
      logic [`MAR_LINK_COUNT_W-1:0] corrected_before;
      logic [`MAR_LINK_COUNT_W-1:0] requests_before;
      logic corrected_event_before;
      logic requests_event_before;
      logic clear_before;
      logic running_before;
      assign corrected = corrected_count_reg[dir];
      assign requests = requests_count_reg[dir];

      always_ff @(posedge clk) begin
        corrected_before <= corrected;
        requests_before <= requests;
        corrected_event_before <= word_corrected_reg[dir];
        requests_event_before <= replay_requested_reg[dir];
        clear_before <= clear_counters;
        running_before <= rst_n;
      end

      corrected_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          running_before && !clear_before |-> corrected == corrected_before +
          (corrected_event_before && corrected_before != COUNT_MAX));
      requests_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          running_before && !clear_before |-> requests == requests_before +
          (requests_event_before && requests_before != COUNT_MAX));
      counts_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
          running_before && clear_before |-> corrected == '0 && requests == '0);
    end
  endgenerate

  // Cover a change applied, an armed injection and a link failure
  cover_change_applied :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(cfg_pending));
  cover_arm :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(inject_arm_reg));
  cover_link_fail :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(link_fail_logged_reg));

endmodule

bind mar_regs mar_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .err_logged_reg(err_logged_reg),
    .irq_err_enable_reg(irq_err_enable_reg),
    .irq_link_enable_reg(irq_link_enable_reg),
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
    .ni_idle(ni_idle),
    .clear_log(clear_log),
    .clear_counters(clear_counters),
    .err_count_reg(err_count_reg),
    .link_fail_logged_reg(link_fail_logged_reg),
    .link_failed(link_failed),
    .link_failed_reg(link_failed_reg),
    .link_fail_event(link_fail_event),
    .link_inject_done(link_inject_done),
    .word_corrected_reg(word_corrected_reg),
    .replay_requested_reg(replay_requested_reg),
    .corrected_count_reg(corrected_count_reg),
    .requests_count_reg(requests_count_reg),
    .inject_arm_reg(inject_arm_reg),
    .inject_late_reg(inject_late_reg),
    .cfg_link_fail_threshold(cfg_link_fail_threshold),
    .cfg_inject_arm(cfg_inject_arm),
    .cfg_inject_bit_a(cfg_inject_bit_a),
    .cfg_inject_bit_b(cfg_inject_bit_b)
);

// Mesh link pair testbench

`timescale 1ns / 1ps
`include "mar_defs.vh"

module mar_link_pair_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Flit of the next link cycle, which the sender encodes a cycle ahead
  logic next_flit_valid = 1'b0;
  logic [1:0] next_flit_vc = '0;
  logic next_flit_head = 1'b0;
  logic next_flit_tail = 1'b0;
  logic [`MAR_FLIT_W-1:0] next_flit_data = '0;

  // Output stage and sender ports
  logic s_flit_valid = 1'b0;
  logic [1:0] s_flit_vc = '0;
  logic s_flit_head = 1'b0;
  logic s_flit_tail = 1'b0;
  logic [`MAR_FLIT_W-1:0] s_flit_data = '0;
  logic flit_granted = 1'b0;
  wire ready;
  wire [4*`MAR_CREDIT_W-1:0] credit_return;
  wire [4:0] tx_congestion;
  logic inject_arm = 1'b0;
  logic [8:0] inject_bit_a = 9'h1ff;
  logic [8:0] inject_bit_b = 9'h1ff;
  logic inject_two = 1'b0;
  wire inject_done;
  wire reverse_uncorrectable;
  wire [`MAR_FWD_W-1:0] m_link_word;
  wire [`MAR_REV_W-1:0] m_link_reverse;

  // Receiver ports
  wire [`MAR_FWD_W-1:0] s_link_word;
  wire [`MAR_REV_W-1:0] s_link_reverse;
  wire m_flit_valid;
  wire [1:0] m_flit_vc;
  wire m_flit_head;
  wire m_flit_tail;
  wire [`MAR_FLIT_W-1:0] m_flit_data;
  logic slot_freed = 1'b0;
  logic [1:0] slot_freed_vc = '0;
  logic [4:0] rx_congestion = 5'd16;
  logic [3:0] fail_threshold = `MAR_LINK_FAIL_RESET;
  wire word_corrected;
  wire replay_requested;
  wire word_uncorrectable;
  wire link_failed;
  wire link_fail_event;
  wire [3:0] expected_seq;

  // Channel flips
  logic [`MAR_FWD_W-1:0] fwd_pattern = '0;
  logic [`MAR_REV_W-1:0] rev_pattern = '0;

  assign s_link_word = m_link_word ^ fwd_pattern;
  assign m_link_reverse = s_link_reverse ^ rev_pattern;

  always #1 clk = !clk;

  mar_rt_link_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .s_flit_valid(next_flit_valid),
      .s_flit_vc(next_flit_vc),
      .s_flit_head(next_flit_head),
      .s_flit_tail(next_flit_tail),
      .s_flit_data(next_flit_data),
      .flit_granted(flit_granted),
      .ready(ready),
      .credit_return(credit_return),
      .congestion(tx_congestion),
      .inject_arm(inject_arm),
      .inject_bit_a(inject_bit_a),
      .inject_bit_b(inject_bit_b),
      .inject_two(inject_two),
      .inject_done(inject_done),
      .reverse_uncorrectable(reverse_uncorrectable),
      .m_link_word(m_link_word),
      .m_link_reverse(m_link_reverse)
  );

  mar_rt_link_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .s_link_word(s_link_word),
      .s_link_reverse(s_link_reverse),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data),
      .slot_freed(slot_freed),
      .slot_freed_vc(slot_freed_vc),
      .congestion_next(rx_congestion),
      .fail_threshold(fail_threshold),
      .word_corrected(word_corrected),
      .replay_requested(replay_requested),
      .word_uncorrectable(word_uncorrectable),
      .link_failed(link_failed),
      .link_fail_event(link_fail_event),
      .expected_seq(expected_seq)
  );

  `include "mar_link_code.svh"
  `include "mar_link_env.svh"
  `include "mar_link_tests.svh"

  initial begin
    string only;
    code_tables();
    fork
      cycle_loop();
    join_none
    if (!$value$plusargs("test=%s", only)) only = "";
    if (!$value$plusargs("seed_offset=%d", seed_offset)) seed_offset = 0;
    run_all(only);
    $display("link: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

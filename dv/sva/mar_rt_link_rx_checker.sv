// Mesh link receiver checker

`include "mar_defs.vh"

module mar_rt_link_rx_checker (
    input logic clk,
    input logic rst_n,

    input logic                  m_flit_valid,
    input logic [ `MAR_VC_W-1:0] m_flit_vc,
    input logic                  slot_freed,
    input logic [ `MAR_VC_W-1:0] slot_freed_vc,
    input logic [`MAR_REV_W-1:0] s_link_reverse,
    input logic [`MAR_CONG_W-1:0] congestion_next,

    input logic                        replay_requested,
    input logic                        word_corrected,
    input logic                        word_uncorrectable,
    input logic                        link_failed,
    input logic                        link_fail_event,
    input logic [`MAR_LINK_FAIL_W-1:0] fail_threshold,

    input logic                                 word_good,
    input logic [`MAR_CCODE_K+`MAR_DCODE_K-1:0] fixed_word,
    input logic [             `MAR_LINK_SEQ_W-1:0] expected_reg,
    input logic                                 waiting_reg,
    input logic [             `MAR_LINK_RQ_W-1:0] rq_reg,
    input logic [           `MAR_LINK_FAIL_W-1:0] requests_reg,
    input logic [    `MAR_NUM_VC*`MAR_CREDIT_W-1:0] credit_count_reg
);

  localparam int DEPTH = `MAR_VC_DEPTH;
  localparam int TIMEOUT = `MAR_LINK_TIMEOUT;

  logic [`MAR_LINK_SEQ_W-1:0] shadow_expected;
  logic past_valid;
  logic request_past;
  logic word_good_past;
  logic fail_past;
  logic [`MAR_CONG_W-1:0] congestion_past;
  logic [`MAR_LINK_RQ_W-1:0] rq_past;
  int since_request;
  int occupancy[`MAR_NUM_VC];
  logic [`MAR_CREDIT_W-1:0] freed[`MAR_NUM_VC];

  // Count the request the word would raise toward the failure threshold
  wire [`MAR_LINK_FAIL_W-1:0] requests_next = (requests_reg == '1) ? requests_reg : requests_reg + 1'b1;

  // Sort the word by its distance from the expected number
  wire [`MAR_LINK_SEQ_W-1:0] distance = fixed_word[`MAR_FWD_SEQ] - shadow_expected;
  wire word_flit = fixed_word[`MAR_FWD_VALID];
  wire flit_gap = distance >= 1 && distance <= 7;
  wire idle_gap = distance >= 1 && distance <= 8;
  wire named_entry = !waiting_reg && (!word_good || (word_flit ? flit_gap : idle_gap));
  wire named_timeout = waiting_reg && since_request == TIMEOUT - 1 && !(word_good && distance == 0);

  // Mirror the expected number, the request timer and the buffer occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_expected <= '0;
      past_valid <= 1'b0;
      request_past <= 1'b0;
      word_good_past <= 1'b1;
      fail_past <= 1'b0;
      congestion_past <= `MAR_MEASURE_FULL;
      rq_past <= '0;
      since_request <= 0;
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        occupancy[v] <= 0;
        freed[v] <= '0;
      end
    end else begin
      past_valid <= 1'b1;
      request_past <= named_entry || named_timeout;
      word_good_past <= word_good;
      fail_past <= (named_entry || named_timeout) && !link_failed && requests_next >= fail_threshold;
      congestion_past <= congestion_next;
      rq_past <= rq_reg;
      since_request <= (named_entry || named_timeout) ? 0 : since_request + 1;
      if (m_flit_valid) shadow_expected <= shadow_expected + 1'b1;
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        occupancy[v] <= occupancy[v] + int'(m_flit_valid && m_flit_vc == v) - int'(slot_freed && slot_freed_vc == v);
        if (slot_freed && slot_freed_vc == v) freed[v] <= freed[v] + 1'b1;
      end
    end
  end

  // Check that only a good flit with the expected number is accepted, and every one is
  a_accept_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_flit_valid |-> word_good && word_flit && distance == 0);
  a_accept_every :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_good && word_flit && distance == 0 |-> m_flit_valid);
  a_expected_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) expected_reg == shadow_expected);

  // Check that RQ advances by one on each named event and on nothing else
  a_rq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid |-> rq_reg == rq_past + {1'b0, request_past});
  a_request_event :
  assert property (@(posedge clk) disable iff (!rst_n) replay_requested == request_past);

  // Check the events of each word, all raised together from flops in the next cycle
  a_classes :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(word_corrected && word_uncorrectable) && word_uncorrectable == !word_good_past);
  a_fail_event_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) link_fail_event == fail_past);
  a_fail_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) link_fail_event |-> replay_requested);
  a_failed_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) link_failed |-> waiting_reg);
  a_fail_event :
  assert property (@(posedge clk) disable iff (!rst_n) link_fail_event |-> link_failed);
  a_failed_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) link_fail_event |-> requests_reg >= fail_threshold);

  // Check the reverse word fields against the state
  a_reverse_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_link_reverse[`MAR_REV_ACK] == expected_reg && s_link_reverse[`MAR_REV_RQ] == rq_reg
      && s_link_reverse[`MAR_REV_CREDIT] == credit_count_reg);
  a_reverse_congestion :
  assert property (@(posedge clk) disable iff (!rst_n) s_link_reverse[`MAR_REV_CONG] == congestion_past);

  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      // Check the credit count and the buffer bound of each VC
      a_credit_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        credit_count_reg[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] == freed[v]);
      a_buffer_bound :
      assert property (@(posedge clk) disable iff (!rst_n) occupancy[v] >= 0 && occupancy[v] <= DEPTH);
      a_write_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_flit_valid && m_flit_vc == v |-> occupancy[v] < DEPTH);
    end
  endgenerate

endmodule

bind mar_rt_link_rx mar_rt_link_rx_checker u_link_rx_checker (.*);

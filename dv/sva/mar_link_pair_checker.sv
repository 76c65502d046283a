// Mesh link pair checker

`include "mar_defs.vh"

module mar_link_pair_checker (
    input logic clk,
    input logic rst_n,

    input logic                   s_flit_valid,
    input logic [  `MAR_VC_W-1:0] s_flit_vc,
    input logic                   s_flit_head,
    input logic                   s_flit_tail,
    input logic [`MAR_FLIT_W-1:0] s_flit_data,

    input logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] credit_return,
    input logic                                 reverse_uncorrectable,
    input logic [                `MAR_FWD_W-1:0] tx_clean_next,
    input logic [                `MAR_REV_W-1:0] m_link_reverse,

    input logic [`MAR_FWD_W-1:0] s_link_word,
    input logic [`MAR_REV_W-1:0] s_link_reverse,

    input logic                   m_flit_valid,
    input logic [  `MAR_VC_W-1:0] m_flit_vc,
    input logic                   m_flit_head,
    input logic                   m_flit_tail,
    input logic [`MAR_FLIT_W-1:0] m_flit_data,
    input logic                   slot_freed,
    input logic [  `MAR_VC_W-1:0] slot_freed_vc,
    input logic                   word_bad
);

  localparam int DEPTH = `MAR_VC_DEPTH;
  localparam int ENTRY_W = `MAR_FLIT_W + 2;

  typedef logic [ENTRY_W-1:0] entry_t;

  entry_t unaccepted[`MAR_NUM_VC][$];
  entry_t front[`MAR_NUM_VC];
  int in_flight[`MAR_NUM_VC];
  int credit[`MAR_NUM_VC];
  int held[`MAR_NUM_VC];
  logic [`MAR_CREDIT_W-1:0] seen[`MAR_NUM_VC];
  logic in_guarantee;

  // Keep the word the sender put on the link before its injected flips
  logic [`MAR_FWD_W-1:0] tx_clean_word;

  always_ff @(posedge clk) begin
    if (!rst_n) tx_clean_word <= '0;
    else tx_clean_word <= tx_clean_next;
  end

  // Sort the flips of each word against the codes' guarantee
  wire [`MAR_FWD_W-1:0] forward_flips = s_link_word ^ tx_clean_word;
  wire [`MAR_REV_W-1:0] reverse_flips = m_link_reverse ^ s_link_reverse;
  wire forward_kept = $countones({forward_flips[`MAR_FWD_CCHK], forward_flips[`MAR_CCODE_DATA]}) <= 2
      && $countones({forward_flips[`MAR_FWD_DCHK], forward_flips[`MAR_FWD_DATA]}) <= 2;
  wire reverse_kept = $countones(reverse_flips) <= 2;
  wire word_in_guarantee = (forward_kept || word_bad) && (reverse_kept || reverse_uncorrectable);

  // Keep the flits first sent on each VC, and the credits at both ends. A word outside the
  // guarantee stops the checks until the next reset, because its outcome is not defined.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_guarantee <= 1'b1;
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        unaccepted[v].delete();
        front[v] <= '0;
        in_flight[v] <= 0;
        credit[v] <= DEPTH;
        held[v] <= 0;
        seen[v] <= '0;
      end
    end else begin
      if (!word_in_guarantee) in_guarantee <= 1'b0;
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        credit[v] <= credit[v] - int'(s_flit_valid && s_flit_vc == v)
            + int'(credit_return[v*`MAR_CREDIT_W+:`MAR_CREDIT_W]);
        seen[v] <= seen[v] + credit_return[v*`MAR_CREDIT_W+:`MAR_CREDIT_W];
        held[v] <= held[v] + int'(m_flit_valid && m_flit_vc == v) - int'(slot_freed && slot_freed_vc == v);
      end
      if (s_flit_valid) unaccepted[s_flit_vc].push_back({s_flit_tail, s_flit_head, s_flit_data});
      if (m_flit_valid && unaccepted[m_flit_vc].size() != 0) void'(unaccepted[m_flit_vc].pop_front());
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        in_flight[v] <= unaccepted[v].size();
        front[v] <= (unaccepted[v].size() != 0) ? unaccepted[v][0] : '0;
      end
    end
  end

  // Find the next flit of the accepted VC, which may be sent in this cycle
  logic accepted_known;
  entry_t accepted_expected;

  always_comb begin
    accepted_known = 1'b0;
    accepted_expected = '0;
    if (in_flight[m_flit_vc] != 0) begin
      accepted_known = 1'b1;
      accepted_expected = front[m_flit_vc];
    end else if (s_flit_valid && s_flit_vc == m_flit_vc) begin
      accepted_known = 1'b1;
      accepted_expected = {s_flit_tail, s_flit_head, s_flit_data};
    end
  end

  // Check that every accepted flit is the next one sent on its VC
  a_accept_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !in_guarantee) m_flit_valid |-> accepted_known);
  a_accept_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !in_guarantee)
    m_flit_valid |-> {m_flit_tail, m_flit_head, m_flit_data} == accepted_expected);

  // Check the credits of each VC across the link
  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      wire [`MAR_CREDIT_W-1:0] not_added = s_link_reverse[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] - seen[v];

      a_link_credit_conserved :
      assert property (@(posedge clk) disable iff (!rst_n || !in_guarantee)
        credit[v] + int'(not_added) + in_flight[v] + held[v] == DEPTH);
    end
  endgenerate

endmodule

bind mar_link_pair_tb mar_link_pair_checker u_pair_checker (
    .word_bad(!u_rx.word_good),
    .*,
    .reverse_uncorrectable(u_tx.reverse_bad),
    .tx_clean_next(u_tx.clean_next)
);

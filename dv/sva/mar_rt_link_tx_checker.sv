// Mesh link sender checker

`include "mar_defs.vh"

module mar_rt_link_tx_checker (
    input logic clk,
    input logic rst_n,

    input logic                   s_flit_valid,
    input logic [  `MAR_VC_W-1:0] s_flit_vc,
    input logic                   s_flit_head,
    input logic                   s_flit_tail,
    input logic [`MAR_FLIT_W-1:0] s_flit_data,
    input logic                   flit_granted,
    input logic                   ready,

    input logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] credit_return,
    input logic                                 inject_arm,
    input logic                                 inject_done,
    input logic [                `MAR_FWD_W-1:0] m_link_word,

    input logic [`MAR_LINK_SEQ_W-1:0] next_seq_reg,
    input logic [`MAR_LINK_SEQ_W-1:0] next_seq_next,
    input logic [`MAR_LINK_SEQ_W-1:0] ack_seq_reg,
    input logic                       flit_valid_reg,
    input logic                       replay_reg,
    input logic [`MAR_LINK_SEQ_W-1:0] replay_seq_reg,
    input logic                       fetch,
    input logic [`MAR_LINK_SEQ_W-1:0] fetch_seq
);

  localparam int SEQS = 1 << `MAR_LINK_SEQ_W;
  localparam int REPLAY = `MAR_LINK_REPLAY;
  localparam int DEPTH = `MAR_VC_DEPTH;
  localparam int ENTRY_W = `MAR_FLIT_W + 2 + `MAR_VC_W;

  logic [`MAR_LINK_SEQ_W-1:0] shadow_next;
  logic [ENTRY_W-1:0] shadow_flit[SEQS];
  logic [1:0] granted_delay;
  logic past_valid;
  int outstanding[`MAR_NUM_VC];

  // Keep the flit handed over for the link cycle that follows
  logic leaving_valid;
  logic [ENTRY_W-1:0] leaving_flit;

  always_ff @(posedge clk) begin
    if (!rst_n) leaving_valid <= 1'b0;
    else leaving_valid <= s_flit_valid;
    leaving_flit <= {s_flit_vc, s_flit_tail, s_flit_head, s_flit_data};
  end

  // Mirror the flits first sent, by number
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_next <= '0;
      granted_delay <= '0;
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      granted_delay <= {granted_delay[0], flit_granted};
      if (leaving_valid) begin
        shadow_flit[shadow_next] <= leaving_flit;
        shadow_next <= shadow_next + 1'b1;
      end
    end
  end

  // Count the credits taken and not yet returned on each VC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < `MAR_NUM_VC; v++) outstanding[v] <= 0;
    end else begin
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        outstanding[v] <= outstanding[v] + int'(leaving_valid && (leaving_flit[ENTRY_W-1-:`MAR_VC_W] == v))
            - int'(credit_return[v*`MAR_CREDIT_W+:`MAR_CREDIT_W]);
      end
    end
  end

  wire [`MAR_LINK_SEQ_W-1:0] occupancy = next_seq_reg - ack_seq_reg;
  wire [`MAR_LINK_SEQ_W-1:0] early_window = next_seq_next - ack_seq_reg;
  // An acknowledgement can pass a flit after it is read, so the read is checked against the
  // acknowledgement of its own cycle
  logic [`MAR_LINK_SEQ_W-1:0] ack_past;
  always_ff @(posedge clk) ack_past <= ack_seq_reg;
  wire [`MAR_LINK_SEQ_W-1:0] replay_offset = replay_seq_reg - ack_past;
  wire [`MAR_LINK_SEQ_W-1:0] fetch_window = next_seq_reg - ack_past;
  wire [`MAR_LINK_SEQ_W-1:0] word_seq = m_link_word[`MAR_FWD_SEQ];
  wire [ENTRY_W-1:0] word_entry = {
    m_link_word[`MAR_FWD_VC],
    m_link_word[`MAR_FWD_TAIL],
    m_link_word[`MAR_FWD_HEAD],
    m_link_word[`MAR_FWD_PAYLOAD]
  };
  wire [31:0] in_flight = 32'(granted_delay[0]) + 32'(granted_delay[1]);

  // Check the replay buffer bound and the room behind ready
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= REPLAY);
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) leaving_valid |-> occupancy < REPLAY);
  a_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid_reg == leaving_valid);

  // Check that a word written a cycle early never takes a slot that can still be read
  a_early_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_flit_valid |-> early_window < REPLAY);
  a_early_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_flit_valid && fetch |-> fetch_seq[`MAR_LINK_REPLAY_W-1:0] != next_seq_next[`MAR_LINK_REPLAY_W-1:0]);
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> 32'(occupancy) + in_flight < REPLAY);
  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n) flit_granted |-> ready);
  a_grant_arrives :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> s_flit_valid == granted_delay[0]);

  // Check the number of every new flit and idle word
  a_new_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    !replay_reg && !inject_done |-> word_seq == shadow_next && m_link_word[`MAR_FWD_VALID] == leaving_valid);
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !replay_reg && !leaving_valid && !inject_done |-> word_entry == '0);
  a_new_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !replay_reg && leaving_valid && !inject_done |-> word_entry == leaving_flit);

  // Check that a replayed flit is the flit first sent under its number
  a_replay_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) replay_reg |-> replay_offset < fetch_window);
  a_replay_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_reg && !inject_done |-> m_link_word[`MAR_FWD_VALID] && word_seq == replay_seq_reg
      && word_entry == shadow_flit[replay_seq_reg]);

  // Check one flipped word per armed injection
  a_inject_once :
  assert property (@(posedge clk) disable iff (!rst_n) inject_done |-> past_valid && $past(inject_arm));
  a_inject_single :
  assert property (@(posedge clk) disable iff (!rst_n) inject_done |=> !inject_done);

  // Check the credits of each VC against the depth
  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      a_credit_return :
      assert property (@(posedge clk) disable iff (!rst_n)
        credit_return[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] <= DEPTH);
      a_credit_sum :
      assert property (@(posedge clk) disable iff (!rst_n) outstanding[v] >= 0 && outstanding[v] <= DEPTH);
    end
  endgenerate

endmodule

bind mar_rt_link_tx mar_rt_link_tx_checker u_link_tx_checker (.*);

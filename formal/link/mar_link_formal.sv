// Link pair proof harness

`include "mar_defs.vh"

module mar_link_formal (
    input wire clk,

    input wire                   grant_request,
    input wire [  `MAR_VC_W-1:0] grant_vc,
    input wire                   send_head,
    input wire                   send_tail,
    input wire [`MAR_FLIT_W-1:0] send_payload,

    input wire                 free_request,
    input wire [`MAR_VC_W-1:0] free_vc,

    input wire [`MAR_CONG_W-1:0] congestion,

    input wire [`MAR_FWD_W-1:0] forward_flips,
    input wire [`MAR_REV_W-1:0] reverse_flips
);

  localparam VCS = `MAR_NUM_VC;
  localparam DEPTH = `MAR_VC_DEPTH;
  localparam REPLAY = `MAR_LINK_REPLAY;
  localparam SEQ_W = `MAR_LINK_SEQ_W;
  localparam SEQS = 1 << SEQ_W;
  localparam CREDIT_W = `MAR_CREDIT_W;
  localparam COUNT_W = CREDIT_W + 1;

  // Per-VC flit number in the low strobe bits, which the control code covers
  localparam TAG_W = 4;
  localparam TAG_LSB = `MAR_DATA_W;

  localparam CONTROL_BITS = `MAR_CCODE_K + `MAR_CCODE_R + 1;
  localparam DATA_BITS = `MAR_DCODE_K + `MAR_DCODE_R + 1;

  // Reset in the first cycle only
  reg  started_reg = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  assign rst_n = started_reg;

  // Sender and receiver joined by a corrupting channel
  wire                       ready;
  wire [  VCS*CREDIT_W-1:0]  credit_return;
  wire [   `MAR_CONG_W-1:0]  tx_congestion;
  wire                       inject_done;
  wire                       reverse_uncorrectable;
  wire [    `MAR_FWD_W-1:0]  m_link_word;
  wire [    `MAR_REV_W-1:0]  m_link_reverse;
  wire [    `MAR_FWD_W-1:0]  s_link_word;
  wire [    `MAR_REV_W-1:0]  s_link_reverse;
  wire                       m_flit_valid;
  wire [     `MAR_VC_W-1:0]  m_flit_vc;
  wire                       m_flit_head;
  wire                       m_flit_tail;
  wire [   `MAR_FLIT_W-1:0]  m_flit_data;
  wire                       word_corrected;
  wire                       replay_requested;
  wire                       word_uncorrectable;
  wire                       link_failed;
  wire                       link_fail_event;
  wire [         SEQ_W-1:0]  expected_seq;

  wire                       flit_granted;
  wire                       handover_valid;
  wire [     `MAR_VC_W-1:0]  handover_vc;
  reg  [   `MAR_FLIT_W-1:0]  handover_data;
  wire                       s_flit_valid;
  wire [     `MAR_VC_W-1:0]  s_flit_vc;
  reg                        s_flit_head;
  reg                        s_flit_tail;
  wire                       slot_freed;

  assign s_link_word = m_link_word ^ forward_flips;
  assign m_link_reverse = s_link_reverse ^ reverse_flips;

  mar_rt_link_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .s_flit_valid(handover_valid),
      .s_flit_vc(handover_vc),
      .s_flit_head(send_head),
      .s_flit_tail(send_tail),
      .s_flit_data(handover_data),
      .flit_granted(flit_granted),
      .ready(ready),
      .credit_return(credit_return),
      .congestion(tx_congestion),
      .inject_arm(1'b0),
      .inject_bit_a({`MAR_FWD_BIT_W{1'b1}}),
      .inject_bit_b({`MAR_FWD_BIT_W{1'b1}}),
      .inject_two(1'b0),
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
      .slot_freed_vc(free_vc),
      .congestion_next(congestion),
      .fail_threshold(`MAR_LINK_FAIL_RESET),
      .word_corrected(word_corrected),
      .replay_requested(replay_requested),
      .word_uncorrectable(word_uncorrectable),
      .link_failed(link_failed),
      .link_fail_event(link_fail_event),
      .expected_seq(expected_seq)
  );

  // Keep the channel within the guarantee of the codes. A code that takes at most two
  // flips is corrected or reported, and a word of more flips is allowed only when the
  // receiver finds it uncorrectable, because the outcome of a miscorrection is not defined.
  // The receiver reports the word from a flop a cycle later, so its classification is
  // read here.
  function automatic two_or_fewer_control(input [CONTROL_BITS-1:0] bits);
    reg [CONTROL_BITS-1:0] rest;
    begin
      rest = bits & (bits - 1'b1);
      two_or_fewer_control = (rest & (rest - 1'b1)) == {CONTROL_BITS{1'b0}};
    end
  endfunction

  function automatic two_or_fewer_data(input [DATA_BITS-1:0] bits);
    reg [DATA_BITS-1:0] rest;
    begin
      rest = bits & (bits - 1'b1);
      two_or_fewer_data = (rest & (rest - 1'b1)) == {DATA_BITS{1'b0}};
    end
  endfunction

  function automatic two_or_fewer_reverse(input [`MAR_REV_W-1:0] bits);
    reg [`MAR_REV_W-1:0] rest;
    begin
      rest = bits & (bits - 1'b1);
      two_or_fewer_reverse = (rest & (rest - 1'b1)) == {`MAR_REV_W{1'b0}};
    end
  endfunction

  wire forward_in_guarantee;
  wire reverse_in_guarantee;

  assign forward_in_guarantee = two_or_fewer_control({forward_flips[`MAR_FWD_CCHK], forward_flips[`MAR_CCODE_DATA]})
      && two_or_fewer_data({forward_flips[`MAR_FWD_DCHK], forward_flips[`MAR_FWD_DATA]});
  assign reverse_in_guarantee = two_or_fewer_reverse(reverse_flips);

  // Also state what the guarantee gives at the decoders, the control and reverse fields
  // as sent. This follows from at most two flips per code, and stating it saves the solver
  // from finding the distance of each code again in every step. The data field is not
  // checked, so the data code may decode it in any way.
  wire forward_fields_kept;
  wire reverse_fields_kept;

  assign forward_fields_kept = u_rx.control_fields == m_link_word[`MAR_CCODE_DATA];
  assign reverse_fields_kept = u_tx.reverse_fields == s_link_reverse[`MAR_RCODE_DATA];

  always @(*) begin
    assume ((forward_in_guarantee && forward_fields_kept) || !u_rx.word_good);
    assume ((reverse_in_guarantee && reverse_fields_kept) || u_tx.reverse_bad);
  end

  // Source and sink state per VC
  reg [COUNT_W-1:0] credit_reg[0:VCS-1];
  reg [CREDIT_W-1:0] seen_reg[0:VCS-1];
  reg [COUNT_W-1:0] held_reg[0:VCS-1];
  reg [TAG_W-1:0] sent_tag_reg[0:VCS-1];
  reg [TAG_W-1:0] taken_tag_reg[0:VCS-1];

  // Grants on their way to the link, handed to the sender a cycle before they leave
  reg [1:0] granted_reg;
  reg [`MAR_VC_W-1:0] granted_vc_reg[0:1];

  // Link number and fields of every flit first sent
  reg [SEQ_W-1:0] sent_seq_reg;
  reg [`MAR_VC_W-1:0] sent_vc_reg[0:SEQS-1];
  reg [SEQS-1:0] sent_head_reg;
  reg [SEQS-1:0] sent_tail_reg;

  wire [COUNT_W-1:0] grant_credit;
  wire [COUNT_W-1:0] free_held;

  assign grant_credit = credit_reg[grant_vc];
  assign free_held = held_reg[free_vc];

  // Grant on a credit when the sender is ready, and free a held slot at any time
  assign flit_granted = rst_n && grant_request && ready && (grant_credit != {COUNT_W{1'b0}});
  assign slot_freed = rst_n && free_request && (free_held != {COUNT_W{1'b0}});
  assign handover_valid = granted_reg[0];
  assign handover_vc = granted_vc_reg[0];
  assign s_flit_valid = granted_reg[1];
  assign s_flit_vc = granted_vc_reg[1];

  // Number the flits of each VC in the payload, which is otherwise free
  always @(*) begin
    handover_data = send_payload;
    handover_data[TAG_LSB+:TAG_W] = sent_tag_reg[handover_vc];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= 2'b00;
      sent_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      granted_reg <= {granted_reg[0], flit_granted};
      if (s_flit_valid) begin
        sent_seq_reg <= sent_seq_reg + 1'b1;
      end
    end
    granted_vc_reg[0] <= grant_vc;
    granted_vc_reg[1] <= granted_vc_reg[0];
    s_flit_head <= send_head;
    s_flit_tail <= send_tail;
    if (s_flit_valid) begin
      sent_vc_reg[sent_seq_reg]   <= s_flit_vc;
      sent_head_reg[sent_seq_reg] <= s_flit_head;
      sent_tail_reg[sent_seq_reg] <= s_flit_tail;
    end
  end

  genvar v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_vc
      wire granted_here;
      wire sent_here;
      wire taken_here;
      wire freed_here;
      wire [CREDIT_W-1:0] returned;

      assign granted_here = flit_granted && (grant_vc == v);
      assign sent_here = handover_valid && (handover_vc == v);
      assign taken_here = m_flit_valid && (m_flit_vc == v);
      assign freed_here = slot_freed && (free_vc == v);
      assign returned = credit_return[v*CREDIT_W+:CREDIT_W];

      // Count credits at the source and held slots at the sink
      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg[v] <= DEPTH;
          seen_reg[v] <= {CREDIT_W{1'b0}};
          held_reg[v] <= {COUNT_W{1'b0}};
          sent_tag_reg[v] <= {TAG_W{1'b0}};
          taken_tag_reg[v] <= {TAG_W{1'b0}};
        end else begin
          credit_reg[v] <= credit_reg[v] - granted_here + {1'b0, returned};
          seen_reg[v] <= seen_reg[v] + returned;
          held_reg[v] <= held_reg[v] + taken_here - freed_here;
          if (sent_here) begin
            sent_tag_reg[v] <= sent_tag_reg[v] + 1'b1;
          end
          if (taken_here) begin
            taken_tag_reg[v] <= taken_tag_reg[v] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // Count the flits of each VC that took a credit and are not yet accepted
  wire [SEQ_W-1:0] unaccepted;
  reg [COUNT_W+1:0] in_flight[0:VCS-1];
  integer i;
  integer k;

  assign unaccepted = sent_seq_reg - expected_seq;

  always @(*) begin
    for (k = 0; k < VCS; k = k + 1) begin
      in_flight[k] = (granted_reg[0] && (granted_vc_reg[0] == k)) + (granted_reg[1] && (granted_vc_reg[1] == k));
      for (i = 0; i < SEQS; i = i + 1) begin
        if ((i < unaccepted) && (sent_vc_reg[expected_seq+i[SEQ_W-1:0]] == k)) begin
          in_flight[k] = in_flight[k] + 1'b1;
        end
      end
    end
  end

  // Look up the flit numbered E, which may be the one sent in this cycle
  wire sending_expected;
  wire [`MAR_VC_W-1:0] expected_vc;
  wire expected_head;
  wire expected_tail;

  assign sending_expected = s_flit_valid && (expected_seq == sent_seq_reg);
  assign expected_vc = sending_expected ? s_flit_vc : sent_vc_reg[expected_seq];
  assign expected_head = sending_expected ? s_flit_head : sent_head_reg[expected_seq];
  assign expected_tail = sending_expected ? s_flit_tail : sent_tail_reg[expected_seq];

  // Properties
  wire [SEQ_W-1:0] replay_occupancy;
  wire [SEQ_W-1:0] write_window;

  assign replay_occupancy = u_tx.next_seq_reg - u_tx.ack_seq_reg;
  assign write_window = u_tx.next_seq_next - u_tx.ack_seq_reg;

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ORDER
      assert (unaccepted <= REPLAY);
      if (m_flit_valid) begin
        assert ((unaccepted != {SEQ_W{1'b0}}) || sending_expected);
        assert (m_flit_vc == expected_vc);
        assert (m_flit_head == expected_head);
        assert (m_flit_tail == expected_tail);
        assert (m_flit_data[TAG_LSB+:TAG_W] == taken_tag_reg[m_flit_vc]);
      end
`endif
`ifdef BOUND
      assert (replay_occupancy <= REPLAY);
      assert (!s_flit_valid || (replay_occupancy < REPLAY));
      assert (!handover_valid || (write_window < REPLAY));
      assert (!handover_valid || !u_tx.fetch
          || (u_tx.fetch_seq[`MAR_LINK_REPLAY_W-1:0] != u_tx.next_seq_next[`MAR_LINK_REPLAY_W-1:0]));
      assert (!m_flit_valid || (held_reg[m_flit_vc] < DEPTH));
`endif
    end
  end

`ifdef CREDIT
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_credit
      wire [CREDIT_W-1:0] not_added;

      assign not_added = s_link_reverse[v*CREDIT_W+:CREDIT_W] - seen_reg[v];

      always @(posedge clk) begin
        if (rst_n) begin
          assert (credit_reg[v] + not_added + in_flight[v] + held_reg[v] == DEPTH);
        end
      end
    end
  endgenerate
`endif

`ifdef COVER
  // Remember a replayed flit taken and an uncorrectable word seen
  reg replay_taken_reg = 1'b0;
  reg bad_word_reg = 1'b0;

  always @(posedge clk) begin
    if (rst_n && m_flit_valid && u_tx.replay_reg) begin
      replay_taken_reg <= 1'b1;
    end
    if (rst_n && !u_rx.word_good) begin
      bad_word_reg <= 1'b1;
    end
  end

  // Show a replay that ends with the receiver in step, and a flit taken after a bad word
  always @(posedge clk) begin
    if (rst_n) begin
      cover (replay_taken_reg && !u_tx.replay_reg && !u_rx.waiting_reg && m_flit_valid);
      cover (bad_word_reg && m_flit_valid);
      cover (replay_occupancy == REPLAY);
      cover (held_reg[0] == DEPTH);
      cover (u_tx.reverse_bad && (credit_reg[1] == 0));
    end
  end
`endif

endmodule

// Mesh link sender

`include "mar_defs.vh"

module mar_rt_link_tx (
    input wire clk,
    input wire rst_n,

    input wire                   s_flit_valid,
    input wire [  `MAR_VC_W-1:0] s_flit_vc,
    input wire                   s_flit_head,
    input wire                   s_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_flit_data,

    input  wire flit_granted,
    output wire ready,

    output wire [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] credit_return,
    output wire [              `MAR_CONG_W-1:0] congestion,

    input  wire                      inject_arm,
    input  wire [`MAR_FWD_BIT_W-1:0] inject_bit_a,
    input  wire [`MAR_FWD_BIT_W-1:0] inject_bit_b,
    input  wire                      inject_two,
    output wire                      inject_done,
    output wire                      reverse_uncorrectable,

    output wire [`MAR_FWD_W-1:0] m_link_word,
    input  wire [`MAR_REV_W-1:0] m_link_reverse
);

  localparam SEQ_W = `MAR_LINK_SEQ_W;
  localparam SLOT_W = `MAR_LINK_REPLAY_W;
  localparam RQ_W = `MAR_LINK_RQ_W;
  localparam CREDIT_W = `MAR_CREDIT_W;

  // Forward word below its check bits
  localparam RAW_W = `MAR_CCODE_K + `MAR_DCODE_K;

  // Find the lookahead set in the raw word
  function [RAW_W-1:0] set_mask;
    input integer unused;
    begin
      set_mask = {RAW_W{1'b0}};
      set_mask[`MAR_RT_SET] = {`MAR_SET_W{1'b1}};
    end
  endfunction

  localparam [RAW_W-1:0] SET_MASK = set_mask(0);

  // Room left for one more granted flit
  localparam [SEQ_W-1:0] LAST_ROOM = `MAR_LINK_REPLAY - 1;
  localparam [SEQ_W-1:0] FULL_ROOM = `MAR_LINK_REPLAY;

  wire [        `MAR_RCODE_K-1:0] reverse_fields;
  wire                            reverse_bad;
  wire                            reverse_good;
  wire [`MAR_NUM_VC*CREDIT_W-1:0] reverse_credit;
  wire [               SEQ_W-1:0] reverse_ack;
  wire [                RQ_W-1:0] reverse_rq;
  wire [         `MAR_CONG_W-1:0] reverse_congestion;
  // Only the classification of the reverse word is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          `MAR_RCODE_R:0] reverse_check_fixed;
  wire [          `MAR_RCODE_R:0] reverse_syndrome;
  wire                            reverse_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [`MAR_NUM_VC*CREDIT_W-1:0] last_credit_reg;
  reg  [         `MAR_CONG_W-1:0] congestion_reg;
  reg                             reverse_bad_reg;
  reg                             flit_valid_reg;
  reg  [               SEQ_W-1:0] next_seq_reg;
  wire [               SEQ_W-1:0] next_seq_next;
  reg  [               SEQ_W-1:0] ack_seq_reg;
  reg  [                RQ_W-1:0] served_rq_reg;
  reg                             rewind_reg;
  reg                             replay_reg;
  reg  [               SEQ_W-1:0] replay_seq_reg;
  reg                             granted_reg;
  reg                             ready_reg;

  wire [               SEQ_W-1:0] word_seq;
  wire [               SEQ_W-1:0] resume_seq;
  wire                            resume_in_buffer;
  wire [               SEQ_W-1:0] fetch_seq;
  wire                            fetch;
  wire [               SEQ_W-1:0] occupancy;
  wire [               SEQ_W-1:0] pending;

  reg  [               RAW_W-1:0] raw_word;
  wire [          `MAR_CCODE_R:0] control_check_base;
  wire [          `MAR_CCODE_R:0] control_check_set;
  wire [          `MAR_DCODE_R:0] data_check;
  wire [          `MAR_FWD_W-1:0] new_word;
  wire [          `MAR_FWD_W-1:0] stored_word;
  wire [          `MAR_FWD_W-1:0] clean_next;
  wire [          `MAR_FWD_W-1:0] flip_next;
  wire                            inject_take;
  reg  [          `MAR_FWD_W-1:0] replay_word_reg  [0:`MAR_LINK_REPLAY-1];
  reg  [          `MAR_FWD_W-1:0] link_word_reg;
  reg                             inject_armed_reg;

  // Decode the reverse word
  mar_ecc_dec #(
      .DATA_W (`MAR_RCODE_K),
      .CHECK_W(`MAR_RCODE_R + 1)
  ) u_reverse_dec (
      .data(m_link_reverse[`MAR_RCODE_DATA]),
      .check(m_link_reverse[`MAR_REV_RCHK]),
      .corrected_data(reverse_fields),
      .corrected_check(reverse_check_fixed),
      .syndrome(reverse_syndrome),
      .corrected(reverse_corrected),
      .uncorrectable(reverse_bad)
  );

  assign reverse_good = !reverse_bad;
  assign reverse_credit = reverse_fields[`MAR_REV_CREDIT];
  assign reverse_ack = reverse_fields[`MAR_REV_ACK];
  assign reverse_rq = reverse_fields[`MAR_REV_RQ];
  assign reverse_congestion = reverse_fields[`MAR_REV_CONG];

  // Return the credits that a good word adds to each VC
  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      assign credit_return[v*CREDIT_W+:CREDIT_W] = reverse_good ?
          reverse_credit[v*CREDIT_W+:CREDIT_W] - last_credit_reg[v*CREDIT_W+:CREDIT_W] :
          {CREDIT_W{1'b0}};
    end
  endgenerate

  // Keep the last good counts and report
  always @(posedge clk) begin
    if (!rst_n) begin
      last_credit_reg <= {(`MAR_NUM_VC * CREDIT_W) {1'b0}};
      congestion_reg  <= `MAR_MEASURE_FULL;
    end else if (reverse_good) begin
      last_credit_reg <= reverse_credit;
      congestion_reg  <= reverse_congestion;
    end
  end

  assign congestion = reverse_good ? reverse_congestion : congestion_reg;

  // Report a bad reverse word from a flop
  always @(posedge clk) begin
    if (!rst_n) begin
      reverse_bad_reg <= 1'b0;
    end else begin
      reverse_bad_reg <= reverse_bad;
    end
  end

  assign reverse_uncorrectable = reverse_bad_reg;

  // Number new flits and track the acknowledgement. A request whose acknowledgement is the
  // number on the link this cycle needs no rewind, because the link already resumes there.
  assign next_seq_next = next_seq_reg + {{(SEQ_W - 1) {1'b0}}, flit_valid_reg};
  assign word_seq = replay_reg ? replay_seq_reg : next_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_reg <= 1'b0;
      next_seq_reg   <= {SEQ_W{1'b0}};
      ack_seq_reg    <= {SEQ_W{1'b0}};
      served_rq_reg  <= {RQ_W{1'b0}};
      rewind_reg     <= 1'b0;
    end else begin
      flit_valid_reg <= s_flit_valid;
      next_seq_reg   <= next_seq_next;
      if (reverse_good) begin
        ack_seq_reg   <= reverse_ack;
        served_rq_reg <= reverse_rq;
      end
      rewind_reg <= reverse_good && (reverse_rq != served_rq_reg) && (reverse_ack != word_seq);
    end
  end

  // Pick the flit that the buffer sends next cycle. A rewind starts from the acknowledgement
  // of the word that carried the request, which is ack_seq_reg now. A replay pointer that an
  // acknowledgement has passed also moves up to it, so the pointer never reads a freed slot.
  assign resume_seq = replay_seq_reg + 1'b1;
  assign resume_in_buffer = (resume_seq - ack_seq_reg) <= (next_seq_next - ack_seq_reg);
  assign fetch_seq = (rewind_reg || !resume_in_buffer) ? ack_seq_reg : resume_seq;
  assign fetch = (rewind_reg || replay_reg) && (fetch_seq != next_seq_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_reg <= 1'b0;
      replay_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      replay_reg <= fetch;
      replay_seq_reg <= fetch_seq;
    end
  end

  // Count the buffer and the flits granted on their way to it
  assign occupancy = next_seq_reg - ack_seq_reg;
  assign pending = occupancy + {{(SEQ_W - 1) {1'b0}}, flit_valid_reg} + {{(SEQ_W - 1) {1'b0}}, granted_reg};

  // Register the room for one more grant. The count takes the acknowledgement of the
  // previous word, which is one flit pessimistic, to keep the decoder off this path.
  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= 1'b0;
      ready_reg   <= 1'b1;
    end else begin
      granted_reg <= flit_granted;
      ready_reg   <= flit_granted ? (pending < LAST_ROOM) : (pending < FULL_ROOM);
    end
  end

  assign ready = ready_reg;

  // Build the next new flit or idle word, numbered as the next new flit
  always @(*) begin
    raw_word = {RAW_W{1'b0}};
    if (s_flit_valid) begin
      raw_word[`MAR_FWD_PAYLOAD] = s_flit_data;
      raw_word[`MAR_FWD_VALID] = 1'b1;
      raw_word[`MAR_FWD_VC] = s_flit_vc;
      raw_word[`MAR_FWD_HEAD] = s_flit_head;
      raw_word[`MAR_FWD_TAIL] = s_flit_tail;
    end
    raw_word[`MAR_FWD_SEQ] = next_seq_next;
  end

  // Encode both codes. The lookahead set arrives last, so its share of the control check
  // bits is encoded apart and added at the end, which the linear code allows.
  mar_ecc_enc #(
      .DATA_W (`MAR_CCODE_K),
      .CHECK_W(`MAR_CCODE_R + 1)
  ) u_control_enc (
      .data (raw_word[`MAR_CCODE_DATA] & ~SET_MASK[`MAR_CCODE_DATA]),
      .check(control_check_base)
  );

  mar_ecc_enc #(
      .DATA_W (`MAR_CCODE_K),
      .CHECK_W(`MAR_CCODE_R + 1)
  ) u_set_enc (
      .data (raw_word[`MAR_CCODE_DATA] & SET_MASK[`MAR_CCODE_DATA]),
      .check(control_check_set)
  );

  mar_ecc_enc #(
      .DATA_W (`MAR_DCODE_K),
      .CHECK_W(`MAR_DCODE_R + 1)
  ) u_data_enc (
      .data (raw_word[`MAR_DCODE_DATA]),
      .check(data_check)
  );

  assign new_word = {data_check, control_check_base ^ control_check_set, raw_word};

  // Store each new flit's word at the slot of its number, the cycle before it leaves. The
  // read of the next replayed word is combinational, which no register file macro offers, so
  // this small array is built from flops here rather than behind the RAM wrapper.
  always @(posedge clk) begin
    if (s_flit_valid) begin
      replay_word_reg[next_seq_next[SLOT_W-1:0]] <= new_word;
    end
  end

  assign stored_word = replay_word_reg[fetch_seq[SLOT_W-1:0]];
  assign clean_next = fetch ? stored_word : new_word;

  // Take an injection request in the first cycle that it is armed, and flip its bits in
  // the word of the next cycle
  assign inject_take = inject_arm && !inject_armed_reg;

  genvar b;
  generate
    for (b = 0; b < `MAR_FWD_W; b = b + 1) begin : g_flip
      localparam [`MAR_FWD_BIT_W-1:0] INDEX = b;
      assign flip_next[b] = inject_take && ((inject_bit_a == INDEX) ^ (inject_two && (inject_bit_b == INDEX)));
    end
  endgenerate

  // Register the link word and the injection. The reset value is the idle word numbered 0,
  // whose check bits are zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      link_word_reg <= {`MAR_FWD_W{1'b0}};
      inject_armed_reg <= 1'b0;
    end else begin
      link_word_reg <= clean_next ^ flip_next;
      inject_armed_reg <= inject_take;
    end
  end

  assign m_link_word = link_word_reg;
  assign inject_done = inject_armed_reg;

endmodule

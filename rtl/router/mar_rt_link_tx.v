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

  // Replay buffer entry: {vc, tail, head, payload}
  localparam E_HEAD = `MAR_FLIT_W;
  localparam E_TAIL = E_HEAD + 1;
  localparam E_VC = E_TAIL + 1;
  localparam ENTRY_W = E_VC + `MAR_VC_W;

  // Forward word below its check bits
  localparam RAW_W = `MAR_CCODE_K + `MAR_DCODE_K;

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
  reg  [               SEQ_W-1:0] next_seq_reg;
  wire [               SEQ_W-1:0] next_seq_next;
  reg  [               SEQ_W-1:0] ack_seq_reg;
  reg  [                RQ_W-1:0] served_rq_reg;
  reg                             rewind_reg;
  reg                             replay_reg;
  reg  [               SEQ_W-1:0] replay_seq_reg;
  reg                             bypass_reg;
  reg  [             ENTRY_W-1:0] bypass_entry_reg;
  reg                             granted_reg;
  reg                             ready_reg;

  wire [             ENTRY_W-1:0] new_entry;
  wire [             ENTRY_W-1:0] read_entry;
  wire [             ENTRY_W-1:0] replay_entry;
  wire [               SEQ_W-1:0] resume_seq;
  wire                            resume_in_buffer;
  wire [               SEQ_W-1:0] fetch_seq;
  wire                            fetch;
  wire [               SEQ_W-1:0] occupancy;
  wire [               SEQ_W-1:0] pending;

  wire                            word_valid;
  wire [               SEQ_W-1:0] word_seq;
  wire [             ENTRY_W-1:0] word_entry;
  wire [               RAW_W-1:0] raw_word;
  wire [          `MAR_CCODE_R:0] control_check;
  wire [          `MAR_DCODE_R:0] data_check;
  wire [          `MAR_FWD_W-1:0] clean_word;
  wire [          `MAR_FWD_W-1:0] flip_mask;

  reg                             inject_armed_reg;
  reg  [      `MAR_FWD_BIT_W-1:0] inject_bit_a_reg;
  reg  [      `MAR_FWD_BIT_W-1:0] inject_bit_b_reg;
  reg                             inject_two_reg;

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
  assign reverse_uncorrectable = reverse_bad;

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

  // Number new flits and track the acknowledgement
  assign next_seq_next = next_seq_reg + {{(SEQ_W - 1) {1'b0}}, s_flit_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_seq_reg  <= {SEQ_W{1'b0}};
      ack_seq_reg   <= {SEQ_W{1'b0}};
      served_rq_reg <= {RQ_W{1'b0}};
      rewind_reg    <= 1'b0;
    end else begin
      next_seq_reg <= next_seq_next;
      if (reverse_good) begin
        ack_seq_reg   <= reverse_ack;
        served_rq_reg <= reverse_rq;
      end
      rewind_reg <= reverse_good && (reverse_rq != served_rq_reg);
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
      bypass_reg <= 1'b0;
    end else begin
      replay_reg <= fetch;
      replay_seq_reg <= fetch_seq;
      bypass_reg <= fetch && s_flit_valid && (fetch_seq == next_seq_reg);
    end
  end

  // Store every new flit at the slot of its number
  assign new_entry = {s_flit_vc, s_flit_tail, s_flit_head, s_flit_data};

  mar_ram_tp #(
      .DEPTH (`MAR_LINK_REPLAY),
      .WIDTH (ENTRY_W),
      .ADDR_W(SLOT_W)
  ) u_replay (
      .clk       (clk),
      .write     (s_flit_valid),
      .write_addr(next_seq_reg[SLOT_W-1:0]),
      .write_data(new_entry),
      .read      (fetch),
      .read_addr (fetch_seq[SLOT_W-1:0]),
      .read_data (read_entry)
  );

  // Hold a flit that is read in the cycle it is written, because the buffer returns the old
  // slot then
  always @(posedge clk) begin
    if (fetch && s_flit_valid && (fetch_seq == next_seq_reg)) begin
      bypass_entry_reg <= new_entry;
    end
  end

  assign replay_entry = bypass_reg ? bypass_entry_reg : read_entry;

  // Count the buffer and the flits granted on their way to it
  assign occupancy = next_seq_reg - ack_seq_reg;
  assign pending = occupancy + {{(SEQ_W - 1) {1'b0}}, s_flit_valid} + {{(SEQ_W - 1) {1'b0}}, granted_reg};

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

  // Choose the word on the link
  assign word_valid = replay_reg || s_flit_valid;
  assign word_seq = replay_reg ? replay_seq_reg : next_seq_reg;
  assign word_entry = replay_reg ? replay_entry : (new_entry & {ENTRY_W{s_flit_valid}});

  assign raw_word[`MAR_FWD_PAYLOAD] = word_entry[`MAR_FLIT_W-1:0];
  assign raw_word[`MAR_FWD_VALID] = word_valid;
  assign raw_word[`MAR_FWD_VC] = word_entry[E_VC+:`MAR_VC_W];
  assign raw_word[`MAR_FWD_HEAD] = word_entry[E_HEAD];
  assign raw_word[`MAR_FWD_TAIL] = word_entry[E_TAIL];
  assign raw_word[`MAR_FWD_SEQ] = word_seq;

  // Encode both codes
  mar_ecc_enc #(
      .DATA_W (`MAR_CCODE_K),
      .CHECK_W(`MAR_CCODE_R + 1)
  ) u_control_enc (
      .data (raw_word[`MAR_CCODE_DATA]),
      .check(control_check)
  );

  mar_ecc_enc #(
      .DATA_W (`MAR_DCODE_K),
      .CHECK_W(`MAR_DCODE_R + 1)
  ) u_data_enc (
      .data (raw_word[`MAR_DCODE_DATA]),
      .check(data_check)
  );

  assign clean_word = {data_check, control_check, raw_word};

  // Take an injection request in the first cycle that it is armed
  always @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_reg <= 1'b0;
      inject_bit_a_reg <= {`MAR_FWD_BIT_W{1'b0}};
      inject_bit_b_reg <= {`MAR_FWD_BIT_W{1'b0}};
      inject_two_reg   <= 1'b0;
    end else begin
      inject_armed_reg <= inject_arm && !inject_armed_reg;
      if (inject_arm && !inject_armed_reg) begin
        inject_bit_a_reg <= inject_bit_a;
        inject_bit_b_reg <= inject_bit_b;
        inject_two_reg   <= inject_two;
      end
    end
  end

  // Flip the armed bits after the encoders
  genvar b;
  generate
    for (b = 0; b < `MAR_FWD_W; b = b + 1) begin : g_flip
      localparam [`MAR_FWD_BIT_W-1:0] INDEX = b;
      assign flip_mask[b] = inject_armed_reg &&
          ((inject_bit_a_reg == INDEX) ^ (inject_two_reg && (inject_bit_b_reg == INDEX)));
    end
  endgenerate

  assign m_link_word = clean_word ^ flip_mask;
  assign inject_done = inject_armed_reg;

endmodule

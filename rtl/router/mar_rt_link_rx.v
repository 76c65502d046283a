// Mesh link receiver

`include "mar_defs.vh"

module mar_rt_link_rx (
    input wire clk,
    input wire rst_n,

    input  wire [`MAR_FWD_W-1:0] s_link_word,
    output wire [`MAR_REV_W-1:0] s_link_reverse,

    output wire                   m_flit_valid,
    output wire [  `MAR_VC_W-1:0] m_flit_vc,
    output wire                   m_flit_head,
    output wire                   m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,

    input wire                        slot_freed,
    input wire [       `MAR_VC_W-1:0] slot_freed_vc,
    input wire [     `MAR_CONG_W-1:0] congestion_next,
    input wire [`MAR_LINK_FAIL_W-1:0] fail_threshold,

    output wire                       word_corrected,
    output wire                       replay_requested,
    output wire                       word_uncorrectable,
    output wire                       link_failed,
    output wire                       link_fail_event,
    output wire [`MAR_LINK_SEQ_W-1:0] expected_seq
);

  localparam SEQ_W = `MAR_LINK_SEQ_W;
  localparam RQ_W = `MAR_LINK_RQ_W;
  localparam FAIL_W = `MAR_LINK_FAIL_W;
  localparam CREDIT_W = `MAR_CREDIT_W;
  localparam TIMER_W = 4;
  localparam RAW_W = `MAR_CCODE_K + `MAR_DCODE_K;

  localparam integer LAST_TICK_INDEX = `MAR_LINK_TIMEOUT - 1;
  localparam [TIMER_W-1:0] LAST_TICK = LAST_TICK_INDEX[TIMER_W-1:0];
  localparam [FAIL_W-1:0] MOST_REQUESTS = {FAIL_W{1'b1}};

  // A valid flit up to 7 ahead is a gap, and an idle word up to 8 ahead
  localparam [SEQ_W-1:0] FLIT_GAP_LAST = `MAR_LINK_REPLAY - 1;
  localparam [SEQ_W-1:0] IDLE_GAP_LAST = `MAR_LINK_REPLAY;

  wire [        `MAR_CCODE_K-1:0] control_fields;
  wire                            control_corrected;
  wire                            control_bad;
  wire [        `MAR_DCODE_K-1:0] data_fields;
  wire                            data_corrected;
  wire                            data_bad;
  // Corrected check bits and syndromes have no use past the classification
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          `MAR_CCODE_R:0] control_check_fixed;
  wire [          `MAR_CCODE_R:0] control_syndrome;
  wire [          `MAR_DCODE_R:0] data_check_fixed;
  wire [          `MAR_DCODE_R:0] data_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [               RAW_W-1:0] fixed_word;
  wire                            word_good;
  wire                            word_flit;
  wire [               SEQ_W-1:0] distance;
  wire                            flit_gap;
  wire                            idle_gap;
  wire                            accept;
  wire                            enter_wait;
  wire                            end_wait;
  wire                            timeout;
  wire                            request;
  wire [              FAIL_W-1:0] requests_next;
  wire                            fail_now;

  reg  [               SEQ_W-1:0] expected_reg;
  reg                             waiting_reg;
  reg  [                RQ_W-1:0] rq_reg;
  reg  [             TIMER_W-1:0] timer_reg;
  reg  [              FAIL_W-1:0] requests_reg;
  reg                             failed_reg;
  reg                             fail_event_reg;
  reg                             word_corrected_reg;
  reg                             replay_requested_reg;
  reg                             word_uncorrectable_reg;
  reg  [`MAR_NUM_VC*CREDIT_W-1:0] credit_count_reg;

  wire [`MAR_NUM_VC*CREDIT_W-1:0] credit_count_next;
  wire [         `MAR_NUM_VC-1:0] credit_freed;

  wire [        `MAR_RCODE_K-1:0] held_fields;
  reg  [        `MAR_RCODE_K-1:0] expected_step_fields;
  reg  [        `MAR_RCODE_K-1:0] rq_step_fields;
  wire [        `MAR_RCODE_K-1:0] reset_fields;
  wire [        `MAR_RCODE_K-1:0] reverse_fields_next;
  wire [          `MAR_RCODE_R:0] held_check;
  wire [          `MAR_RCODE_R:0] expected_check_step;
  wire [          `MAR_RCODE_R:0] rq_check_step;
  wire [          `MAR_RCODE_R:0] credit_check_step     [0:`MAR_NUM_VC-1];
  reg  [          `MAR_RCODE_R:0] freed_check_step;
  wire [          `MAR_RCODE_R:0] reverse_check_next;
  wire [          `MAR_RCODE_R:0] reset_check;
  reg  [          `MAR_REV_W-1:0] reverse_reg;
  integer                         vc_index;

  // Decode and correct both codes
  mar_ecc_dec #(
      .DATA_W (`MAR_CCODE_K),
      .CHECK_W(`MAR_CCODE_R + 1)
  ) u_control_dec (
      .data(s_link_word[`MAR_CCODE_DATA]),
      .check(s_link_word[`MAR_FWD_CCHK]),
      .corrected_data(control_fields),
      .corrected_check(control_check_fixed),
      .syndrome(control_syndrome),
      .corrected(control_corrected),
      .uncorrectable(control_bad)
  );

  mar_ecc_dec #(
      .DATA_W (`MAR_DCODE_K),
      .CHECK_W(`MAR_DCODE_R + 1)
  ) u_data_dec (
      .data(s_link_word[`MAR_DCODE_DATA]),
      .check(s_link_word[`MAR_FWD_DCHK]),
      .corrected_data(data_fields),
      .corrected_check(data_check_fixed),
      .syndrome(data_syndrome),
      .corrected(data_corrected),
      .uncorrectable(data_bad)
  );

  assign fixed_word = {control_fields, data_fields};

  // Classify the word
  assign word_good = !control_bad && !data_bad;
  assign word_flit = fixed_word[`MAR_FWD_VALID];
  assign distance = fixed_word[`MAR_FWD_SEQ] - expected_reg;
  assign flit_gap = (distance != {SEQ_W{1'b0}}) && (distance <= FLIT_GAP_LAST);
  assign idle_gap = (distance != {SEQ_W{1'b0}}) && (distance <= IDLE_GAP_LAST);

  assign accept = word_good && word_flit && (distance == {SEQ_W{1'b0}});
  assign end_wait = waiting_reg && word_good && (distance == {SEQ_W{1'b0}});
  assign enter_wait = !waiting_reg && (!word_good || (word_flit ? flit_gap : idle_gap));
  assign timeout = waiting_reg && !end_wait && (timer_reg == LAST_TICK);
  assign request = enter_wait || timeout;

  // Pass the accepted flit to the buffer write
  assign m_flit_valid = accept;
  assign m_flit_vc = fixed_word[`MAR_FWD_VC];
  assign m_flit_head = fixed_word[`MAR_FWD_HEAD];
  assign m_flit_tail = fixed_word[`MAR_FWD_TAIL];
  assign m_flit_data = fixed_word[`MAR_FWD_PAYLOAD];

  // Count requests for the expected flit, and flag a failure at the threshold
  assign requests_next = (requests_reg == MOST_REQUESTS) ? requests_reg : requests_reg + 1'b1;
  assign fail_now = request && !failed_reg && (requests_next >= fail_threshold);

  // Update the receiver state
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_reg   <= {SEQ_W{1'b0}};
      waiting_reg    <= 1'b0;
      rq_reg         <= {RQ_W{1'b0}};
      timer_reg      <= {TIMER_W{1'b0}};
      requests_reg   <= {FAIL_W{1'b0}};
      failed_reg     <= 1'b0;
      fail_event_reg <= 1'b0;
    end else begin
      if (accept) begin
        expected_reg <= expected_reg + 1'b1;
      end

      if (enter_wait) begin
        waiting_reg <= 1'b1;
      end else if (end_wait) begin
        waiting_reg <= 1'b0;
      end

      if (request) begin
        rq_reg <= rq_reg + 1'b1;
      end

      if (request || !waiting_reg || end_wait) begin
        timer_reg <= {TIMER_W{1'b0}};
      end else begin
        timer_reg <= timer_reg + 1'b1;
      end

      if (end_wait) begin
        requests_reg <= {FAIL_W{1'b0}};
      end else if (request) begin
        requests_reg <= requests_next;
      end

      if (end_wait) begin
        failed_reg <= 1'b0;
      end else if (fail_now) begin
        failed_reg <= 1'b1;
      end

      fail_event_reg <= fail_now;
    end
  end

  // Count the credits of each VC since reset
  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      localparam [`MAR_VC_W-1:0] VC_ID = v;

      wire [CREDIT_W-1:0] count;
      reg [`MAR_RCODE_K-1:0] step_fields;

      assign count = credit_count_reg[v*CREDIT_W+:CREDIT_W];
      assign credit_freed[v] = slot_freed && (slot_freed_vc == VC_ID);
      assign credit_count_next[v*CREDIT_W+:CREDIT_W] = credit_freed[v] ? count + 1'b1 : count;

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_count_reg[v*CREDIT_W+:CREDIT_W] <= {CREDIT_W{1'b0}};
        end else begin
          credit_count_reg[v*CREDIT_W+:CREDIT_W] <= credit_count_next[v*CREDIT_W+:CREDIT_W];
        end
      end

      // Precompute the check bits that a credit of this VC flips
      always @(*) begin
        step_fields = {`MAR_RCODE_K{1'b0}};
        step_fields[v*CREDIT_W+:CREDIT_W] = count ^ (count + 1'b1);
      end

      mar_ecc_enc #(
          .DATA_W (`MAR_RCODE_K),
          .CHECK_W(`MAR_RCODE_R + 1)
      ) u_credit_enc (
          .data (step_fields),
          .check(credit_check_step[v])
      );
    end
  endgenerate

  // Encode the next reverse word. The code is linear, so the word is encoded from the held
  // counts and the check bits that each advancing count flips are XORed in last, to keep
  // the decoder and the switch grant off the encoder.
  always @(*) begin
    expected_step_fields = {`MAR_RCODE_K{1'b0}};
    expected_step_fields[`MAR_REV_ACK] = expected_reg ^ (expected_reg + 1'b1);
    rq_step_fields = {`MAR_RCODE_K{1'b0}};
    rq_step_fields[`MAR_REV_RQ] = rq_reg ^ (rq_reg + 1'b1);
  end

  assign held_fields[`MAR_REV_CREDIT] = credit_count_reg;
  assign held_fields[`MAR_REV_ACK] = expected_reg;
  assign held_fields[`MAR_REV_RQ] = rq_reg;
  assign held_fields[`MAR_REV_CONG] = congestion_next;

  mar_ecc_enc #(
      .DATA_W (`MAR_RCODE_K),
      .CHECK_W(`MAR_RCODE_R + 1)
  ) u_held_enc (
      .data (held_fields),
      .check(held_check)
  );

  mar_ecc_enc #(
      .DATA_W (`MAR_RCODE_K),
      .CHECK_W(`MAR_RCODE_R + 1)
  ) u_expected_enc (
      .data (expected_step_fields),
      .check(expected_check_step)
  );

  mar_ecc_enc #(
      .DATA_W (`MAR_RCODE_K),
      .CHECK_W(`MAR_RCODE_R + 1)
  ) u_rq_enc (
      .data (rq_step_fields),
      .check(rq_check_step)
  );

  // Pick the step of the one VC that takes a credit
  always @(*) begin
    freed_check_step = {(`MAR_RCODE_R + 1) {1'b0}};
    for (vc_index = 0; vc_index < `MAR_NUM_VC; vc_index = vc_index + 1) begin
      if (credit_freed[vc_index]) begin
        freed_check_step = freed_check_step | credit_check_step[vc_index];
      end
    end
  end

  assign reverse_fields_next[`MAR_REV_CREDIT] = credit_count_next;
  assign reverse_fields_next[`MAR_REV_ACK] = accept ? expected_reg + 1'b1 : expected_reg;
  assign reverse_fields_next[`MAR_REV_RQ] = request ? rq_reg + 1'b1 : rq_reg;
  assign reverse_fields_next[`MAR_REV_CONG] = congestion_next;

  assign reverse_check_next = held_check
      ^ (expected_check_step & {(`MAR_RCODE_R + 1) {accept}})
      ^ (rq_check_step & {(`MAR_RCODE_R + 1) {request}})
      ^ freed_check_step;

  // Encode the reverse word of reset, which reports the full room
  assign reset_fields[`MAR_REV_CREDIT] = {(`MAR_NUM_VC * CREDIT_W) {1'b0}};
  assign reset_fields[`MAR_REV_ACK] = {SEQ_W{1'b0}};
  assign reset_fields[`MAR_REV_RQ] = {RQ_W{1'b0}};
  assign reset_fields[`MAR_REV_CONG] = `MAR_MEASURE_FULL;

  mar_ecc_enc #(
      .DATA_W (`MAR_RCODE_K),
      .CHECK_W(`MAR_RCODE_R + 1)
  ) u_reset_enc (
      .data (reset_fields),
      .check(reset_check)
  );

  // Register the reverse word and the events of the word just taken
  always @(posedge clk) begin
    if (!rst_n) begin
      reverse_reg            <= {reset_check, reset_fields};
      word_corrected_reg     <= 1'b0;
      replay_requested_reg   <= 1'b0;
      word_uncorrectable_reg <= 1'b0;
    end else begin
      reverse_reg            <= {reverse_check_next, reverse_fields_next};
      word_corrected_reg     <= word_good && (control_corrected || data_corrected);
      replay_requested_reg   <= request;
      word_uncorrectable_reg <= !word_good;
    end
  end

  assign s_link_reverse = reverse_reg;

  // Report the events and status
  assign word_corrected = word_corrected_reg;
  assign word_uncorrectable = word_uncorrectable_reg;
  assign replay_requested = replay_requested_reg;
  assign link_failed = failed_reg;
  assign link_fail_event = fail_event_reg;
  assign expected_seq = expected_reg;

endmodule

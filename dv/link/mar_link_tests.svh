// Link pair tests

task automatic step(int cycles = 1);
  repeat (cycles) @(cycle_done);
endtask

function automatic void progress(string where);
  $display("  %s: cycle %0d, %0d flits granted, %0d accepted, %0d replay requests, %0d corrected, %0d uncorrectable",
           where, cycle - test_start_cycle, granted_total, accepted_total, rm_requests, rm_corrected,
           rm_uncorrectable);
endfunction

// Reset both units together and return after the first cycle out of reset
task automatic mesh_reset(int cycles);
  reset_cycles_left = cycles;
  do step(); while (reset_cycles_left > 0 || !rst_n);
endtask

task automatic start_test(string name, int seed);
  test_name = name;
  test_errors = 0;
  rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed) ^ (64'(seed_offset) << 20);
  default_controls();
  $display("RUN  %s", name);
  test_start_cycle = cycle;
  mesh_reset(3);
endtask

function automatic bit source_idle();
  bit idle = src_directed.size() == 0 && !pipe_a_valid && !pipe_b_valid;
  for (int v = 0; v < 4; v++) idle &= src_remaining[v] == 0;
  return idle && src_budget == 0;
endfunction

function automatic bit link_quiet();
  bit quiet = source_idle() && tm_cursor == tm_new && tm_new == tm_presented_count && !tm_pending && !rm_wait;
  for (int v = 0; v < 4; v++) quiet &= expected_flits[v].size() == 0 && occupancy[v] == 0 && src_credit[v] == DEPTH;
  return quiet;
endfunction

// Grant a number of flits and wait until the source has sent them
task automatic send_flits(int flits, int limit);
  longint start = cycle;
  src_budget += flits;
  src_enable = 1;
  while (!source_idle()) begin
    step();
    if ((cycle - start) % 2000 == 0) progress("running");
    if (cycle - start > limit) begin
      error($sformatf("source still has flits after %0d cycles", limit));
      break;
    end
  end
  src_enable = 0;
  progress("sent");
endtask

// Remove every error and wait until each flit is accepted and each credit is back
task automatic drain(int limit = 2000);
  longint start = cycle;
  src_enable = 0;
  src_budget = 0;
  fwd_rate = 0;
  rev_rate = 0;
  fwd_stuck_mask = '0;
  rev_hold_bad = 0;
  sink_bp_percent = 0;
  sink_block_mask = 0;
  while (!link_quiet()) begin
    step();
    if (cycle - start > limit) begin
      error($sformatf("link not drained after %0d cycles: %0d flits sent, %0d accepted, wait %0d", limit, granted_total,
                      accepted_total, rm_wait));
      for (int v = 0; v < 4; v++)
        $display("  VC %0d: %0d expected, %0d buffered, %0d credits", v, expected_flits[v].size(), occupancy[v],
                 src_credit[v]);
      break;
    end
  end
  step(4);
  if (dut_requests != rm_requests) error($sformatf("%0d replay requests, model %0d", dut_requests, rm_requests));
  if (dut_fail_events != rm_fail_events)
    error($sformatf("%0d link failures, model %0d", dut_fail_events, rm_fail_events));
  if (dut_corrected != rm_corrected) error($sformatf("%0d corrected words, model %0d", dut_corrected, rm_corrected));
  progress("drained");
endtask

function automatic void expect_applied(string label, int count);
  if (label_count(label) != count)
    error($sformatf("case not reached: %s applied %0d times, expected %0d", label, label_count(label), count));
endfunction

function automatic void expect_at_least(string what, int seen, int least);
  if (seen < least) error($sformatf("case not reached: %s is %0d, expected at least %0d", what, seen, least));
endfunction

function automatic void expect_equal(string what, int seen, int wanted);
  if (seen != wanted) error($sformatf("%s is %0d, expected %0d", what, seen, wanted));
endfunction

task automatic end_test();
  if (test_errors == 0) begin
    passed++;
    $display("PASS %s", test_name);
  end else begin
    failed++;
    $display("FAIL %s: %0d errors", test_name, test_errors);
  end
endtask

function automatic bit [FWD_W-1:0] bits2(int first, int second);
  bit [FWD_W-1:0] pattern = '0;
  pattern[first] = 1'b1;
  pattern[second] = 1'b1;
  return pattern;
endfunction

function automatic bit [FWD_W-1:0] bits1(int first);
  bit [FWD_W-1:0] pattern = '0;
  pattern[first] = 1'b1;
  return pattern;
endfunction

// Queue a directed forward fault
function automatic void add_fwd(string label, bit [FWD_W-1:0] pattern, int want_valid, int want_head = -1,
                                int want_tail = -1, int skip = 0, int count = 1);
  fwd_fault fault = new();
  fault.label = label;
  fault.pattern = pattern;
  fault.want_valid = want_valid;
  fault.want_head = want_head;
  fault.want_tail = want_tail;
  fault.skip = skip;
  fault.count = count;
  fwd_faults.push_back(fault);
endfunction

function automatic void add_rev(string label, int kind, int count, int skip = 0);
  rev_fault fault = new();
  fault.label = label;
  fault.kind = kind;
  fault.count = count;
  fault.skip = skip;
  fault.pattern = 34'b1001;
  rev_faults.push_back(fault);
endfunction

function automatic flit_t directed_flit(int vc, bit head, bit tail);
  flit_t flit;
  for (int i = 0; i < 9; i++) flit.payload[i*32+:32] = rnd();
  flit.payload[31:0] = src_serial;
  src_serial++;
  flit.vc = 2'(vc);
  flit.head = head;
  flit.tail = tail;
  return flit;
endfunction

// Own code against the worked example and single and double flips
task automatic code_model();
  bit [FWD_W-1:0] word;
  bit [REV_W-1:0] reverse;
  fwd_fields_t fields;
  start_test("code_model", 1);
  word = fwd_encode(0, 0, 0, 0, 4'd1, '0);
  if (word[`MAR_FWD_CCHK] != 7'h2c) error($sformatf("idle word with SEQ 1 has CCHK 0x%0h, expected 0x2c", word[303:297]));
  if (word[`MAR_FWD_DCHK] != 0) error("idle word has a data check bit set");
  if (rev_encode(0, 0, 0, 0) != 0) error("reverse word of zeros is not a codeword");
  for (int n = 0; n < 300; n++) begin
    flit_t flit = directed_flit(rnd_below(4), rnd(), rnd());
    bit [3:0] seq = 4'(rnd());
    int first = rnd_below(FWD_W);
    int second = rnd_below(FWD_W);
    word = fwd_encode_flit(flit, seq);
    fields = fwd_decode(word);
    if (!fields.good || fields.corrected || !same_flit(fields, flit) || fields.seq != seq) error("clean word misread");
    fields = fwd_decode(word ^ bits1(first));
    if (!fields.good || !fields.corrected || !same_flit(fields, flit) || fields.seq != seq)
      error($sformatf("single flip of bit %0d not corrected", first));
    if (second != first) begin
      fields = fwd_decode(word ^ bits2(first, second));
      if (((first >= 256 && first < 304) == (second >= 256 && second < 304)) ? fields.good :
          (!fields.good || !same_flit(fields, flit)))
        error($sformatf("double flip of bits %0d and %0d misread", first, second));
    end
    reverse = rev_encode(16'(rnd()), 4'(rnd()), 2'(rnd()), 5'(rnd()));
    if (rev_decode(reverse ^ (34'(1) << (first % REV_W))).credit != reverse[15:0]) error("reverse flip not corrected");
    if (first % REV_W != second % REV_W && rev_decode(reverse ^ (34'(1) << (first % REV_W)) ^ (34'(1) << (second % REV_W))).good)
      error("reverse double flip not detected");
  end
  end_test();
endtask

// Random traffic at a set error rate per word, in parts per 100,000
task automatic random_traffic(string name, int seed, int flits, int forward, int reverse, int backpressure);
  start_test(name, seed);
  fwd_rate = forward;
  rev_rate = reverse;
  sink_bp_percent = backpressure;
  sink_in_order = backpressure == 0;
  src_max_len = 9;
  if (forward > 0 || reverse > 0) src_grant_percent = 80;
  send_flits(flits, flits * 20);
  drain(4000);
  expect_equal("flits accepted", accepted_total, granted_total);
  if (forward > 0) begin
    expect_at_least("forward words flipped", random_fwd_errors, 10);
    expect_at_least("corrected words", rm_corrected, 1);
    expect_at_least("uncorrectable words", rm_uncorrectable, 1);
  end
  if (reverse > 0) begin
    expect_at_least("reverse words flipped", random_rev_errors, 10);
    expect_at_least("uncorrectable reverse words", model_reverse_uncorrectable, 1);
  end
  if (forward == 0 && reverse == 0) begin
    expect_equal("replay requests", rm_requests, 0);
    expect_equal("cycles with ready low", ready_low_cycles, 0);
    if (backpressure == 0) begin
      expect_equal("cycles the source could not send", stall_cycles, 0);
      expect_equal("cycles from first to last grant", int'(last_grant_cycle - first_grant_cycle + 1), grant_cycles);
    end
  end
  $display("  %0d forward and %0d reverse words flipped at random, %0d cycles with ready low", random_fwd_errors,
           random_rev_errors, ready_low_cycles);
  end_test();
endtask

// One flip on head, body, tail and idle words and on VALID
task automatic single_errors();
  start_test("single_errors", 11);
  src_max_len = 4;
  src_grant_percent = 40;
  add_fwd("head data bit", bits1(17), 1, 1, 0, 3);
  add_fwd("body strobe bit", bits1(260), 1, 0, 0, 3);
  add_fwd("tail data check bit", bits1(306), 1, 0, 1, 3);
  add_fwd("idle SEQ bit", bits1(294), 0, -1, -1, 3);
  add_fwd("VALID of a flit", bits1(`MAR_FWD_VALID), 1, -1, -1, 3);
  add_fwd("VALID of an idle word", bits1(`MAR_FWD_VALID), 0, -1, -1, 3);
  add_fwd("control parity of a head", bits1(303), 1, 1, -1, 3);
  add_fwd("data parity of a body", bits1(313), 1, 0, 0, 3);
  send_flits(600, 10000);
  drain();
  foreach (fwd_faults[i]) error($sformatf("case not reached: %s", fwd_faults[i].label));
  expect_equal("corrected words", rm_corrected, 8);
  expect_equal("replay requests", rm_requests, 0);
  end_test();
endtask

// Two flips in one code on head, body, tail and idle words and on VALID
task automatic double_errors();
  start_test("double_errors", 12);
  src_max_len = 4;
  src_grant_percent = 40;
  add_fwd("head data bits", bits2(5, 200), 1, 1, 0, 20);
  add_fwd("body strobe and SEQ", bits2(270, 295), 1, 0, 0, 20);
  add_fwd("tail HEAD and TAIL", bits2(`MAR_FWD_HEAD, `MAR_FWD_TAIL), 1, 0, 1, 20);
  add_fwd("idle data bits", bits2(3, 4), 0, -1, -1, 20);
  add_fwd("VALID and VC of a flit", bits2(`MAR_FWD_VALID, 289), 1, -1, -1, 20);
  add_fwd("VALID and SEQ of an idle word", bits2(`MAR_FWD_VALID, 296), 0, -1, -1, 20);
  add_fwd("single-flit packet data checks", bits2(304, 312), 1, 1, 1, 5);
  foreach (fwd_faults[i]) fwd_faults[i].want_quiet = 1;
  send_flits(1500, 20000);
  drain();
  foreach (fwd_faults[i]) error($sformatf("case not reached: %s", fwd_faults[i].label));
  expect_equal("uncorrectable words", rm_uncorrectable, 7);
  expect_equal("replay requests", rm_requests, 7);
  expect_equal("link failures", rm_fail_events, 0);
  end_test();
endtask

// Errors on replayed copies of a flit
task automatic errors_during_replay();
  fwd_fault fault;
  start_test("errors_during_replay", 13);
  src_max_len = 6;
  add_fwd("first sending", bits2(40, 41), 1, -1, -1, 50);
  fault = new();
  fault.label = "first replayed copy";
  fault.pattern = bits2(280, 290);
  fault.want_replay = 1;
  fwd_faults.push_back(fault);
  fault = new();
  fault.label = "later replayed copy";
  fault.pattern = bits1(100);
  fault.want_replay = 1;
  fault.skip = 3;
  fwd_faults.push_back(fault);
  send_flits(800, 10000);
  drain();
  expect_applied("first sending", 1);
  expect_applied("first replayed copy", 1);
  expect_applied("later replayed copy", 1);
  expect_at_least("replays started", replays_started, 2);
  expect_at_least("replay requests", rm_requests, 2);
  end_test();
endtask

// A request that reaches the sender while it replays restarts the replay
task automatic replay_restart();
  fwd_fault fault;
  start_test("replay_restart", 30);
  for (int i = 0; i < 3; i++) begin
    add_fwd("trigger", bits2(33, 34), 1, -1, -1, 60, 1);
    fwd_faults[$].want_replay = 0;
    fault = new();
    fault.label = "second replayed copy";
    fault.pattern = bits2(290, 292);
    fault.want_replay = 1;
    fault.skip = 1;
    fwd_faults.push_back(fault);
  end
  send_flits(800, 10000);
  drain();
  expect_applied("trigger", 3);
  expect_applied("second replayed copy", 3);
  expect_at_least("requests that reached the sender during a replay", replay_restarts, 1);
  end_test();
endtask

// Random errors in both directions with a failure threshold of one request
task automatic random_threshold_1();
  start_test("random_threshold_1", 32);
  fail_threshold = 4'd1;
  fwd_rate = 1000;
  rev_rate = 1000;
  sink_bp_percent = 20;
  src_grant_percent = 80;
  send_flits(3000, 60000);
  drain();
  expect_at_least("link failures", rm_fail_events, 5);
  end_test();
endtask

// Random errors in both directions with a mesh reset every few hundred cycles
task automatic random_with_resets();
  int resets = 0;
  start_test("random_with_resets", 31);
  fwd_rate = 1000;
  rev_rate = 1000;
  sink_bp_percent = 20;
  sink_in_order = 0;
  for (int round = 0; round < 6; round++) begin
    src_budget = 100000;
    src_enable = 1;
    step(300 + rnd_below(400));
    progress("reset");
    src_budget = 0;
    for (int v = 0; v < 4; v++) src_remaining[v] = 0;
    mesh_reset(1 + rnd_below(3));
    resets++;
  end
  send_flits(500, 10000);
  drain();
  expect_equal("mesh resets", resets, 6);
  expect_at_least("forward words flipped", random_fwd_errors, 10);
  end_test();
endtask

// Double errors on consecutive words, then on both directions at once
task automatic back_to_back_errors();
  start_test("back_to_back_errors", 14);
  add_fwd("three in a row", bits2(7, 9), 1, -1, -1, 40, 3);
  send_flits(300, 5000);
  drain();
  expect_applied("three in a row", 3);
  if (label_count("three in a row") == 3 && apply_cycles["three in a row"][2] - apply_cycles["three in a row"][0] != 2)
    error("case not reached: the three errors were not on consecutive words");

  // Flip both directions in the same four cycles of a saturated link
  src_budget = 300;
  src_enable = 1;
  step(30);
  for (int i = 0; i < 4; i++) begin
    fwd_fault fault = new();
    rev_fault reverse = new();
    fault.label = "forward with reverse";
    fault.pattern = bits2(11 + i, 13 + i);
    fault.want_cycle = cycle + 5 + i;
    fwd_faults.push_back(fault);
    reverse.label = "reverse with forward";
    reverse.pattern = 34'(3) << i;
    reverse.want_cycle = cycle + 5 + i;
    rev_faults.push_back(reverse);
  end
  send_flits(0, 5000);
  drain();
  expect_applied("forward with reverse", 4);
  expect_applied("reverse with forward", 4);
  end_test();
endtask

// Acknowledgements lost on the reverse channel
task automatic lost_acknowledgement();
  start_test("lost_acknowledgement", 15);
  add_rev("new ACK", REV_NEW_ACK, 20, 30);
  send_flits(600, 10000);
  drain();
  expect_applied("new ACK", 20);
  expect_equal("replay requests", rm_requests, 0);
  end_test();
endtask

// Credit returns lost on the reverse channel
task automatic lost_credit_word();
  start_test("lost_credit_word", 16);
  src_grant_percent = 50;
  sink_bp_percent = 30;
  sink_in_order = 0;
  add_rev("new CREDIT", REV_NEW_CREDIT, 10, 30);
  send_flits(600, 10000);
  drain();
  expect_applied("new CREDIT", 10);
  end_test();
endtask

// A replay request lost on the reverse channel is raised again 16 cycles later
task automatic replay_request_timeout();
  start_test("replay_request_timeout", 17);
  src_grant_percent = 30;
  add_fwd("flit", bits2(60, 61), 1, -1, -1, 10);
  add_rev("new RQ", REV_NEW_RQ, TIMEOUT);
  send_flits(100, 5000);
  drain();
  expect_applied("flit", 1);
  expect_applied("new RQ", TIMEOUT);
  expect_equal("replay requests", dut_requests, 2);
  if (dut_request_cycles.size() == 2 && dut_request_cycles[1] - dut_request_cycles[0] != TIMEOUT)
    error($sformatf("request repeated after %0d cycles", dut_request_cycles[1] - dut_request_cycles[0]));
  end_test();
endtask

// Nothing acknowledged while the reverse channel is bad fills the replay buffer
task automatic full_replay_buffer();
  longint start;
  start_test("full_replay_buffer", 18);
  src_budget = 2000;
  src_enable = 1;
  step(50);
  rev_hold_bad = 1;
  start = cycle;
  step(100);
  rev_hold_bad = 0;
  expect_equal("largest count of flits granted and not acknowledged", max_unacknowledged, REPLAY);
  expect_at_least("cycles with ready low", ready_low_cycles, 50);
  send_flits(0, 10000);
  drain();
  end_test();
endtask

// Replays across the sequence wrap
task automatic sequence_wrap();
  fwd_fault fault;
  start_test("sequence_wrap", 19);
  for (int i = 0; i < 3; i++) begin
    fault = new();
    fault.label = "SEQ 15";
    fault.pattern = bits2(150, 151);
    fault.want_valid = 1;
    fault.want_replay = 0;
    fault.want_seq = 15;
    fault.skip = 1;
    fwd_faults.push_back(fault);
  end
  send_flits(400, 10000);
  drain();
  expect_applied("SEQ 15", 3);
  expect_at_least("replays across the wrap", replays_with_wrap, 1);
  expect_at_least("flits accepted", accepted_total, 100);
  end_test();
endtask

// Two stuck data wires make every word uncorrectable until the link fails, then they clear
task automatic stuck_bits_failure(string name, int threshold);
  longint first_bad;
  start_test(name, 20 + threshold);
  fail_threshold = 4'(threshold);
  src_clear_mask[100] = 1'b1;
  src_clear_mask[200] = 1'b1;
  src_grant_percent = 30;
  src_budget = 1000;
  src_enable = 1;
  step(60);
  fwd_stuck_mask[100] = 1'b1;
  fwd_stuck_mask[200] = 1'b1;
  fwd_stuck_value[100] = 1'b1;
  fwd_stuck_value[200] = 1'b1;
  first_bad = cycle + 1;
  step(TIMEOUT * threshold + 40);
  progress("stuck");
  expect_equal("link failures", dut_fail_events, 1);
  if (dut_fail_cycle >= 0 && dut_fail_cycle - first_bad != TIMEOUT * (threshold - 1) &&
      dut_fail_cycle - first_bad != TIMEOUT * (threshold - 1) + 1)
    error($sformatf("link failed %0d cycles after the first bad word, expected %0d", dut_fail_cycle - first_bad,
                    TIMEOUT * (threshold - 1)));
  if (!link_failed) error("link_failed low while every word is uncorrectable");
  fwd_stuck_mask = '0;
  step(40);
  if (link_failed) error("link_failed still high after the fault cleared");
  expect_at_least("cycle link_failed fell", int'(link_failed_fall_cycle), 1);
  send_flits(0, 10000);
  drain();
  end_test();
endtask

// Mesh reset while a replay is under way, then traffic again
task automatic mesh_reset_during_replay();
  bit reached = 0;
  int accepted_before;
  start_test("mesh_reset_during_replay", 22);
  add_fwd("flit", bits2(70, 71), 1, -1, -1, 30);
  src_budget = 500;
  src_enable = 1;
  for (int n = 0; n < 400 && !reached; n++) begin
    step();
    reached = tm_cursor < tm_new;
  end
  if (!reached) error("case not reached: no replay under way");
  progress("reset");
  src_budget = 0;
  mesh_reset(2);
  accepted_before = accepted_total;
  send_flits(500, 10000);
  drain();
  expect_equal("flits accepted after the reset", accepted_total - accepted_before, 500);
  end_test();
endtask

// A grant and a flipped word in the first cycle after reset
task automatic first_cycle_after_reset();
  fwd_fault fault;
  rev_fault reverse;
  start_test("first_cycle_after_reset", 23);
  step(5);
  src_budget = 40;
  src_enable = 1;
  src_max_len = 2;
  reset_cycles_left = 3;
  fault = new();
  fault.label = "first forward word";
  fault.pattern = bits2(300, 301);
  fault.want_cycle = cycle + 4;
  fwd_faults.push_back(fault);
  reverse = new();
  reverse.label = "first reverse word";
  reverse.pattern = 34'b11;
  reverse.want_cycle = cycle + 4;
  rev_faults.push_back(reverse);
  do step(); while (reset_cycles_left > 0 || !rst_n);
  if (first_grant_cycle != reset_release_cycle) error("case not reached: no grant in the first cycle after reset");
  send_flits(0, 5000);
  drain();
  expect_applied("first forward word", 1);
  expect_applied("first reverse word", 1);
  expect_equal("flits accepted", accepted_total, 40);
  end_test();
endtask

// One flip on every control bit of VC 0 flits while VCs 1 to 3 are full
task automatic control_bit_errors_full_vcs();
  fwd_fault fault;
  start_test("control_bit_errors_full_vcs", 24);
  sink_block_mask = 4'b1110;
  for (int v = 1; v < 4; v++) for (int n = 0; n < DEPTH; n++) src_directed.push_back(directed_flit(v, 1, 1));
  for (int n = 0; n < 200 && !(occupancy[1] == DEPTH && occupancy[2] == DEPTH && occupancy[3] == DEPTH); n++) step();
  if (occupancy[1] != DEPTH || occupancy[2] != DEPTH || occupancy[3] != DEPTH) error("VCs 1 to 3 did not fill");
  for (int b = 256; b < 304; b++) begin
    fault = new();
    fault.label = $sformatf("bit %0d", b);
    fault.pattern = bits1(b);
    fault.want_valid = 1;
    fault.want_vc = 0;
    if (b < 288) fault.want_head = 1;
    fault.skip = 1;
    fwd_faults.push_back(fault);
  end
  src_vc_mask = 4'b0001;
  src_max_len = 2;
  src_grant_percent = 60;
  sink_bp_percent = 20;
  src_budget = 400;
  src_enable = 1;
  while (fwd_faults.size() > 0 && src_budget > 0) step();
  progress("control bits");
  for (int b = 256; b < 304; b++) begin
    string label = $sformatf("bit %0d", b);
    if (!applied_others_full.exists(label) || applied_others_full[label] != 1)
      error($sformatf("case not reached: %s not flipped once with VCs 1 to 3 full", label));
  end
  expect_equal("replay requests", rm_requests, 0);
  expect_equal("corrected words", rm_corrected, 48);
  expect_equal("flits into a full VC", overflow_count, 0);
  send_flits(0, 5000);
  drain();
  end_test();
endtask

// Double errors on a quiet link end their waits on the next idle word
task automatic idle_double_error();
  fwd_fault fault;
  start_test("idle_double_error", 25);
  for (int i = 0; i < 12; i++) begin
    fault = new();
    fault.label = "idle word";
    fault.pattern = bits2(10 + i, 250 - i);
    fault.want_valid = 0;
    fault.want_cycle = cycle + 10 + 9 * i;
    fwd_faults.push_back(fault);
  end
  step(140);
  drain();
  expect_applied("idle word", 12);
  expect_equal("waits ended by an idle word", rm_waits_ended_idle, 12);
  expect_equal("replay requests", dut_requests, 12);
  expect_equal("link failures", dut_fail_events, 0);
  end_test();
endtask

// A three-bit error turns the last flit before idle into a good idle word with its SEQ
task automatic last_flit_valid_cleared();
  fwd_fault fault;
  flit_t head;
  flit_t tail;
  fwd_fields_t fields;
  bit [FWD_W-1:0] pattern = bits2(`MAR_FWD_VALID, `MAR_FWD_TAIL) | bits1(303);
  start_test("last_flit_valid_cleared", 26);

  // Build the tail so that the flips land at distance one from the idle codeword
  head = directed_flit(0, 1, 0);
  tail = directed_flit(0, 0, 1);
  tail.payload = '0;
  tail.payload[263] = 1'b1;
  for (int s = 0; s < 16; s++) begin
    fields = fwd_decode(fwd_encode_flit(tail, 4'(s)) ^ pattern);
    if (!fields.good || fields.valid || fields.seq != 4'(s) || fields.payload != 0)
      error($sformatf("three flips on the tail with SEQ %0d do not decode as a good idle word", s));
  end
  send_flits(30, 2000);
  step(10);
  fault = new();
  fault.label = "last flit";
  fault.pattern = pattern;
  fault.want_valid = 1;
  fault.want_tail = 1;
  fault.want_vc = 0;
  fault.want_replay = 0;
  fwd_faults.push_back(fault);
  src_directed.push_back(head);
  src_directed.push_back(tail);
  step(40);
  expect_applied("last flit", 1);
  expect_equal("replay requests", rm_requests, 1);
  drain();
  end_test();
endtask

// An error on the first of four unacknowledged flits while a new flit is granted during the replay
task automatic replay_with_new_grant();
  fwd_fault fault;
  start_test("replay_with_new_grant", 27);
  for (int offset = 0; offset < 8; offset++) begin
    fault = new();
    fault.label = "first of four";
    fault.pattern = bits2(20, 30);
    fault.want_valid = 1;
    fault.want_replay = 0;
    fault.want_seq = tm_new % 16;
    fwd_faults.push_back(fault);
    for (int v = 0; v < 4; v++) src_directed.push_back(directed_flit(v, 1, 1));
    step(4 + offset);
    src_directed.push_back(directed_flit(offset % 4, 1, 1));
    step(40);
    if (!link_quiet()) error($sformatf("link not quiet after offset %0d", offset));
  end
  drain();
  expect_applied("first of four", 8);
  expect_at_least("new flits presented during a replay", new_during_replay, 1);
  expect_at_least("flits sent from the buffer the cycle after their write", sent_after_write, 1);
  expect_equal("flits accepted", accepted_total, 40);
  end_test();
endtask

// A stuck data wire the code corrects, plus one transient error
task automatic stuck_bit_with_transient();
  start_test("stuck_bit_with_transient", 28);
  src_set_mask[50] = 1'b1;
  fwd_stuck_mask[50] = 1'b1;
  src_grant_percent = 60;
  add_fwd("transient", bits1(120), 1, -1, -1, 40);
  src_budget = 400;
  src_enable = 1;
  while (!source_idle()) step();
  step(100);
  progress("stuck");
  expect_applied("transient", 1);
  expect_equal("replay requests", rm_requests, 1);
  expect_at_least("corrected copies accepted in a wait", rm_corrected_accepts_waiting, 1);
  expect_equal("link failures", dut_fail_events, 0);
  drain();
  end_test();
endtask

// Flips requested through the injection ports
task automatic injection_ports();
  int cases[5][3] = '{'{10, 511, 0}, '{5, 6, 1}, '{3, 300, 1}, '{7, 7, 1}, '{314, 2, 0}};
  start_test("injection_ports", 29);
  src_grant_percent = 50;
  src_budget = 300;
  src_enable = 1;
  for (int i = 0; i < 5; i++) begin
    step(20);
    inject_a_request = 9'(cases[i][0]);
    inject_b_request = 9'(cases[i][1]);
    inject_two_request = cases[i][2][0];
    inject_request = 1;
    step(10);
  end
  send_flits(0, 5000);
  drain();
  expect_equal("inject_done pulses", inject_done_count, 5);
  expect_equal("corrected words", rm_corrected, 2);
  expect_equal("uncorrectable words", rm_uncorrectable, 1);
  end_test();
endtask

task automatic run_all(string only);
  if (only == "" || only == "code_model") code_model();
  if (only == "" || only == "random_clean_saturated") random_traffic("random_clean_saturated", 101, 4000, 0, 0, 0);
  if (only == "" || only == "random_clean_backpressure")
    random_traffic("random_clean_backpressure", 102, 3000, 0, 0, 40);
  if (only == "" || only == "random_forward_1_in_1000")
    random_traffic("random_forward_1_in_1000", 103, 20000, 100, 0, 20);
  if (only == "" || only == "random_forward_1_in_100")
    random_traffic("random_forward_1_in_100", 104, 5000, 1000, 0, 20);
  if (only == "" || only == "random_reverse_1_in_1000")
    random_traffic("random_reverse_1_in_1000", 105, 20000, 0, 100, 20);
  if (only == "" || only == "random_reverse_1_in_100")
    random_traffic("random_reverse_1_in_100", 106, 5000, 0, 1000, 20);
  if (only == "" || only == "random_both_1_in_100") random_traffic("random_both_1_in_100", 107, 5000, 1000, 1000, 30);
  if (only == "" || only == "single_errors") single_errors();
  if (only == "" || only == "double_errors") double_errors();
  if (only == "" || only == "errors_during_replay") errors_during_replay();
  if (only == "" || only == "back_to_back_errors") back_to_back_errors();
  if (only == "" || only == "replay_restart") replay_restart();
  if (only == "" || only == "random_with_resets") random_with_resets();
  if (only == "" || only == "random_threshold_1") random_threshold_1();
  if (only == "" || only == "lost_acknowledgement") lost_acknowledgement();
  if (only == "" || only == "lost_credit_word") lost_credit_word();
  if (only == "" || only == "replay_request_timeout") replay_request_timeout();
  if (only == "" || only == "full_replay_buffer") full_replay_buffer();
  if (only == "" || only == "sequence_wrap") sequence_wrap();
  if (only == "" || only == "stuck_bits_failure") stuck_bits_failure("stuck_bits_failure", 8);
  if (only == "" || only == "stuck_bits_failure_threshold_3") stuck_bits_failure("stuck_bits_failure_threshold_3", 3);
  if (only == "" || only == "stuck_bits_failure_threshold_15")
    stuck_bits_failure("stuck_bits_failure_threshold_15", 15);
  if (only == "" || only == "mesh_reset_during_replay") mesh_reset_during_replay();
  if (only == "" || only == "first_cycle_after_reset") first_cycle_after_reset();
  if (only == "" || only == "control_bit_errors_full_vcs") control_bit_errors_full_vcs();
  if (only == "" || only == "idle_double_error") idle_double_error();
  if (only == "" || only == "last_flit_valid_cleared") last_flit_valid_cleared();
  if (only == "" || only == "replay_with_new_grant") replay_with_new_grant();
  if (only == "" || only == "stuck_bit_with_transient") stuck_bit_with_transient();
  if (only == "" || only == "injection_ports") injection_ports();
endtask

// Link pair source, sink, channel and reference model

localparam int FWD_W = `MAR_FWD_W;
localparam int REV_W = `MAR_REV_W;
localparam int DEPTH = `MAR_VC_DEPTH;
localparam int REPLAY = `MAR_LINK_REPLAY;
localparam int TIMEOUT = `MAR_LINK_TIMEOUT;

// Directed faults on the forward word
class fwd_fault;
  string label;
  int want_valid = -1;
  int want_head = -1;
  int want_tail = -1;
  int want_replay = -1;
  int want_vc = -1;
  int want_seq = -1;
  longint want_cycle = -1;
  bit want_quiet = 0;
  int skip = 0;
  int count = 1;
  bit [FWD_W-1:0] pattern;
endclass

// Directed faults on the reverse word
localparam int REV_ANY = 0;
localparam int REV_NEW_RQ = 1;
localparam int REV_NEW_CREDIT = 2;
localparam int REV_NEW_ACK = 3;

class rev_fault;
  string label;
  int kind = REV_ANY;
  longint want_cycle = -1;
  int skip = 0;
  int count = 1;
  bit [REV_W-1:0] pattern;
endclass

// Test status
bit trace = $test$plusargs("trace");
int seed_offset = 0;
int test_errors;
int passed;
int failed;
string test_name;
longint cycle;
longint test_start_cycle;
longint reset_release_cycle;
event cycle_done;

// Random numbers on a fixed seed per test
bit [63:0] rng_state = 64'h1;

function automatic int unsigned rnd();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state[47:16];
endfunction

function automatic int rnd_below(int limit);
  return int'(rnd() % limit);
endfunction

function automatic void error(string message);
  test_errors++;
  if (test_errors <= 25) $display("  ERROR cycle %0d: %s", cycle - test_start_cycle, message);
endfunction

// Test controls
int reset_cycles_left;
bit src_enable;
int src_budget;
int src_vc_mask;
int src_grant_percent;
int src_max_len;
bit [`MAR_FLIT_W-1:0] src_clear_mask;
bit [`MAR_FLIT_W-1:0] src_set_mask;
flit_t src_directed[$];
int sink_bp_percent;
int sink_block_mask;
bit sink_in_order;
int fwd_rate;
int rev_rate;
bit [FWD_W-1:0] fwd_stuck_mask;
bit [FWD_W-1:0] fwd_stuck_value;
bit rev_hold_bad;
fwd_fault fwd_faults[$];
rev_fault rev_faults[$];
int applied[string];
int applied_others_full[string];
int inject_request;
bit [8:0] inject_a_request;
bit [8:0] inject_b_request;
bit inject_two_request;

// Source state
int src_remaining[4];
int src_credit[4];
int src_serial;
flit_t pipe_a;
flit_t pipe_b;
bit pipe_a_valid;
bit pipe_b_valid;
flit_t expected_flits[4][$];
int granted[4];
int granted_total;
longint first_grant_cycle;
longint last_grant_cycle;
int grant_cycles;
int ready_low_cycles;
int stall_cycles;

// Sink state
int occupancy[4];
int sink_order[$];
int freed[4];
int accepted[4];
int accepted_total;
int freed_vc_this_cycle;
int overflow_count;

// Sender model
int tm_presented_count;
flit_t tm_presented[int];
int tm_new;
int tm_cursor;
bit tm_pending;
bit tm_pending_optional;
int tm_pending_from;
longint tm_pending_deadline;
bit [1:0] tm_last_rq;
int tm_ack;
int tm_ack_before;
bit [3:0] tm_last_credit[4];
int credit_expected[4];
int credit_expected_before[4];
int credit_added[4];
bit [4:0] tm_cong;
bit [4:0] tm_cong_before;
int tm_cong_known;
int replays_started;
int replays_with_wrap;
int replay_restarts;
int new_during_replay;
int sent_after_write;
longint presented_cycle[int];
longint tm_pending_cycle;

// Receiver model
int rm_e;
bit rm_wait;
bit [1:0] rm_rq;
longint rm_last_request;
int rm_requests_for_e;
bit rm_failed;
bit rm_failed_before;
int rm_requests;
int rm_requests_before;
int rm_fail_events;
int rm_fail_events_before;
int rm_corrected;
int rm_uncorrectable;
int rm_waits_ended_idle;
int rm_waits_ended_flit;
int rm_corrected_accepts_waiting;
longint rm_first_request_cycle;
longint rm_fail_cycle;

// Counts seen at the ports
int dut_requests;
int dut_fail_events;
int dut_corrected;
int dut_uncorrectable;
int dut_reverse_uncorrectable;
bit reverse_bad_before;
int model_reverse_uncorrectable;
longint dut_request_cycles[$];
longint link_failed_fall_cycle;
int inject_done_count;
int max_unacknowledged;
int random_fwd_errors;
int random_rev_errors;
longint apply_cycles[string][$];
longint dut_fail_cycle;
bit dut_failed_before;
int inject_arm_cycles;
bit inject_clear;
bit [FWD_W-1:0] inject_flips;
bit [4:0] congestion_before;
bit rm_corrected_event;
bit rm_uncorrectable_event;

// Set every control and model to its reset value
function automatic void clear_state();
  src_remaining = '{default: 0};
  src_credit = '{default: DEPTH};
  pipe_a_valid = 0;
  pipe_b_valid = 0;
  reverse_bad_before = 0;
  for (int v = 0; v < 4; v++) expected_flits[v].delete();
  src_directed.delete();
  granted = '{default: 0};
  granted_total = 0;
  first_grant_cycle = -1;
  occupancy = '{default: 0};
  sink_order.delete();
  freed = '{default: 0};
  accepted = '{default: 0};
  tm_presented_count = 0;
  tm_presented.delete();
  presented_cycle.delete();
  tm_new = 0;
  tm_cursor = 0;
  tm_pending = 0;
  tm_last_rq = 0;
  tm_ack = 0;
  tm_ack_before = 0;
  tm_last_credit = '{default: 0};
  credit_expected = '{default: 0};
  credit_expected_before = '{default: 0};
  credit_added = '{default: 0};
  tm_cong_known = 0;
  rm_e = 0;
  rm_wait = 0;
  rm_rq = 0;
  rm_requests_for_e = 0;
  rm_failed = 0;
  rm_failed_before = 0;
  rm_last_request = -100;
  rm_requests_before = rm_requests;
  rm_fail_events_before = rm_fail_events;
  rm_corrected_event = 0;
  rm_uncorrectable_event = 0;
  inject_request = 0;
  inject_arm_cycles = 0;
  inject_clear = 0;
endfunction

// Set the controls of a new test
function automatic void default_controls();
  src_enable = 0;
  src_budget = 0;
  src_vc_mask = 4'hf;
  src_grant_percent = 100;
  src_max_len = 9;
  src_clear_mask = '0;
  src_set_mask = '0;
  sink_bp_percent = 0;
  sink_block_mask = 0;
  sink_in_order = 1;
  fwd_rate = 0;
  rev_rate = 0;
  fwd_stuck_mask = '0;
  fwd_stuck_value = '0;
  rev_hold_bad = 0;
  fwd_faults.delete();
  rev_faults.delete();
  applied.delete();
  applied_others_full.delete();
  fail_threshold = `MAR_LINK_FAIL_RESET;
  rm_requests = 0;
  rm_fail_events = 0;
  rm_corrected = 0;
  rm_uncorrectable = 0;
  rm_waits_ended_idle = 0;
  rm_waits_ended_flit = 0;
  rm_corrected_accepts_waiting = 0;
  rm_first_request_cycle = -1;
  rm_fail_cycle = -1;
  dut_requests = 0;
  dut_fail_events = 0;
  dut_corrected = 0;
  dut_uncorrectable = 0;
  dut_reverse_uncorrectable = 0;
  model_reverse_uncorrectable = 0;
  dut_request_cycles.delete();
  link_failed_fall_cycle = -1;
  accepted_total = 0;
  ready_low_cycles = 0;
  stall_cycles = 0;
  grant_cycles = 0;
  replays_started = 0;
  replays_with_wrap = 0;
  replay_restarts = 0;
  new_during_replay = 0;
  sent_after_write = 0;
  overflow_count = 0;
  inject_done_count = 0;
  max_unacknowledged = 0;
  random_fwd_errors = 0;
  random_rev_errors = 0;
  apply_cycles.delete();
  dut_fail_cycle = -1;
  dut_failed_before = 0;
endfunction

function automatic int label_count(string label);
  return applied.exists(label) ? applied[label] : 0;
endfunction

function automatic void note_applied(string label, int vc);
  bit others_full = 1;
  for (int v = 0; v < 4; v++) if (v != vc && occupancy[v] != DEPTH) others_full = 0;
  applied[label] = label_count(label) + 1;
  apply_cycles[label].push_back(cycle);
  if (others_full)
    applied_others_full[label] = (applied_others_full.exists(label) ? applied_others_full[label] : 0) + 1;
endfunction

// Make a random flit of the packet open on a VC
function automatic flit_t make_flit(int vc);
  flit_t flit;
  for (int i = 0; i < 9; i++) flit.payload[i*32+:32] = rnd();
  flit.payload[31:0] = src_serial;
  flit.payload = (flit.payload & ~src_clear_mask) | src_set_mask;
  src_serial++;
  flit.vc = 2'(vc);
  if (src_remaining[vc] == 0) begin
    int length = 1 + rnd_below(src_max_len);
    if (length > src_budget) length = src_budget;
    src_budget -= length;
    src_remaining[vc] = length;
    flit.head = 1;
  end else flit.head = 0;
  src_remaining[vc]--;
  flit.tail = src_remaining[vc] == 0;
  return flit;
endfunction

function automatic int unacknowledged();
  return granted_total - tm_ack;
endfunction

// Switch allocation for this output, two cycles ahead of the output register
function automatic void source_grant();
  bit can_send = 0;
  int choices[$];
  flit_t flit;
  bit have = 0;

  flit_granted = 0;
  for (int v = 0; v < 4; v++)
    if ((src_remaining[v] > 0 || (src_enable && src_budget > 0 && src_vc_mask[v])) && src_directed.size() == 0)
      can_send = 1;
  if (src_directed.size() > 0) can_send = 1;
  if (!can_send) return;
  if (!ready) begin
    stall_cycles++;
    return;
  end

  // Pick a directed flit first, then a VC with a credit
  if (src_directed.size() > 0) begin
    if (src_credit[src_directed[0].vc] > 0) begin
      flit = src_directed.pop_front();
      have = 1;
    end
  end else if (rnd_below(100) < src_grant_percent) begin
    for (int v = 0; v < 4; v++)
      if (src_credit[v] > 0 && (src_remaining[v] > 0 || (src_enable && src_budget > 0 && src_vc_mask[v])))
        choices.push_back(v);
    if (choices.size() > 0) begin
      flit = make_flit(choices[rnd_below(choices.size())]);
      have = 1;
    end
  end else return;
  if (!have) begin
    stall_cycles++;
    return;
  end

  src_credit[flit.vc]--;
  granted[flit.vc]++;
  granted_total++;
  expected_flits[flit.vc].push_back(flit);
  pipe_a = flit;
  pipe_a_valid = 1;
  flit_granted = 1;
  grant_cycles++;
  if (first_grant_cycle < 0) first_grant_cycle = cycle;
  last_grant_cycle = cycle;
  if (unacknowledged() > REPLAY)
    error($sformatf("grant with ready high gives %0d flits granted and not acknowledged", unacknowledged()));
endfunction

// Free one sink slot, oldest first or at random
function automatic void sink_free();
  int choices[$];
  slot_freed = 0;
  slot_freed_vc = 0;
  freed_vc_this_cycle = -1;
  if (rnd_below(100) < sink_bp_percent) return;
  if (sink_in_order) begin
    foreach (sink_order[i])
      if (!sink_block_mask[sink_order[i]]) begin
        freed_vc_this_cycle = sink_order[i];
        sink_order.delete(i);
        break;
      end
  end else begin
    for (int v = 0; v < 4; v++) if (occupancy[v] > 0 && !sink_block_mask[v]) choices.push_back(v);
    if (choices.size() > 0) begin
      freed_vc_this_cycle = choices[rnd_below(choices.size())];
      foreach (sink_order[i])
        if (sink_order[i] == freed_vc_this_cycle) begin
          sink_order.delete(i);
          break;
        end
    end
  end
  if (freed_vc_this_cycle >= 0) begin
    slot_freed = 1;
    slot_freed_vc = 2'(freed_vc_this_cycle);
  end
endfunction

// Random error pattern of one to three bits, three only where the code reports it
function automatic bit [FWD_W-1:0] random_fwd_pattern(bit [FWD_W-1:0] word);
  bit [FWD_W-1:0] pattern;
  int bits = rnd_below(100) < 50 ? 1 : (rnd_below(100) < 70 ? 2 : 3);
  for (int attempt = 0; attempt < 50; attempt++) begin
    pattern = '0;
    while ($countones(pattern) < bits) pattern[rnd_below(FWD_W)] = 1'b1;
    if (bits < 3 || !fwd_decode(word ^ pattern).good) return pattern;
  end
  pattern = '0;
  pattern[rnd_below(FWD_W)] = 1'b1;
  return pattern;
endfunction

function automatic bit [REV_W-1:0] random_rev_pattern(bit [REV_W-1:0] word);
  bit [REV_W-1:0] pattern;
  int bits = rnd_below(100) < 50 ? 1 : (rnd_below(100) < 70 ? 2 : 3);
  for (int attempt = 0; attempt < 50; attempt++) begin
    pattern = '0;
    while ($countones(pattern) < bits) pattern[rnd_below(REV_W)] = 1'b1;
    if (bits < 3 || !rev_decode(word ^ pattern).good) return pattern;
  end
  pattern = '0;
  pattern[rnd_below(REV_W)] = 1'b1;
  return pattern;
endfunction

// Choose the reverse channel flips of this cycle
function automatic void reverse_channel();
  rev_fields_t fields = rev_decode(s_link_reverse);
  rev_pattern = '0;
  if (rev_hold_bad) rev_pattern = 34'b11;
  else if (rev_rate > 0 && rnd_below(100000) < rev_rate) begin
    rev_pattern = random_rev_pattern(s_link_reverse);
    random_rev_errors++;
  end
  foreach (rev_faults[i]) begin
    rev_fault fault = rev_faults[i];
    bit match = fault.want_cycle < 0 || fault.want_cycle == cycle;
    case (fault.kind)
      REV_NEW_RQ: match &= fields.rq != tm_last_rq;
      REV_NEW_CREDIT: match &= fields.credit != {tm_last_credit[3], tm_last_credit[2], tm_last_credit[1], tm_last_credit[0]};
      REV_NEW_ACK: match &= fields.ack != 4'(tm_ack);
      default: ;
    endcase
    if (!match) continue;
    if (fault.skip > 0) begin
      fault.skip--;
      break;
    end
    rev_pattern ^= fault.pattern;
    note_applied(fault.label, -1);
    fault.count--;
    if (fault.count == 0) rev_faults.delete(i);
    break;
  end
endfunction

// Choose the forward channel flips of this cycle
function automatic void forward_channel();
  bit [FWD_W-1:0] word = m_link_word;
  fwd_fields_t fields = fwd_decode(word);
  bit replay = fields.valid && fields.seq != 4'(tm_new);
  fwd_pattern = '0;
  if (fwd_rate > 0 && rnd_below(100000) < fwd_rate) begin
    fwd_pattern = random_fwd_pattern(word);
    random_fwd_errors++;
  end
  fwd_pattern |= (word ^ fwd_stuck_value) & fwd_stuck_mask;
  foreach (fwd_faults[i]) begin
    fwd_fault fault = fwd_faults[i];
    bit match = fault.want_cycle < 0 || fault.want_cycle == cycle;
    if (fault.want_valid >= 0) match &= fields.valid == fault.want_valid[0];
    if (fault.want_head >= 0) match &= fields.valid && fields.head == fault.want_head[0];
    if (fault.want_tail >= 0) match &= fields.valid && fields.tail == fault.want_tail[0];
    if (fault.want_replay >= 0) match &= fields.valid && replay == fault.want_replay[0];
    if (fault.want_vc >= 0) match &= fields.valid && fields.vc == 2'(fault.want_vc);
    if (fault.want_seq >= 0) match &= fields.seq == 4'(fault.want_seq);
    if (fault.want_quiet) match &= !rm_wait && !tm_pending && tm_cursor == tm_new;
    if (!match) continue;
    if (fault.skip > 0) begin
      fault.skip--;
      break;
    end
    fwd_pattern ^= fault.pattern;
    note_applied(fault.label, fields.valid ? int'(fields.vc) : -1);
    fault.count--;
    if (fault.count == 0) fwd_faults.delete(i);
    break;
  end
endfunction

// Receiver model on the word the channel delivered
function automatic void receiver_model(fwd_fields_t word, output bit accept);
  bit request = 0;
  int distance = int'(4'(word.seq - 4'(rm_e)));
  accept = 0;
  rm_requests_before = rm_requests;
  rm_fail_events_before = rm_fail_events;
  rm_failed_before = rm_failed;

  if (!word.good) begin
    rm_uncorrectable++;
    if (!rm_wait) request = 1;
  end else begin
    if (word.corrected) rm_corrected++;
    if (word.valid) begin
      if (distance == 0) begin
        accept = 1;
        if (rm_wait && word.corrected) rm_corrected_accepts_waiting++;
        if (rm_wait) begin
          rm_waits_ended_flit++;
          end_wait();
        end
      end else if (distance <= 7 && !rm_wait) request = 1;
    end else begin
      if (distance == 0 && rm_wait) begin
        rm_waits_ended_idle++;
        end_wait();
      end else if (distance >= 1 && distance <= 8 && !rm_wait) request = 1;
    end
  end

  if (request) rm_wait = 1;
  else if (rm_wait && cycle == rm_last_request + TIMEOUT) request = 1;
  if (request) begin
    rm_rq++;
    rm_requests++;
    if (rm_requests_for_e < 15) rm_requests_for_e++;
    rm_last_request = cycle;
    if (rm_first_request_cycle < 0) rm_first_request_cycle = cycle;
    if (rm_requests_for_e >= int'(fail_threshold) && !rm_failed) begin
      rm_failed = 1;
      rm_fail_events++;
      rm_fail_cycle = cycle;
    end
  end
endfunction

function automatic void end_wait();
  rm_wait = 0;
  rm_requests_for_e = 0;
  rm_failed = 0;
endfunction

// Check a count that the unit may report in the cycle of its cause or one cycle later
function automatic void lag_check(string what, int seen, int low, int high);
  if (seen < low || seen > high) error($sformatf("%s count %0d, expected %0d to %0d", what, seen, low, high));
endfunction

// Sender model: take a good reverse word that the channel delivered
function automatic void sender_reverse(rev_fields_t word);
  int ack;
  for (int v = 0; v < 4; v++) credit_expected_before[v] = credit_expected[v];
  tm_cong_before = tm_cong;
  tm_ack_before = tm_ack;
  if (!word.good) begin
    model_reverse_uncorrectable++;
    return;
  end
  for (int v = 0; v < 4; v++) begin
    credit_expected[v] += int'(4'(word.credit[4*v+:4] - tm_last_credit[v]));
    tm_last_credit[v] = word.credit[4*v+:4];
  end
  tm_cong = word.cong;
  tm_cong_known++;

  ack = tm_new - int'(4'(4'(tm_new) - word.ack));
  if (tm_new - ack > REPLAY) error($sformatf("ACK %0d is more than %0d flits behind flit %0d", word.ack, REPLAY, tm_new));
  else if (ack < tm_ack) error($sformatf("ACK went back from %0d to %0d", tm_ack, ack));
  else tm_ack = ack;

  if (word.rq != tm_last_rq) begin
    if (tm_cursor < tm_new) replay_restarts++;
    tm_last_rq = word.rq;
    tm_pending = 1;
    tm_pending_from = tm_ack;
    tm_pending_optional = tm_ack >= tm_cursor;
    tm_pending_deadline = cycle + 3;
    tm_pending_cycle = cycle;
  end
endfunction

function automatic bit same_flit(fwd_fields_t word, flit_t flit);
  return word.valid && word.vc == flit.vc && word.head == flit.head && word.tail == flit.tail &&
      word.payload == flit.payload;
endfunction

// Sender model: check the word the unit drives
function automatic void sender_forward();
  bit [FWD_W-1:0] word = m_link_word ^ (inject_done ? inject_flips : '0);
  fwd_fields_t fields = fwd_decode(word);
  bit [FWD_W-1:0] clean = fwd_encode(fields.valid, fields.vc, fields.head, fields.tail, fields.seq, fields.payload);

  if (word != clean) begin
    error($sformatf("forward word is not the encoding of its fields, %0d bits differ", $countones(word ^ clean)));
    return;
  end
  if (!fields.valid && (fields.vc != 0 || fields.head || fields.tail || fields.payload != 0))
    error("idle word with a field set");

  // Start a replay where the request points. A request that finds nothing older than the stream position may
  // still resend flits sent after it, because the buffer is read when the replay starts.
  if (tm_pending) begin
    if (fields.valid && tm_pending_from < tm_new && fields.seq == 4'(tm_pending_from)) begin
      tm_cursor = tm_pending_from;
      tm_pending = 0;
      replays_started++;
      if (tm_pending_from % 16 > (tm_new - 1) % 16) replays_with_wrap++;
    end else if (cycle > tm_pending_deadline) begin
      if (!tm_pending_optional)
        error($sformatf("replay from flit %0d requested at cycle %0d has not started", tm_pending_from,
                        tm_pending_cycle - test_start_cycle));
      tm_pending = 0;
    end
  end

  // Replayed flit, new flit or idle word
  if (tm_pending && !fields.valid && fields.seq == 4'(tm_new)) return;
  if (tm_cursor < tm_new) begin
    if (!fields.valid || fields.seq != 4'(tm_cursor) || !same_flit(fields, tm_presented[tm_cursor]))
      error($sformatf("replay of flit %0d expected, word has valid %0d SEQ %0d", tm_cursor, fields.valid, fields.seq));
    else if (presented_cycle[tm_cursor] == cycle - 1) sent_after_write++;
    tm_cursor++;
  end else if (fields.valid) begin
    if (fields.seq != 4'(tm_new)) error($sformatf("new flit with SEQ %0d, expected %0d", fields.seq, tm_new % 16));
    else if (tm_new >= tm_presented_count) error("flit sent that was never presented");
    else if (!same_flit(fields, tm_presented[tm_new])) error($sformatf("flit %0d sent with other contents", tm_new));
    else if (presented_cycle[tm_new] == cycle - 1) sent_after_write++;
    tm_new++;
    tm_cursor++;
    if (tm_presented.exists(tm_new - 40)) begin
      tm_presented.delete(tm_new - 40);
      presented_cycle.delete(tm_new - 40);
    end
  end else begin
    if (fields.seq != 4'(tm_new)) error($sformatf("idle word with SEQ %0d, expected %0d", fields.seq, tm_new % 16));
    if (tm_new < tm_presented_count && !tm_pending) error($sformatf("idle word while flit %0d waits", tm_new));
  end
endfunction

// Check the reverse word that the receiver drives
function automatic void receiver_reverse_check(int e_before, bit [1:0] rq_before);
  rev_fields_t fields = rev_decode(s_link_reverse);
  if (s_link_reverse != rev_encode(fields.credit, fields.ack, fields.rq, fields.cong))
    error("reverse word is not the encoding of its fields");
  if (fields.ack != 4'(e_before)) error($sformatf("reverse ACK %0d, expected E %0d", fields.ack, e_before % 16));
  if (fields.rq != rq_before) error($sformatf("reverse RQ %0d, expected %0d", fields.rq, rq_before));
  for (int v = 0; v < 4; v++)
    if (fields.credit[4*v+:4] != 4'(freed[v]))
      error($sformatf("reverse CREDIT of VC %0d is %0d, expected %0d", v, fields.credit[4*v+:4], 4'(freed[v])));
  if (cycle == reset_release_cycle ? fields.cong != `MAR_MEASURE_FULL : fields.cong != congestion_before)
    error($sformatf("reverse CONG %0d, congestion input of the cycle before %0d", fields.cong, congestion_before));
endfunction

// Model and check the end of one cycle
function automatic void end_of_cycle();
  fwd_fields_t delivered = fwd_decode(s_link_word);
  rev_fields_t reverse = rev_decode(m_link_reverse);
  int e_before = rm_e;
  bit [1:0] rq_before = rm_rq;
  bit accept;

  if (trace)
    $display("  trace %0d: tx valid %0d SEQ %0d vc %0d | flips %0d | rx good %0d valid %0d SEQ %0d accept %0d E %0d wait %0d | rev ACK %0d RQ %0d good %0d | new %0d cursor %0d pending %0d ready %0d",
             cycle - test_start_cycle, m_link_word[`MAR_FWD_VALID], m_link_word[`MAR_FWD_SEQ], m_link_word[`MAR_FWD_VC],
             $countones(fwd_pattern), delivered.good, delivered.valid, delivered.seq, m_flit_valid, rm_e % 16, rm_wait,
             reverse.ack, reverse.rq, reverse.good, tm_new, tm_cursor, tm_pending, ready);

  // Receiver: reverse word from its registers, then the delivered word
  receiver_reverse_check(e_before, rq_before);
  if (expected_seq != 4'(rm_e)) error($sformatf("expected_seq %0d, model E %0d", expected_seq, rm_e % 16));
  receiver_model(delivered, accept);
  if (m_flit_valid != accept) error($sformatf("m_flit_valid %0d, model accepts %0d (SEQ %0d, E %0d, good %0d)",
                                              m_flit_valid, accept, delivered.seq, e_before % 16, delivered.good));
  else if (accept && (m_flit_vc != delivered.vc || m_flit_head != delivered.head || m_flit_tail != delivered.tail ||
                      m_flit_data != delivered.payload))
    error("accepted flit differs from the corrected word");
  if (accept) rm_e++;

  // Receiver events come from flops, all of them for the word of the cycle before
  if (word_corrected != rm_corrected_event) error("word_corrected differs from the model");
  if (word_uncorrectable != rm_uncorrectable_event) error("word_uncorrectable differs from the model");
  rm_corrected_event = delivered.good && delivered.corrected;
  rm_uncorrectable_event = !delivered.good;
  dut_corrected += word_corrected;
  dut_uncorrectable += word_uncorrectable;
  if (replay_requested) dut_request_cycles.push_back(cycle);
  dut_requests += replay_requested;
  dut_fail_events += link_fail_event;
  if (link_fail_event && dut_fail_cycle < 0) dut_fail_cycle = cycle;
  if (dut_requests != rm_requests_before)
    error($sformatf("replay_requested count %0d, expected %0d", dut_requests, rm_requests_before));
  if (dut_fail_events != rm_fail_events_before)
    error($sformatf("link_fail_event count %0d, expected %0d", dut_fail_events, rm_fail_events_before));
  if (link_failed != rm_failed && link_failed != rm_failed_before)
    error($sformatf("link_failed %0d, model %0d", link_failed, rm_failed));
  if (!link_failed && dut_failed_before && link_failed_fall_cycle < 0) link_failed_fall_cycle = cycle;
  dut_failed_before = link_failed;

  // Sender: delivered reverse word, then the word it drives
  sender_reverse(reverse);
  if (reverse_uncorrectable != reverse_bad_before) error("reverse_uncorrectable differs from the model");
  reverse_bad_before = !reverse.good;
  dut_reverse_uncorrectable += reverse_uncorrectable;
  sender_forward();
  for (int v = 0; v < 4; v++) begin
    credit_added[v] += int'(credit_return[4*v+:4]);
    src_credit[v] += int'(credit_return[4*v+:4]);
    lag_check($sformatf("credit_return of VC %0d", v), credit_added[v], credit_expected_before[v], credit_expected[v]);
  end
  if (tm_cong_known > 1 && tx_congestion != tm_cong && tx_congestion != tm_cong_before)
    error($sformatf("congestion %0d, last good report %0d", tx_congestion, tm_cong));

  // Sink: buffer the accepted flit and free the chosen slot
  if (m_flit_valid) begin
    int v = m_flit_vc;
    if (expected_flits[v].size() == 0) error($sformatf("flit accepted on VC %0d that was never sent", v));
    else begin
      flit_t flit = expected_flits[v].pop_front();
      if (flit.head != m_flit_head || flit.tail != m_flit_tail || flit.payload != m_flit_data)
        error($sformatf("VC %0d flit %0d accepted out of order or corrupted (got %0d)", v, flit.payload[31:0],
                        m_flit_data[31:0]));
    end
    accepted[v]++;
    accepted_total++;
    if (occupancy[v] == DEPTH) begin
      error($sformatf("flit accepted into full VC %0d", v));
      overflow_count++;
    end else begin
      occupancy[v]++;
      sink_order.push_back(v);
    end
  end
  if (freed_vc_this_cycle >= 0) begin
    occupancy[freed_vc_this_cycle]--;
    freed[freed_vc_this_cycle]++;
  end

  // Credit invariant per VC
  for (int v = 0; v < 4; v++) begin
    int returned = freed[v] - credit_added[v];
    int in_flight = granted[v] - accepted[v];
    if (src_credit[v] + returned + in_flight + occupancy[v] != DEPTH || returned < 0 || in_flight < 0 ||
        src_credit[v] > DEPTH || src_credit[v] < 0)
      error($sformatf("VC %0d credits %0d + returned %0d + in flight %0d + buffered %0d is not %0d", v, src_credit[v],
                      returned, in_flight, occupancy[v], DEPTH));
  end
endfunction

// Drive one cycle in four steps after the clock edge
task automatic cycle_loop();
  forever begin
    @(posedge clk);
    cycle++;
    #0.1;

    // Reset both units together
    if (reset_cycles_left > 0) begin
      reset_cycles_left--;

      // Count a pulse still owed from the cycle before the reset
      if (rst_n) begin
        if (replay_requested && dut_requests < rm_requests) dut_requests++;
        if (link_fail_event && dut_fail_events < rm_fail_events) dut_fail_events++;
        if (word_corrected != rm_corrected_event || word_uncorrectable != rm_uncorrectable_event)
          error("word event differs from the model at the reset");
        dut_corrected += word_corrected;
        dut_uncorrectable += word_uncorrectable;
        if (dut_requests != rm_requests || dut_fail_events != rm_fail_events)
          error("replay or failure count differs from the model at the reset");
      end
      rst_n = 0;
      clear_state();
      {s_flit_valid, s_flit_vc, s_flit_head, s_flit_tail, s_flit_data} = '0;
      {next_flit_valid, next_flit_vc, next_flit_head, next_flit_tail, next_flit_data} = '0;
      flit_granted = 0;
      slot_freed = 0;
      freed_vc_this_cycle = -1;
      fwd_pattern = '0;
      rev_pattern = '0;
      inject_arm = 0;
      ->cycle_done;
      continue;
    end
    if (!rst_n) reset_release_cycle = cycle;
    rst_n = 1;

    // Output register, grants, sink and congestion report
    s_flit_valid = pipe_b_valid;
    {s_flit_vc, s_flit_head, s_flit_tail, s_flit_data} = {pipe_b.vc, pipe_b.head, pipe_b.tail, pipe_b.payload};
    if (pipe_b_valid) begin
      if (tm_cursor < tm_new || tm_pending) new_during_replay++;
      tm_presented[tm_presented_count] = pipe_b;
      presented_cycle[tm_presented_count] = cycle;
      tm_presented_count++;
    end
    pipe_b = pipe_a;
    pipe_b_valid = pipe_a_valid;
    next_flit_valid = pipe_a_valid;
    {next_flit_vc, next_flit_head, next_flit_tail, next_flit_data} = {pipe_a.vc, pipe_a.head, pipe_a.tail, pipe_a.payload};
    pipe_a_valid = 0;
    source_grant();
    if (!ready) ready_low_cycles++;
    sink_free();
    congestion_before = rx_congestion;
    if (rnd_below(64) == 0) rx_congestion = 5'(rnd_below(17));

    // Error injection port, cleared at the end of the cycle of inject_done
    if (inject_clear) begin
      inject_arm = 0;
      inject_request = 0;
      inject_arm_cycles = 0;
      inject_clear = 0;
    end
    if (inject_request > 0) begin
      inject_arm = 1;
      inject_bit_a = inject_a_request;
      inject_bit_b = inject_b_request;
      inject_two = inject_two_request;
      inject_arm_cycles++;
    end
    inject_flips = '0;
    if (inject_bit_a < FWD_W) inject_flips[inject_bit_a] ^= 1'b1;
    if (inject_two && inject_bit_b < FWD_W) inject_flips[inject_bit_b] ^= 1'b1;
    #0.1;

    // Channel flips, reverse first because the sender may read it at once
    reverse_channel();
    #0.1;
    forward_channel();
    #0.1;

    // Check and update the model
    if (trace && (inject_arm || inject_done))
      $display("  trace %0d: inject_arm %0d cycle %0d inject_done %0d", cycle - test_start_cycle, inject_arm,
               inject_arm_cycles, inject_done);
    if (inject_done) begin
      inject_done_count++;
      if (inject_arm_cycles != 2) error($sformatf("inject_done in armed cycle %0d, expected 2", inject_arm_cycles));
    end
    end_of_cycle();
    if (inject_arm && inject_arm_cycles > 3) error("no inject_done for an armed injection");
    inject_clear = inject_arm && (inject_done || inject_arm_cycles > 3);
    if (granted_total - tm_ack > max_unacknowledged) max_unacknowledged = granted_total - tm_ack;
    ->cycle_done;
  end
endtask

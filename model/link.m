-- Link retry protocol

const
  NUM_VCS: 2;
  SEQ_RANGE: 8;
  REPLAY_DEPTH: 3;
  VC_DEPTH: 2;
  CREDIT_RANGE: 4;
  RQ_RANGE: 4;
  VALUE_RANGE: 8;
  ERROR_BUDGET: 3;
  FORWARD_DELAY: 2;
  GRANT_DELAY: 2;
  REVERSE_DELAY: 2;
  TIMEOUT: 7;
  STALL_LIMIT: 8;

type
  VcT: 0 .. NUM_VCS - 1;
  SeqT: 0 .. SEQ_RANGE - 1;
  SeqCountT: 0 .. SEQ_RANGE;
  CreditT: 0 .. VC_DEPTH;
  CumT: 0 .. CREDIT_RANGE - 1;
  RqT: 0 .. RQ_RANGE - 1;
  ValueT: 0 .. VALUE_RANGE - 1;
  BudgetT: 0 .. ERROR_BUDGET;
  AgeT: 0 .. TIMEOUT - 1;
  StallT: 0 .. STALL_LIMIT;
  ForwardFateT: enum { INTACT, UNCORRECTABLE, VALID_CLEARED };

  FlitRec: record
    vc: VcT;
    value: ValueT;
  end;

  ForwardRec: record
    valid: boolean;
    seq: SeqT;
    flit: FlitRec;
  end;

  GrantRec: record
    valid: boolean;
    vc: VcT;
  end;

  ReverseRec: record
    credit: array [VcT] of CumT;
    ack: SeqT;
    rq: RqT;
  end;

var
  -- Sender
  send_next: SeqT;
  send_ack: SeqT;
  send_buffer: array [SeqT] of FlitRec;
  send_credit: array [VcT] of CreditT;
  send_seen: array [VcT] of CumT;
  send_rq: RqT;
  send_rewind: boolean;
  send_value: array [VcT] of ValueT;
  send_ready: boolean;
  granted: array [1 .. GRANT_DELAY] of GrantRec;
  replay: ForwardRec;

  -- Channels, oldest word first
  forward: array [1 .. FORWARD_DELAY] of ForwardRec;
  reverse: array [1 .. REVERSE_DELAY] of ReverseRec;
  errors_left: BudgetT;

  -- Receiver
  receive_expect: SeqT;
  receive_wait: boolean;
  receive_rq: RqT;
  receive_age: AgeT;
  receive_count: array [VcT] of CreditT;
  receive_value: array [VcT] of ValueT;
  receive_credit: array [VcT] of CumT;

  -- Progress
  accepted: boolean;
  stall: StallT;

-- Sequence arithmetic

function distance(first: SeqT; last: SeqT): SeqCountT;
begin
  return (last + SEQ_RANGE - first) % SEQ_RANGE;
end;

function seq_plus(seq: SeqT; n: SeqCountT): SeqT;
begin
  return (seq + n) % SEQ_RANGE;
end;

function held(seq: SeqT): boolean;
begin
  return distance(send_ack, seq) < distance(send_ack, send_next);
end;

-- Count the flits of one VC that were sent and not yet accepted
function unaccepted(vc: VcT): SeqCountT;
var
  n: SeqCountT;
begin
  n := 0;
  for seq: SeqT do
    if held(seq) & distance(send_ack, seq) >= distance(send_ack, receive_expect) then
      if send_buffer[seq].vc = vc then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Count the flits of one VC that took a credit and wait in the grant pipeline
function in_grant(vc: VcT): SeqCountT;
var
  n: SeqCountT;
begin
  n := 0;
  for i: 1 .. GRANT_DELAY do
    if granted[i].valid then
      if granted[i].vc = vc then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function grants_in_flight(): SeqCountT;
var
  n: SeqCountT;
begin
  n := 0;
  for i: 1 .. GRANT_DELAY do
    if granted[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Sender side of one cycle

-- Give the SEQ of the word that the sender drives in this cycle
function link_seq(): SeqT;
begin
  if replay.valid then
    return replay.seq;
  end;
  return send_next;
end;

-- Build the forward word from the registers. A replayed flit goes ahead of
-- a new flit, which is still written into the replay buffer and goes out
-- when the replay reaches it.
function link_word(): ForwardRec;
var
  word: ForwardRec;
  vc: VcT;
begin
  undefine word;
  if replay.valid then
    word := replay;
  elsif granted[1].valid then
    vc := granted[1].vc;
    word.valid := true;
    word.seq := send_next;
    word.flit.vc := vc;
    word.flit.value := send_value[vc];
  else
    word.valid := false;
    word.seq := send_next;
  end;
  return word;
end;

procedure write_flit();
var
  vc: VcT;
begin
  if granted[1].valid then
    assert distance(send_ack, send_next) < REPLAY_DEPTH "flit written into a full replay buffer";
    vc := granted[1].vc;
    send_buffer[send_next].vc := vc;
    send_buffer[send_next].value := send_value[vc];
    send_value[vc] := (send_value[vc] + 1) % VALUE_RANGE;
    send_next := seq_plus(send_next, 1);
  end;
end;

-- Read the replay buffer for the word of the next cycle. A rewind reads at
-- the acknowledgement held now, which the word that carried the request
-- wrote. A replay that an acknowledgement has overtaken resumes at that
-- acknowledgement instead of reading a freed entry.
function fetch_replay(): ForwardRec;
var
  next_word: ForwardRec;
  fetch_seq: SeqT;
begin
  undefine next_word;
  next_word.valid := false;
  if send_rewind | replay.valid then
    if send_rewind then
      fetch_seq := send_ack;
    else
      fetch_seq := seq_plus(replay.seq, 1);
      if distance(send_ack, fetch_seq) > distance(send_ack, send_next) then
        fetch_seq := send_ack;
      end;
    end;
    if fetch_seq != send_next then
      assert held(fetch_seq) "replay read outside the replay buffer";
      next_word.valid := true;
      next_word.seq := fetch_seq;
      next_word.flit := send_buffer[fetch_seq];
    end;
  end;
  return next_word;
end;

-- Take a good reverse word and tell whether it asks for a rewind
function take_reverse(word: ReverseRec; on_link: SeqT): boolean;
var
  returned: CumT;
  freed: SeqCountT;
  rewind: boolean;
begin
  -- Add the credits returned since the last good word
  for vc: VcT do
    returned := (word.credit[vc] + CREDIT_RANGE - send_seen[vc]) % CREDIT_RANGE;
    assert send_credit[vc] + returned <= VC_DEPTH "credit count above the VC depth";
    send_credit[vc] := send_credit[vc] + returned;
    send_seen[vc] := word.credit[vc];
  end;

  -- Free every entry before the acknowledgement
  freed := distance(send_ack, word.ack);
  assert freed <= distance(send_ack, send_next) "acknowledgement beyond the last flit sent";
  for seq: SeqT do
    if distance(send_ack, seq) < freed then
      undefine send_buffer[seq];
    end;
  end;
  send_ack := word.ack;

  -- Skip a rewind to the number already on the link, where the link resumes
  rewind := word.rq != send_rq & word.ack != on_link;
  send_rq := word.rq;
  return rewind;
end;

-- Receiver side of one cycle

procedure request_replay();
begin
  receive_rq := (receive_rq + 1) % RQ_RANGE;
  receive_age := 0;
end;

procedure enter_wait();
begin
  if !receive_wait then
    receive_wait := true;
    request_replay();
  end;
end;

procedure end_wait();
begin
  receive_wait := false;
  undefine receive_age;
end;

-- Tell from the payload whether a word is new to the receiver. The payload is
-- a count per VC, and at most VC_DEPTH flits of a VC are sent and not yet
-- accepted, so a count that far ahead of the receiver's is new and one behind
-- it is a duplicate.
function is_new(word: ForwardRec): boolean;
begin
  return (word.flit.value + VALUE_RANGE - receive_value[word.flit.vc]) % VALUE_RANGE
         < VC_DEPTH;
end;

procedure take_forward(word: ForwardRec; fate: ForwardFateT);
var
  ahead: SeqCountT;
  vc: VcT;
begin
  -- Drop an uncorrectable word
  if fate = UNCORRECTABLE then
    enter_wait();
    return;
  end;

  -- Check that the sequence number tells a gap from a duplicate. A flit whose
  -- valid bit was cleared is beyond the code, and the receiver may misjudge it.
  ahead := distance(receive_expect, word.seq);
  if ahead != 0 & fate = INTACT then
    if word.valid then
      assert ahead < SEQ_RANGE / 2 | !is_new(word) "new flit taken for a duplicate";
      assert ahead >= SEQ_RANGE / 2 | is_new(word) "duplicate taken for a new flit";
    else
      assert ahead <= SEQ_RANGE / 2 "idle word taken for a duplicate";
    end;
  end;

  -- Check an idle word, or a flit whose valid bit was cleared. An idle word
  -- is never replayed, so it counts as ahead up to half the sequence range.
  if !word.valid | fate = VALID_CLEARED then
    if ahead = 0 then
      if receive_wait then
        end_wait();
      end;
    elsif ahead <= SEQ_RANGE / 2 then
      enter_wait();
    end;
    return;
  end;

  -- Accept the expected flit
  if ahead = 0 then
    vc := word.flit.vc;
    assert receive_count[vc] < VC_DEPTH "flit into a full VC buffer";
    assert word.flit.value = receive_value[vc] "flit out of order, lost or duplicated";
    receive_count[vc] := receive_count[vc] + 1;
    receive_value[vc] := (receive_value[vc] + 1) % VALUE_RANGE;
    receive_expect := seq_plus(receive_expect, 1);
    accepted := true;
    if receive_wait then
      end_wait();
    end;
    return;
  end;

  -- Drop a flit from ahead of the expected number
  if ahead < SEQ_RANGE / 2 then
    enter_wait();
  end;
end;

-- Shifted states

-- Store every number relative to the receiver's own counter of that kind, so
-- that states that differ only by an offset merge. Every rule compares these
-- numbers only by equality or by distance, so the shift changes no outcome.
procedure shift_numbers();
var
  offset: SeqT;
  old_buffer: array [SeqT] of FlitRec;
begin
  offset := receive_expect;
  old_buffer := send_buffer;
  for seq: SeqT do
    send_buffer[seq] := old_buffer[seq_plus(seq, offset)];
  end;
  send_next := distance(offset, send_next);
  send_ack := distance(offset, send_ack);
  if replay.valid then
    replay.seq := distance(offset, replay.seq);
  end;
  for i: 1 .. FORWARD_DELAY do
    forward[i].seq := distance(offset, forward[i].seq);
  end;
  for i: 1 .. REVERSE_DELAY do
    reverse[i].ack := distance(offset, reverse[i].ack);
    reverse[i].rq := (reverse[i].rq + RQ_RANGE - receive_rq) % RQ_RANGE;
  end;
  receive_expect := 0;
  send_rq := (send_rq + RQ_RANGE - receive_rq) % RQ_RANGE;
  receive_rq := 0;

  for vc: VcT do
    for seq: SeqT do
      if held(seq) then
        if send_buffer[seq].vc = vc then
          send_buffer[seq].value :=
            (send_buffer[seq].value + VALUE_RANGE - receive_value[vc]) % VALUE_RANGE;
        end;
      end;
    end;
    for i: 1 .. FORWARD_DELAY do
      if forward[i].valid then
        if forward[i].flit.vc = vc then
          forward[i].flit.value :=
            (forward[i].flit.value + VALUE_RANGE - receive_value[vc]) % VALUE_RANGE;
        end;
      end;
    end;
    if replay.valid then
      if replay.flit.vc = vc then
        replay.flit.value := (replay.flit.value + VALUE_RANGE - receive_value[vc]) % VALUE_RANGE;
      end;
    end;
    send_value[vc] := (send_value[vc] + VALUE_RANGE - receive_value[vc]) % VALUE_RANGE;
    receive_value[vc] := 0;

    for i: 1 .. REVERSE_DELAY do
      reverse[i].credit[vc] :=
        (reverse[i].credit[vc] + CREDIT_RANGE - receive_credit[vc]) % CREDIT_RANGE;
    end;
    send_seen[vc] := (send_seen[vc] + CREDIT_RANGE - receive_credit[vc]) % CREDIT_RANGE;
    receive_credit[vc] := 0;
  end;
end;

-- One link cycle

procedure clear_state();
begin
  send_next := 0;
  send_ack := 0;
  undefine send_buffer;
  send_rq := 0;
  send_rewind := false;
  send_ready := true;
  for i: 1 .. GRANT_DELAY do
    granted[i].valid := false;
    undefine granted[i].vc;
  end;
  undefine replay;
  replay.valid := false;
  for vc: VcT do
    send_credit[vc] := VC_DEPTH;
    send_seen[vc] := 0;
    send_value[vc] := 0;
    receive_count[vc] := 0;
    receive_value[vc] := 0;
    receive_credit[vc] := 0;
  end;

  -- Fill the wires with the all-zero words that reset leaves on them
  for i: 1 .. FORWARD_DELAY do
    forward[i].valid := false;
    forward[i].seq := 0;
    undefine forward[i].flit;
  end;
  for i: 1 .. REVERSE_DELAY do
    for vc: VcT do
      reverse[i].credit[vc] := 0;
    end;
    reverse[i].ack := 0;
    reverse[i].rq := 0;
  end;
  errors_left := ERROR_BUDGET;

  receive_expect := 0;
  receive_wait := false;
  receive_rq := 0;
  undefine receive_age;
  accepted := false;
  stall := 0;
end;

startstate
begin
  clear_state();
end;

-- Each choice of this ruleset is one cycle: the flit granted to the output
-- (on VC new_vc, when offer is set), the fate of the forward and reverse
-- words that arrive, the flits read out of the receiver's VC buffers, and
-- an early timeout.
ruleset offer: boolean; new_vc: VcT; fate: ForwardFateT; reverse_lost: boolean;
        read_0: boolean; read_1: boolean; early_timeout: boolean do
  rule "cycle"
    (offer | new_vc = 0)
    & (!offer | send_ready & send_credit[new_vc] > 0)
    & (fate = INTACT | errors_left > 0)
    & (fate != VALID_CLEARED | forward[1].valid)
    & (!reverse_lost | errors_left > (fate = INTACT ? 0 : 1))
    & (!read_0 | receive_count[0] > 0)
    & (!read_1 | receive_count[1] > 0)
    & (!early_timeout | receive_wait)
  ==>
  var
    arriving: ForwardRec;
    word: ForwardRec;
    back: ReverseRec;
    pending: SeqCountT;
    rewind: boolean;
    was_waiting: boolean;
    quiet: boolean;
  begin
    -- Spend the error budget
    quiet := errors_left = 0;
    if fate != INTACT then
      errors_left := errors_left - 1;
    end;
    if reverse_lost then
      errors_left := errors_left - 1;
    end;

    -- Count the room for the next grant with the acknowledgement held now
    pending := distance(send_ack, send_next) + grants_in_flight() + (offer ? 1 : 0);

    -- Drive the word of this cycle and store the flit that arrives
    word := link_word();
    write_flit();

    -- Read the replay buffer for the next cycle
    replay := fetch_replay();

    -- Take the reverse word
    rewind := false;
    if !reverse_lost then
      rewind := take_reverse(reverse[1], word.seq);
    end;
    send_rewind := rewind;
    for i: 1 .. REVERSE_DELAY do
      if i < REVERSE_DELAY then
        reverse[i] := reverse[i + 1];
      end;
    end;

    -- Take the credit of a grant and register the room for the next one
    for i: 1 .. GRANT_DELAY do
      if i < GRANT_DELAY then
        granted[i] := granted[i + 1];
      end;
    end;
    undefine granted[GRANT_DELAY];
    granted[GRANT_DELAY].valid := offer;
    if offer then
      send_credit[new_vc] := send_credit[new_vc] - 1;
      granted[GRANT_DELAY].vc := new_vc;
    end;
    send_ready := pending < REPLAY_DEPTH;

    -- Put the word on the link
    arriving := forward[1];
    for i: 1 .. FORWARD_DELAY do
      if i < FORWARD_DELAY then
        forward[i] := forward[i + 1];
      end;
    end;
    forward[FORWARD_DELAY] := word;

    -- Take the forward word
    was_waiting := receive_wait;
    accepted := false;
    take_forward(arriving, fate);

    -- Read the VC buffers and return their credits
    if read_0 then
      receive_count[0] := receive_count[0] - 1;
      receive_credit[0] := (receive_credit[0] + 1) % CREDIT_RANGE;
    end;
    if read_1 then
      receive_count[1] := receive_count[1] - 1;
      receive_credit[1] := (receive_credit[1] + 1) % CREDIT_RANGE;
    end;

    -- Raise the request again on a timeout
    if was_waiting & receive_wait then
      if early_timeout | receive_age + 1 = TIMEOUT then
        request_replay();
      else
        receive_age := receive_age + 1;
      end;
    end;

    -- Send the reverse word
    back.credit := receive_credit;
    back.ack := receive_expect;
    back.rq := receive_rq;
    reverse[REVERSE_DELAY] := back;

    -- Count cycles without progress once errors have stopped
    if quiet & receive_expect != send_next & !accepted then
      assert stall < STALL_LIMIT "no progress after errors stopped";
      stall := stall + 1;
    else
      stall := 0;
    end;

    -- Shift the numbers
    shift_numbers();
  end;
end;

-- Invariants

invariant "sequence space holds twice the replay buffer"
  SEQ_RANGE >= 2 * REPLAY_DEPTH;

invariant "replay buffer within its depth"
  distance(send_ack, send_next) <= REPLAY_DEPTH;

invariant "receiver between the acknowledgement and the next flit"
  distance(send_ack, receive_expect) <= distance(send_ack, send_next);

invariant "replayed flit among the last flits numbered"
  replay.valid
  -> distance(replay.seq, send_next) >= 1
     & distance(replay.seq, send_next) <= REPLAY_DEPTH;

invariant "acknowledgement never passes the replay"
  replay.valid
  -> distance(send_ack, seq_plus(replay.seq, 1)) <= distance(send_ack, send_next);

invariant "ready only with room for one more grant"
  send_ready -> distance(send_ack, send_next) + grants_in_flight() < REPLAY_DEPTH;

invariant "credits conserved per VC"
  forall vc: VcT do
    send_credit[vc]
    + (receive_credit[vc] + CREDIT_RANGE - send_seen[vc]) % CREDIT_RANGE
    + in_grant(vc) + unaccepted(vc) + receive_count[vc] = VC_DEPTH
  end;

cover "replay with a full replay buffer"
  replay.valid & distance(send_ack, send_next) = REPLAY_DEPTH;

cover "rewind to the number on the link"
  reverse[1].rq != send_rq & reverse[1].ack = link_seq();


cover "replay wait with a full VC buffer"
  receive_wait & receive_count[0] = VC_DEPTH;

cover "two requests not yet served"
  send_rq = RQ_RANGE - 2;

liveness "next flit accepted or every flit accepted"
  accepted | receive_expect = send_next;

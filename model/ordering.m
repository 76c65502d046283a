-- Ordering protocol messages

const
  NUM_IDS: 2;
  NUM_TXNS: 3;
  NUM_SLOTS: 2;
  FIFO_DEPTH: 1;
  MAX_PKTS: 2;
  DEC: 2;

type
  DirT: enum { RD, WR };
  IdT: scalarset(NUM_IDS);
  DestT: 0 .. 2;
  MemT: 0 .. 1;
  RouteT: scalarset(2);
  TxnT: 1 .. NUM_TXNS;
  TxnCountT: 0 .. NUM_TXNS;
  PktT: 0 .. MAX_PKTS - 1;
  PktCountT: 0 .. MAX_PKTS;
  LenT: 1 .. MAX_PKTS;
  ValueT: 0 .. NUM_TXNS;
  SeqT: 0 .. NUM_TXNS * MAX_PKTS;
  SlotT: 0 .. NUM_SLOTS - 1;
  FifoIndexT: 0 .. FIFO_DEPTH - 1;
  FifoCountT: 0 .. FIFO_DEPTH;
  BagIndexT: 0 .. NUM_SLOTS - 1;
  BagCountT: 0 .. NUM_SLOTS;
  InflightT: 0 .. NUM_TXNS * MAX_PKTS;

  TxnRec: record
    used: boolean;
    done: boolean;
    dir: DirT;
    id: IdT;
    dest: DestT;
    len: LenT;
    issued: PktCountT;
    released: PktCountT;
    answered: array [PktT] of boolean;
    executed: array [PktT] of boolean;
    failed: array [PktT] of boolean;
    failed_any: boolean;
    seq: array [PktT] of SeqT;
    value: array [PktT] of ValueT;
    floor: array [PktT] of SeqT;
  end;

  GroupRec: record
    inflight: InflightT;
    dest: DestT;
    route: RouteT;
  end;

  PacketRec: record
    txn: TxnT;
    pkt: PktT;
    failed: boolean;
    value: ValueT;
  end;

  FifoRec: record
    count: FifoCountT;
    entry: array [FifoIndexT] of PacketRec;
  end;

  SlotRec: record
    reserved: boolean;
    filled: boolean;
    txn: TxnT;
    pkt: PktT;
    failed: boolean;
    value: ValueT;
  end;

  OrderRec: record
    count: TxnCountT;
    entry: array [0 .. NUM_TXNS - 1] of TxnT;
  end;

var
  txn: array [TxnT] of TxnRec;
  accepted: TxnCountT;
  group: array [DirT] of array [IdT] of GroupRec;
  request: array [DestT] of array [RouteT] of FifoRec;
  write_response: array [DestT] of array [RouteT] of FifoRec;
  read_response: array [BagIndexT] of PacketRec;
  read_response_count: BagCountT;
  slot: array [SlotT] of SlotRec;
  release_order: array [IdT] of OrderRec;
  write_order: OrderRec;
  memory: array [MemT] of array [PktT] of ValueT;
  exec_count: SeqT;

-- Queue helpers

procedure order_push(var order: OrderRec; t: TxnT);
begin
  order.entry[order.count] := t;
  order.count := order.count + 1;
end;

procedure order_pop(var order: OrderRec);
begin
  for j: 0 .. NUM_TXNS - 1 do
    if j < order.count - 1 then
      order.entry[j] := order.entry[j + 1];
    end;
  end;
  order.count := order.count - 1;
  undefine order.entry[order.count];
end;

procedure fifo_push(var fifo: FifoRec; packet: PacketRec);
begin
  assert fifo.count < FIFO_DEPTH "fifo overflow";
  fifo.entry[fifo.count] := packet;
  fifo.count := fifo.count + 1;
end;

procedure fifo_pop(var fifo: FifoRec);
begin
  for i: FifoIndexT do
    if i < fifo.count - 1 then
      fifo.entry[i] := fifo.entry[i + 1];
    end;
  end;
  fifo.count := fifo.count - 1;
  undefine fifo.entry[fifo.count];
end;

-- AXI side view

-- Return the oldest accepted transaction of one ID and direction that the
-- AXI port has not yet answered. AXI requires the next response to be this one.
function oldest_open(dir: DirT; id: IdT): TxnCountT;
begin
  for t: TxnT do
    if t <= accepted then
      if !txn[t].done & txn[t].dir = dir & txn[t].id = id then
        return t;
      end;
    end;
  end;
  return 0;
end;

-- Return the transaction the channel issues next, in acceptance order.
function channel_head(dir: DirT): TxnCountT;
begin
  for t: TxnT do
    if t <= accepted then
      if !txn[t].done & txn[t].dir = dir & txn[t].issued < txn[t].len then
        return t;
      end;
    end;
  end;
  return 0;
end;

function free_slot_count(): BagCountT;
var
  n: BagCountT;
begin
  n := 0;
  for s: SlotT do
    if !slot[s].reserved then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Master issues a request

ruleset dir: DirT; id: IdT; dest: DestT; len: LenT do
  rule "accept request"
    accepted < NUM_TXNS
  ==>
  var
    t: TxnT;
    floor: SeqT;
  begin
    t := accepted + 1;
    accepted := t;
    txn[t].used := true;
    txn[t].done := false;
    txn[t].dir := dir;
    txn[t].id := id;
    txn[t].dest := dest;
    txn[t].len := len;
    txn[t].issued := 0;
    txn[t].released := 0;
    if dir = WR then
      txn[t].failed_any := false;
    end;
    for k: PktT do
      if k < len then
        txn[t].answered[k] := false;
        txn[t].executed[k] := false;
      end;
    end;

    -- Record the newest completed write of each window. A read must not
    -- return anything older.
    if dir = RD & dest != DEC then
      for k: PktT do
        if k < len then
          floor := 0;
          for w: TxnT do
            if w < t then
              if txn[w].dir = WR & txn[w].done & txn[w].dest = dest
                 & k < txn[w].len then
                if !txn[w].failed[k] & txn[w].seq[k] > floor then
                  floor := txn[w].seq[k];
                end;
              end;
            end;
          end;
          txn[t].floor[k] := floor;
        end;
      end;
    end;
  end;
end;

-- Request side issue

-- A group that is idle picks any route, which covers the parity and
-- lane-alternation policies. A busy group keeps its own.
ruleset dir: DirT; route: RouteT do
  rule "issue packet"
    channel_head(dir) != 0
  ==>
  var
    t: TxnT;
    k: PktT;
    id: IdT;
    dest: DestT;
    packet: PacketRec;
    s: SlotT;
    found: boolean;
  begin
    t := channel_head(dir);
    k := txn[t].issued;
    id := txn[t].id;
    dest := txn[t].dest;

    -- Stall toward another destination
    if group[dir][id].inflight > 0 then
      if group[dir][id].dest != dest then
        return;
      end;
      if group[dir][id].route != route then
        return;
      end;
    end;

    -- Wait for network credit
    if request[dest][route].count = FIFO_DEPTH then
      return;
    end;

    -- Reserve the reorder slot
    if dir = RD then
      found := false;
      for i: SlotT do
        if !found & !slot[i].reserved then
          s := i;
          found := true;
        end;
      end;
      if !found then
        return;
      end;
      slot[s].reserved := true;
      slot[s].filled := false;
      slot[s].txn := t;
      slot[s].pkt := k;
      if k = 0 then
        order_push(release_order[id], t);
      end;
    end;

    -- Open or extend the group
    if group[dir][id].inflight = 0 then
      group[dir][id].dest := dest;
      group[dir][id].route := route;
    end;
    group[dir][id].inflight := group[dir][id].inflight + 1;

    -- Inject
    undefine packet;
    packet.txn := t;
    packet.pkt := k;
    packet.failed := false;
    fifo_push(request[dest][route], packet);
    txn[t].issued := k + 1;
  end;
end;

-- Target

ruleset dest: DestT; route: RouteT do
  rule "target executes request"
    request[dest][route].count > 0
  ==>
  var
    packet: PacketRec;
    t: TxnT;
    k: PktT;
  begin
    packet := request[dest][route].entry[0];
    t := packet.txn;
    k := packet.pkt;

    -- Hold back while the response side is full
    if txn[t].dir = WR then
      if write_response[dest][route].count = FIFO_DEPTH then
        return;
      end;
    else
      if read_response_count = NUM_SLOTS then
        return;
      end;
    end;

    fifo_pop(request[dest][route]);
    assert !txn[t].executed[k] "request executed twice";
    txn[t].executed[k] := true;
    packet.failed := dest = DEC;

    -- Same-ID writes to one address must take effect in issue order
    if txn[t].dir = WR & dest != DEC then
      for w: TxnT do
        if w < t then
          if !txn[w].done & txn[w].dir = WR & txn[w].id = txn[t].id
             & txn[w].dest = dest & k < txn[w].len then
            assert txn[w].executed[k] "same-ID write overtaken at memory";
          end;
        end;
      end;
      exec_count := exec_count + 1;
      txn[t].seq[k] := exec_count;
      memory[dest][k] := t;
    end;

    txn[t].failed[k] := packet.failed;
    if txn[t].dir = RD then
      if dest != DEC then
        packet.value := memory[dest][k];
        txn[t].value[k] := packet.value;
      end;
      read_response[read_response_count] := packet;
      read_response_count := read_response_count + 1;
    else
      fifo_push(write_response[dest][route], packet);
    end;
  end;
end;

-- Responses land at the requester

procedure land(dir: DirT; packet: PacketRec; dest: DestT);
var
  t: TxnT;
  id: IdT;
begin
  t := packet.txn;
  id := txn[t].id;
  assert txn[t].used & !txn[t].done & txn[t].dir = dir "response for no open transaction";
  assert packet.pkt < txn[t].issued & !txn[t].answered[packet.pkt] "response not expected";
  assert group[dir][id].inflight > 0 & group[dir][id].dest = dest "response outside its group";
  txn[t].answered[packet.pkt] := true;

  -- Empty the group on its last response
  group[dir][id].inflight := group[dir][id].inflight - 1;
  if group[dir][id].inflight = 0 then
    undefine group[dir][id].dest;
    undefine group[dir][id].route;
  end;
end;

ruleset dest: DestT; route: RouteT do
  rule "write response lands"
    write_response[dest][route].count > 0
  ==>
  var
    packet: PacketRec;
    t: TxnT;
  begin
    packet := write_response[dest][route].entry[0];
    fifo_pop(write_response[dest][route]);
    assert group[WR][txn[packet.txn].id].inflight > 0 "write response for idle group";
    assert group[WR][txn[packet.txn].id].route = route "write response off its path";
    land(WR, packet, dest);

    -- Merge the burst into one B
    t := packet.txn;
    txn[t].failed_any := txn[t].failed_any | packet.failed;
    if forall k: PktT do k >= txn[t].len | txn[t].answered[k] end then
      order_push(write_order, t);
    end;
  end;
end;

-- Read responses are loose and land in any order
ruleset i: BagIndexT do
  rule "read response lands"
    i < read_response_count
  ==>
  var
    packet: PacketRec;
    matches: BagCountT;
  begin
    packet := read_response[i];
    for j: BagIndexT do
      if j < read_response_count - 1 & j >= i then
        read_response[j] := read_response[j + 1];
      end;
    end;
    read_response_count := read_response_count - 1;
    undefine read_response[read_response_count];

    land(RD, packet, txn[packet.txn].dest);

    -- Write into the slot reserved at issue
    matches := 0;
    for s: SlotT do
      if slot[s].reserved then
        if slot[s].txn = packet.txn & slot[s].pkt = packet.pkt then
          assert !slot[s].filled "slot written twice";
          matches := matches + 1;
          slot[s].filled := true;
          slot[s].failed := packet.failed;
          if !packet.failed then
            slot[s].value := packet.value;
          end;
        end;
      end;
    end;
    assert matches = 1 "read response without exactly one slot";
  end;
end;

-- AXI responses

ruleset id: IdT do
  rule "release read packet"
    release_order[id].count > 0
  ==>
  var
    t: TxnT;
    k: PktT;
    s: SlotT;
    found: boolean;
  begin
    t := release_order[id].entry[0];
    k := txn[t].released;
    if k >= txn[t].issued then
      return;
    end;
    found := false;
    for i: SlotT do
      if slot[i].reserved then
        if slot[i].txn = t & slot[i].pkt = k then
          s := i;
          found := true;
        end;
      end;
    end;
    assert found "release head has no slot";
    if !slot[s].filled then
      return;
    end;

    -- Check order and data at the AXI port
    assert oldest_open(RD, id) = t "R out of order";
    assert slot[s].failed = txn[t].failed[k] "R response code";
    if !slot[s].failed then
      assert slot[s].value = txn[t].value[k] "R data from another packet";
      if slot[s].value = 0 then
        assert txn[t].floor[k] = 0 "R returned overwritten data";
      else
        assert txn[slot[s].value].seq[k] >= txn[t].floor[k] "R returned overwritten data";
      end;
    end;

    -- Free the slot
    undefine slot[s];
    slot[s].reserved := false;
    txn[t].released := k + 1;

    -- Retire on RLAST
    if k + 1 = txn[t].len then
      txn[t].done := true;
      order_pop(release_order[id]);
      undefine txn[t];
      txn[t].used := true;
      txn[t].done := true;
      txn[t].dir := RD;
    end;
  end;
end;

-- Release B in completion order
rule "release write response"
  write_order.count > 0
==>
var
  t: TxnT;
begin
  t := write_order.entry[0];
  assert oldest_open(WR, txn[t].id) = t "B out of order";
  assert txn[t].failed_any = (exists k: PktT do k < txn[t].len & txn[t].failed[k] end)
    "B response is not the most severe";
  txn[t].done := true;
  undefine txn[t].id;
  undefine txn[t].issued;
  undefine txn[t].released;
  undefine txn[t].answered;
  undefine txn[t].executed;
  undefine txn[t].failed_any;
  order_pop(write_order);
end;

procedure reset_all();
begin
  undefine txn;
  for t: TxnT do
    txn[t].used := false;
    txn[t].done := false;
  end;
  accepted := 0;

  undefine group;
  for dir: DirT do
    for id: IdT do
      group[dir][id].inflight := 0;
    end;
  end;

  undefine request;
  undefine write_response;
  for dest: DestT do
    for route: RouteT do
      request[dest][route].count := 0;
      write_response[dest][route].count := 0;
    end;
  end;

  undefine read_response;
  read_response_count := 0;

  undefine slot;
  for s: SlotT do
    slot[s].reserved := false;
  end;

  undefine release_order;
  for id: IdT do
    release_order[id].count := 0;
  end;
  undefine write_order;
  write_order.count := 0;

  for m: MemT do
    for k: PktT do
      memory[m][k] := 0;
    end;
  end;
  exec_count := 0;
end;

startstate
begin
  reset_all();
end;

-- Start over once every transaction has finished, so that a state with no
-- way forward is a real hang
rule "restart"
  accepted = NUM_TXNS & forall t: TxnT do txn[t].done end
==>
begin
  reset_all();
end;

-- Invariants

invariant "reserved slots match open read packets"
  forall s: SlotT do
    slot[s].reserved ->
      (txn[slot[s].txn].dir = RD & !txn[slot[s].txn].done
       & slot[s].pkt < txn[slot[s].txn].issued
       & slot[s].pkt >= txn[slot[s].txn].released)
  end;

invariant "every issued read packet holds exactly one slot"
  forall t: TxnT do
    forall k: PktT do
      (t <= accepted & txn[t].dir = RD & !txn[t].done
       & k < txn[t].issued & k >= txn[t].released) ->
        (exists s: SlotT do
           slot[s].reserved & slot[s].txn = t & slot[s].pkt = k
         end)
    end
  end;

liveness "every transaction completes"
  accepted = NUM_TXNS & forall t: TxnT do txn[t].done end;

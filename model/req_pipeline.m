-- Request side pipeline

const
  NUM_IDS: 2;
  NUM_GROUPS: 2;
  NUM_ENTRIES: 2;
  NUM_SLOTS: 2;
  NUM_TXNS: 3;
  MAX_PKTS: 2;

type
  IdT: scalarset(NUM_IDS);
  DestT: 0 .. 1;
  PathT: 0 .. 1;
  LaneT: 0 .. 1;
  GroupT: 0 .. NUM_GROUPS - 1;
  EntryT: 0 .. NUM_ENTRIES - 1;
  SlotT: 0 .. NUM_SLOTS - 1;
  TxnT: 1 .. NUM_TXNS;
  TxnCountT: 0 .. NUM_TXNS;
  PktT: 0 .. MAX_PKTS - 1;
  PktCountT: 0 .. MAX_PKTS;
  LenT: 1 .. MAX_PKTS;
  CountT: 0 .. NUM_ENTRIES;
  LandT: 0 .. NUM_SLOTS;
  SlotStateT: enum { FREE, RESERVED, FILLED };

  GroupRec: record
    valid: boolean;
    axi_id: IdT;
    dest: DestT;
    path: PathT;
    lane: LaneT;
    count: CountT;
  end;

  EntryRec: record
    valid: boolean;
    group: GroupT;
    len: LenT;
    txn: TxnT;
    released: PktCountT;
  end;

  SlotRec: record
    state: SlotStateT;
    entry: EntryT;
    pkt: PktT;
    txn: TxnT;
  end;

  PacketRec: record
    entry: EntryT;
    pkt: PktT;
    txn: TxnT;
  end;

  RequestRec: record
    valid: boolean;
    axi_id: IdT;
    dest: DestT;
    len: LenT;
    txn: TxnT;
    issued: PktCountT;
    entry: EntryT;
  end;

  OrderRec: record
    count: CountT;
    entry: array [0 .. NUM_ENTRIES - 1] of EntryT;
  end;

  TxnRec: record
    axi_id: IdT;
    dest: DestT;
    done: boolean;
    executed: array [PktT] of boolean;
  end;

var
  request: RequestRec;
  group: array [GroupT] of GroupRec;
  entry: array [EntryT] of EntryRec;
  slot: array [SlotT] of SlotRec;
  order: array [GroupT] of OrderRec;
  network: array [DestT] of array [PathT] of array [LaneT] of PacketRec;
  network_valid: array [DestT] of array [PathT] of array [LaneT] of boolean;
  response: array [SlotT] of PacketRec;
  response_count: LandT;
  txn: array [TxnT] of TxnRec;
  accepted: TxnCountT;
  seen_land_and_issue: boolean;
  seen_last_release_and_issue: boolean;
  seen_last_release_and_stall: boolean;

-- AXI side view

function oldest_open(id: IdT): TxnCountT;
begin
  for t: TxnT do
    if t <= accepted then
      if !txn[t].done & txn[t].axi_id = id then
        return t;
      end;
    end;
  end;
  return 0;
end;

-- Master presents AR

ruleset id: IdT; dest: DestT; len: LenT do
  rule "AR accepted"
    !request.valid & accepted < NUM_TXNS
  ==>
  var
    t: TxnT;
  begin
    t := accepted + 1;
    accepted := t;
    request.valid := true;
    request.axi_id := id;
    request.dest := dest;
    request.len := len;
    request.txn := t;
    request.issued := 0;
    txn[t].axi_id := id;
    txn[t].dest := dest;
    txn[t].done := false;
    for k: PktT do
      if k < len then
        txn[t].executed[k] := false;
      end;
    end;
  end;
end;

-- Network and target

ruleset dest: DestT; path: PathT; lane: LaneT do
  rule "target executes read"
    network_valid[dest][path][lane] & response_count < NUM_SLOTS
  ==>
  var
    packet: PacketRec;
    t: TxnT;
  begin
    packet := network[dest][path][lane];
    t := packet.txn;

    -- Requests of one ID must reach the target in issue order
    for older: TxnT do
      if older < t then
        if !txn[older].done & txn[older].axi_id = txn[t].axi_id
           & txn[older].dest = dest then
          for k: PktT do
            assert isundefined(txn[older].executed[k]) | txn[older].executed[k]
                "same-ID request overtaken";
          end;
        end;
      end;
    end;
    for k: PktT do
      if k < packet.pkt then
        assert txn[t].executed[k] "packet overtook its own burst";
      end;
    end;
    txn[t].executed[packet.pkt] := true;

    undefine network[dest][path][lane];
    network_valid[dest][path][lane] := false;
    response[response_count] := packet;
    response_count := response_count + 1;
  end;
end;

-- One clock of the interface

-- Every choice of this ruleset is one cycle: at most one read response lands
-- (land = NUM_SLOTS means none), the R channel accepts a packet of one group
-- or stalls, and an idle group takes the offered path and lane.
ruleset land: LandT; release_valid: boolean; release_group: GroupT;
        path: PathT; lane: LaneT do
  rule "cycle"
    (land = NUM_SLOTS | land < response_count)
    & (release_valid | release_group = 0)
  ==>
  var
    issue: boolean;
    hit: boolean;
    allocate_group: boolean;
    g: GroupT;
    e: EntryT;
    s: SlotT;
    found: boolean;
    k: PktT;
    issue_path: PathT;
    issue_lane: LaneT;
    release: boolean;
    release_last: boolean;
    re: EntryT;
    rs: SlotT;
    packet: PacketRec;
    increment: array [GroupT] of CountT;
    decrement: array [GroupT] of CountT;
  begin
    for i: GroupT do
      increment[i] := 0;
      decrement[i] := 0;
    end;

    -- Look up the group from registered state
    issue := request.valid;
    hit := false;
    allocate_group := false;
    if issue then
      for i: GroupT do
        if group[i].valid then
          if group[i].axi_id = request.axi_id then
            hit := true;
            g := i;
          end;
        end;
      end;
      if hit then
        if group[g].dest != request.dest then
          issue := false;
        else
          issue_path := group[g].path;
          issue_lane := group[g].lane;
        end;
      else
        found := false;
        for i: GroupT do
          if !found & !group[i].valid then
            g := i;
            found := true;
          end;
        end;
        allocate_group := found;
        issue := found;
        issue_path := path;
        issue_lane := lane;
      end;
    end;

    -- Take an outstanding entry on the first packet
    if issue then
      k := request.issued;
      if k = 0 then
        found := false;
        for i: EntryT do
          if !found & !entry[i].valid then
            e := i;
            found := true;
          end;
        end;
        issue := found;
      else
        e := request.entry;
      end;
    end;

    -- Reserve a reorder slot
    if issue then
      found := false;
      for i: SlotT do
        if !found & slot[i].state = FREE then
          s := i;
          found := true;
        end;
      end;
      issue := found & !network_valid[request.dest][issue_path][issue_lane];
    end;

    -- Release from registered slot state
    release := false;
    release_last := false;
    if release_valid & order[release_group].count > 0 then
      re := order[release_group].entry[0];
      found := false;
      for i: SlotT do
        if slot[i].state = FILLED then
          if slot[i].entry = re & slot[i].pkt = entry[re].released then
            rs := i;
            found := true;
          end;
        end;
      end;
      release := found;
    end;

    -- Land a response
    if land < NUM_SLOTS then
      packet := response[land];
      for j: SlotT do
        if j >= land & j < response_count - 1 then
          response[j] := response[j + 1];
        end;
      end;
      response_count := response_count - 1;
      undefine response[response_count];
      found := false;
      for i: SlotT do
        if slot[i].state = RESERVED then
          if slot[i].entry = packet.entry & slot[i].pkt = packet.pkt then
            assert !found "response matches two slots";
            assert slot[i].txn = packet.txn "response lands in a reused slot";
            slot[i].state := FILLED;
            found := true;
          end;
        end;
      end;
      assert found "response without a reserved slot";
    end;

    -- Release one packet to R
    if release then
      assert entry[re].valid & entry[re].group = release_group "release of a free entry";
      assert slot[rs].txn = entry[re].txn "R data from another transaction";
      assert oldest_open(group[release_group].axi_id) = entry[re].txn "R out of order";
      assert txn[entry[re].txn].axi_id = group[release_group].axi_id "R with the wrong ID";
      undefine slot[rs];
      slot[rs].state := FREE;
      entry[re].released := entry[re].released + 1;
      if entry[re].released = entry[re].len then
        release_last := true;
        txn[entry[re].txn].done := true;
        undefine txn[entry[re].txn].executed;
        undefine entry[re];
        entry[re].valid := false;
        for j: 0 .. NUM_ENTRIES - 1 do
          if j < order[release_group].count - 1 then
            order[release_group].entry[j] := order[release_group].entry[j + 1];
          end;
        end;
        order[release_group].count := order[release_group].count - 1;
        undefine order[release_group].entry[order[release_group].count];
        decrement[release_group] := 1;
      end;
    end;

    -- Issue one packet
    if issue then
      if allocate_group then
        group[g].valid := true;
        group[g].axi_id := request.axi_id;
        group[g].dest := request.dest;
        group[g].path := issue_path;
        group[g].lane := issue_lane;
        group[g].count := 0;
      end;
      if k = 0 then
        assert !entry[e].valid "outstanding entry allocated twice";
        entry[e].valid := true;
        entry[e].group := g;
        entry[e].len := request.len;
        entry[e].txn := request.txn;
        entry[e].released := 0;
        request.entry := e;
        order[g].entry[order[g].count] := e;
        order[g].count := order[g].count + 1;
        increment[g] := 1;
      end;
      assert slot[s].state = FREE "slot reserved twice";
      slot[s].state := RESERVED;
      slot[s].entry := e;
      slot[s].pkt := k;
      slot[s].txn := request.txn;
      network[request.dest][issue_path][issue_lane].entry := e;
      network[request.dest][issue_path][issue_lane].pkt := k;
      network[request.dest][issue_path][issue_lane].txn := request.txn;
      network_valid[request.dest][issue_path][issue_lane] := true;
      request.issued := k + 1;
      if k + 1 = request.len then
        undefine request;
        request.valid := false;
      end;
    end;

    -- Record the same-cycle cases for cover
    seen_land_and_issue := land < NUM_SLOTS & issue
                           & entry[packet.entry].group = g;
    seen_last_release_and_issue := release_last & issue & release_group = g;
    seen_last_release_and_stall := release_last & request.valid & !issue
                                   & group[release_group].axi_id = request.axi_id;

    -- Update group counts
    for i: GroupT do
      if increment[i] = 1 | decrement[i] = 1 then
        group[i].count := group[i].count + increment[i] - decrement[i];
        if group[i].count = 0 then
          undefine group[i];
          group[i].valid := false;
        end;
      end;
    end;
  end;
end;

procedure reset_all();
begin
  undefine request;
  request.valid := false;
  undefine group;
  for i: GroupT do
    group[i].valid := false;
  end;
  undefine entry;
  for i: EntryT do
    entry[i].valid := false;
  end;
  undefine slot;
  for i: SlotT do
    slot[i].state := FREE;
  end;
  undefine order;
  for i: GroupT do
    order[i].count := 0;
  end;
  undefine network;
  for d: DestT do
    for p: PathT do
      for l: LaneT do
        network_valid[d][p][l] := false;
      end;
    end;
  end;
  undefine response;
  response_count := 0;
  undefine txn;
  accepted := 0;
  seen_land_and_issue := false;
  seen_last_release_and_issue := false;
  seen_last_release_and_stall := false;
end;

startstate
begin
  reset_all();
end;

-- Start over once every transaction has finished, so that a state with no
-- way forward is a real hang
rule "restart"
  accepted = NUM_TXNS & !request.valid & forall t: TxnT do txn[t].done end
==>
begin
  reset_all();
end;

-- Invariants

invariant "group count equals its outstanding entries"
  forall i: GroupT do
    (group[i].valid ->
       (group[i].count > 0
        & group[i].count = order[i].count))
    & (!group[i].valid -> order[i].count = 0)
  end;

invariant "every valid entry belongs to a valid group"
  forall i: EntryT do
    entry[i].valid -> group[entry[i].group].valid
  end;

invariant "one group per AXI ID"
  forall i: GroupT do
    forall j: GroupT do
      (i != j & group[i].valid & group[j].valid) -> group[i].axi_id != group[j].axi_id
    end
  end;

invariant "every reserved slot belongs to a valid entry"
  forall i: SlotT do
    slot[i].state != FREE -> entry[slot[i].entry].valid
  end;

cover "response lands as its group issues" seen_land_and_issue;
cover "last release as its group issues" seen_last_release_and_issue;
cover "last release as its ID stalls" seen_last_release_and_stall;

liveness "every transaction completes"
  accepted = NUM_TXNS & forall t: TxnT do txn[t].done end;

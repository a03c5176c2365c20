-- Broadcast configuration write

const
  NUM_EP: 2;
  QUEUE_DEPTH: 2;
  TAG_COUNT: 2;

type
  ep_t: 0..NUM_EP-1;
  hop_pos_t: 0..NUM_EP;
  tag_t: 0..TAG_COUNT-1;
  count_t: 0..2*NUM_EP;
  fill_t: 0..QUEUE_DEPTH;
  entry_kind_t: enum { ENTRY_SHIFT, ENTRY_CFG };

  entry_t: record
    kind: entry_kind_t;
    tag: tag_t;
    stale: boolean;
  end;

  ack_t: record
    tag: tag_t;
    done: boolean;
    missed: count_t;
    first_valid: boolean;
    first_missed: ep_t;
  end;

  core_t: record
    running: boolean;
    in_reset: boolean;
    ack_toggle: boolean;
    queue: array [0..QUEUE_DEPTH-1] of entry_t;
    fill: fill_t;
    executed: boolean;
  end;

  net_t: record
    up: boolean;
    ack_sync: boolean;
    ack_ref: boolean;
    own: ack_t;
  end;

var
  core: array [ep_t] of core_t;
  net: array [ep_t] of net_t;
  chain: array [ep_t] of ack_t;
  root: ack_t;
  seq_busy: boolean;
  seq_tag: tag_t;
  seq_mask: array [ep_t] of boolean;
  message_hop: hop_pos_t;
  settled: boolean;

-- Merge as ack_merge in the package does
function ack_merge(own: ack_t; behind: ack_t): ack_t;
var merged: ack_t;
begin
  merged.tag := own.tag;
  merged.done := own.done & behind.done & own.tag = behind.tag;
  merged.missed := own.missed + behind.missed;
  merged.first_valid := own.first_valid | behind.first_valid;
  if own.first_valid then
    merged.first_missed := own.first_missed;
  elsif behind.first_valid then
    merged.first_missed := behind.first_missed;
  else
    undefine merged.first_missed;
  end;
  return merged;
end;

-- Give the last hop a neutral value behind it
function chain_end(own: ack_t): ack_t;
var behind: ack_t;
begin
  behind.tag := own.tag;
  behind.done := true;
  behind.missed := 0;
  behind.first_valid := false;
  undefine behind.first_missed;
  return behind;
end;

procedure pop_queue(e: ep_t);
begin
  for i := 0 to QUEUE_DEPTH - 2 do
    core[e].queue[i] := core[e].queue[i + 1];
  end;
  undefine core[e].queue[QUEUE_DEPTH - 1];
  core[e].fill := core[e].fill - 1;
end;

procedure push_queue(e: ep_t; kind: entry_kind_t);
var slot: fill_t;
begin
  slot := core[e].fill;
  core[e].queue[slot].kind := kind;
  if kind = ENTRY_CFG then
    core[e].queue[slot].tag := seq_tag;
    core[e].queue[slot].stale := false;
  end;
  core[e].fill := core[e].fill + 1;
end;

-- Take the domain down and complete any open write as missed
procedure domain_down(e: ep_t);
begin
  net[e].up := false;
  for i: 0..QUEUE_DEPTH-1 do
    undefine core[e].queue[i];
  end;
  core[e].fill := 0;
  if !net[e].own.done then
    net[e].own.done := true;
    net[e].own.missed := 1;
    net[e].own.first_valid := true;
    net[e].own.first_missed := e;
  end;
end;

-- Sequencer
ruleset mask0: boolean do
  ruleset mask1: boolean do
    rule "sequencer issues a write"
      !seq_busy
    ==>
    begin
      seq_busy := true;
      seq_tag := (seq_tag + 1) % TAG_COUNT;
      seq_mask[0] := mask0;
      seq_mask[1] := mask1;
      message_hop := 0;
    end;
  end;
end;

rule "sequencer closes the write"
  seq_busy & root.tag = seq_tag & root.done
==>
var
  missed_total: count_t;
  lowest_valid: boolean;
  lowest: ep_t;
begin
  assert message_hop = NUM_EP "write closes before every endpoint has seen it";

  -- Check the report against what the cores did
  missed_total := 0;
  lowest_valid := false;
  for e: ep_t do
    if seq_mask[e] & !core[e].executed then
      assert net[e].own.missed = 1 "a domain that missed the write is not reported";
    end;
    if !seq_mask[e] then
      assert !core[e].executed "a masked domain executed the write";
    end;
    if net[e].own.missed = 1 then
      missed_total := missed_total + 1;
      if !lowest_valid then
        lowest_valid := true;
        lowest := e;
      end;
    end;
  end;
  assert root.missed = missed_total "missed count differs from the domains that missed";
  assert root.first_valid = lowest_valid "first missed flag is wrong";
  if lowest_valid then
    assert root.first_missed = lowest "first missed id is not the lowest";
  end;

  -- Mark writes still queued as stale
  for e: ep_t do
    for i: 0..QUEUE_DEPTH-1 do
      if i < core[e].fill then
        if core[e].queue[i].kind = ENTRY_CFG then
          core[e].queue[i].stale := true;
        end;
      end;
    end;
    core[e].executed := false;
  end;

  seq_busy := false;
  message_hop := NUM_EP;
  undefine seq_mask;
end;

-- Forward lane and endpoint network side
ruleset e: ep_t do
  rule "endpoint takes the write message"
    seq_busy & message_hop = e &
    !(seq_mask[e] & net[e].up & core[e].fill = QUEUE_DEPTH)
  ==>
  begin
    assert net[e].own.done "write message reaches an endpoint with a write open";
    net[e].own.tag := seq_tag;
    net[e].own.missed := 0;
    net[e].own.first_valid := false;
    undefine net[e].own.first_missed;
    if !seq_mask[e] then
      net[e].own.done := true;
    elsif !net[e].up then
      net[e].own.done := true;
      net[e].own.missed := 1;
      net[e].own.first_valid := true;
      net[e].own.first_missed := e;
    else
      push_queue(e, ENTRY_CFG);
      net[e].own.done := false;
    end;
    message_hop := message_hop + 1;
  end;

  rule "endpoint takes shift data"
    (!seq_busy | message_hop < e) & net[e].up & core[e].fill < QUEUE_DEPTH
  ==>
  begin
    push_queue(e, ENTRY_SHIFT);
  end;

  rule "acknowledge crosses the synchronizer"
    net[e].ack_sync != core[e].ack_toggle
  ==>
  begin
    net[e].ack_sync := core[e].ack_toggle;
  end;

  rule "endpoint sees an acknowledge edge"
    net[e].ack_ref != net[e].ack_sync
  ==>
  begin
    net[e].ack_ref := net[e].ack_sync;
    if net[e].up then
      assert !net[e].own.done "acknowledge arrives with no write open";
      net[e].own.done := true;
    end;
  end;

  rule "heartbeat times out"
    net[e].up & !core[e].running
  ==>
  begin
    domain_down(e);
  end;

  rule "heartbeat returns"
    !net[e].up & core[e].running & !core[e].in_reset &
    net[e].ack_sync = core[e].ack_toggle & net[e].ack_ref = net[e].ack_sync
  ==>
  begin
    net[e].up := true;
  end;
end;

-- Core side
ruleset e: ep_t do
  rule "core shifts one entry"
    core[e].running & !core[e].in_reset & core[e].fill > 0 &
    core[e].queue[0].kind = ENTRY_SHIFT
  ==>
  begin
    pop_queue(e);
  end;

  rule "core writes the common register"
    core[e].running & !core[e].in_reset & core[e].fill > 0 &
    core[e].queue[0].kind = ENTRY_CFG
  ==>
  begin
    assert !core[e].queue[0].stale "a write lands after a newer write was reported";
    assert seq_busy & core[e].queue[0].tag = seq_tag "a write lands outside its own window";
    assert !core[e].executed "a write lands twice";
    core[e].executed := true;
    core[e].ack_toggle := !core[e].ack_toggle;
    pop_queue(e);
  end;

  rule "core clock stops"
    core[e].running & !settled
  ==>
  begin
    core[e].running := false;
  end;

  rule "core clock restarts"
    !core[e].running & !settled
  ==>
  begin
    core[e].running := true;
  end;

  rule "core reset asserts"
    !core[e].in_reset & !settled
  ==>
  begin
    core[e].in_reset := true;
    core[e].ack_toggle := false;
    domain_down(e);
  end;

  rule "core reset releases"
    core[e].in_reset & !settled
  ==>
  begin
    core[e].in_reset := false;
  end;
end;

-- Acknowledgment chain registers
ruleset h: ep_t do
  rule "hop registers the chain"
    true
  ==>
  var next: ack_t;
  begin
    if h = NUM_EP - 1 then
      next := ack_merge(net[h].own, chain_end(net[h].own));
    else
      next := ack_merge(net[h].own, chain[h + 1]);
    end;
    chain[h] := next;
  end;
end;

rule "root registers the branch"
  true
==>
begin
  root := chain[0];
end;

rule "domains settle"
  !settled
==>
begin
  settled := true;
end;

startstate "network and cores out of reset"
begin
  for e: ep_t do
    core[e].running := true;
    core[e].in_reset := false;
    core[e].ack_toggle := false;
    undefine core[e].queue;
    core[e].fill := 0;
    core[e].executed := false;
    net[e].up := true;
    net[e].ack_sync := false;
    net[e].ack_ref := false;
    net[e].own.tag := 0;
    net[e].own.done := true;
    net[e].own.missed := 0;
    net[e].own.first_valid := false;
    undefine net[e].own.first_missed;
    chain[e] := net[e].own;
  end;
  root := chain[0];
  seq_busy := false;
  seq_tag := 0;
  undefine seq_mask;
  message_hop := NUM_EP;
  settled := false;
end;

invariant "queue fill matches its entries"
  forall e: ep_t do
    forall i: 0..QUEUE_DEPTH-1 do
      (i < core[e].fill) = !isundefined(core[e].queue[i].kind)
    end
  end;

invariant "a down domain holds nothing queued"
  forall e: ep_t do
    net[e].up | core[e].fill = 0
  end;

invariant "an open write is queued or executed"
  forall e: ep_t do
    (net[e].own.done | !seq_busy | net[e].own.tag != seq_tag) |
    core[e].executed |
    exists i: 0..QUEUE_DEPTH-1 do
      i < core[e].fill & core[e].queue[i].kind = ENTRY_CFG
    end
  end;

liveness "the sequencer can issue again once the domains settle"
  !settled | !seq_busy;

liveness "a running domain comes back up once the domains settle"
  !settled |
  forall e: ep_t do
    net[e].up | !core[e].running | core[e].in_reset
  end;

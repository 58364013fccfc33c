const
  CQS: 2;
  TAGS: 4;
  CQ_SIZE: 3;
  FIFO_DEPTH: 2;          -- CQE-B FIFO entries

type
  Tag: scalarset(TAGS);
  Cq: 0..CQS-1;
  HostAction: 0..2 * CQS;  -- read CQ k, doorbell of CQ k - CQS, or none
  Slot: 0..CQ_SIZE-1;
  Count: 0..TAGS;
  Position: 0..TAGS-1;
  FifoCount: 0..FIFO_DEPTH;
  SlotState: enum { SLOT_FREE, SLOT_WRITTEN, SLOT_READ };

  PendingList: record
    count: Count;
    head: Tag;
    tail: Tag;
    busy: boolean;          -- head update from the link RAM outstanding
  end;

  CqPointers: record
    tail: Slot;             -- issued tail
    phase: boolean;
    head: Slot;             -- from the host doorbell
  end;

  LinkRead: record
    valid: boolean;
    cq: Cq;
    data: Tag;
  end;

  CqeStage: record
    valid: boolean;
    cq: Cq;
    slot: Slot;
    phase: boolean;
    entry: Cq;              -- entry RAM data
    tag: Tag;               -- checker only
  end;

  HostSlot: record
    phase: boolean;
    state: SlotState;
  end;

  Pipe: record
    list: array[Cq] of PendingList;
    pointers: array[Cq] of CqPointers;
    link: array[Tag] of Tag;
    entry: array[Tag] of Cq;
    proposal_valid: boolean;
    proposal: Cq;
    link_read: array[1..2] of LinkRead;
    stage: array[1..2] of CqeStage;
    fifo_count: FifoCount;  -- CQE-B FIFO occupancy
  end;

  Reference: record
    tags: array[Position] of Tag;
    count: Count;
  end;

var
  pipe: Pipe;

  -- HOST
  host_cq: array[Cq] of array[Slot] of HostSlot;
  host_head: array[Cq] of Slot;
  host_phase: array[Cq] of boolean;
  host_doorbell: array[Cq] of Slot;

  -- CHECKER STATE
  reference: array[Cq] of Reference;

-- HELPERS
function next_slot(s: Slot): Slot;
begin
  return (s + 1) % CQ_SIZE;
end;

function distance(origin: Slot; target: Slot): Slot;
begin
  return (target + CQ_SIZE - origin) % CQ_SIZE;
end;

function listed(t: Tag): boolean;
begin
  return exists c: Cq do
           exists k: Position do
             k < reference[c].count & reference[c].tags[k] = t
           end
         end;
end;

function free_slots(c: Cq): 0..CQ_SIZE;
var n: 0..CQ_SIZE;
begin
  n := 0;
  for s: Slot do
    if host_cq[c][s].state = SLOT_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function expected_phase(c: Cq; s: Slot): boolean;
begin
  if s >= host_head[c] then
    return host_phase[c];
  else
    return !host_phase[c];
  end;
end;

function ready(var p: Pipe; c: Cq): boolean;
begin
  return p.list[c].count > 0 & !p.list[c].busy
         & next_slot(p.pointers[c].tail) != p.pointers[c].head;
end;

-- CQEs in the two stages still need a FIFO entry at AW issue.
function fifo_credit(var p: Pipe): boolean;
var used: 0..FIFO_DEPTH + 2;
begin
  used := p.fifo_count;
  for k: 1..2 do
    if p.stage[k].valid then
      used := used + 1;
    end;
  end;
  return used < FIFO_DEPTH;
end;

function drained(): boolean;
begin
  return (forall c: Cq do pipe.list[c].count = 0 & !pipe.list[c].busy end)
         & !pipe.stage[1].valid & !pipe.stage[2].valid;
end;

procedure clear_stage(var s: CqeStage);
begin
  s.valid := false;
  undefine s.cq;
  undefine s.slot;
  undefine s.phase;
  undefine s.entry;
  undefine s.tag;
end;

procedure clear_link_read(var r: LinkRead);
begin
  r.valid := false;
  undefine r.cq;
  undefine r.data;
end;

-- CLOCK
-- Every stage computes its next value from now, the flops at the start of the
-- cycle. The add path runs afterwards in add_completion, because it uses the
-- count after this cycle's removal.
procedure clock(var now: Pipe; pick: Cq; host: HostAction; b_valid: boolean);
var c: Cq;
    t: Tag;
    s: Slot;
    value: Slot;
    fire: boolean;
begin
  -- CQE B, FIFO head
  if b_valid then
    pipe.fifo_count := pipe.fifo_count - 1;
  end;

  -- AW issue from stage 2
  if now.stage[2].valid then
    c := now.stage[2].cq;
    s := now.stage[2].slot;
    assert now.stage[2].entry = c "entry RAM returned another completion";
    assert host_cq[c][s].state = SLOT_FREE "CQ slot written before the host released it";
    host_cq[c][s].phase := now.stage[2].phase;
    host_cq[c][s].state := SLOT_WRITTEN;
    if pipe.fifo_count = FIFO_DEPTH then
      error "CQE-B FIFO overflow";
    end;
    pipe.fifo_count := pipe.fifo_count + 1;
  end;
  pipe.stage[2] := now.stage[1];
  clear_stage(pipe.stage[1]);

  -- R2, head from the link RAM
  if now.link_read[2].valid then
    c := now.link_read[2].cq;
    pipe.list[c].head := now.link_read[2].data;
    pipe.list[c].busy := false;
  end;
  pipe.link_read[2] := now.link_read[1];
  clear_link_read(pipe.link_read[1]);

  -- R0, proposal from last cycle checked against the current flops
  fire := now.proposal_valid;
  if fire then
    c := now.proposal;
    fire := ready(now, c) & fifo_credit(now);
  end;
  if fire then
    t := now.list[c].head;
    assert reference[c].count > 0 & reference[c].tags[0] = t "removal out of add order";
    for k: Position do
      if k < reference[c].count - 1 then
        reference[c].tags[k] := reference[c].tags[k + 1];
      end;
    end;
    reference[c].count := reference[c].count - 1;
    undefine reference[c].tags[reference[c].count];

    pipe.stage[1].valid := true;
    pipe.stage[1].cq := c;
    pipe.stage[1].slot := now.pointers[c].tail;
    pipe.stage[1].phase := now.pointers[c].phase;
    pipe.stage[1].entry := now.entry[t];
    pipe.stage[1].tag := t;
    undefine pipe.entry[t];

    if now.pointers[c].tail = CQ_SIZE - 1 then
      pipe.pointers[c].phase := !now.pointers[c].phase;
    end;
    pipe.pointers[c].tail := next_slot(now.pointers[c].tail);
    pipe.list[c].count := now.list[c].count - 1;
    if now.list[c].count >= 2 then
      pipe.list[c].busy := true;
      pipe.link_read[1].valid := true;
      pipe.link_read[1].cq := c;
      pipe.link_read[1].data := now.link[t];
    else
      undefine pipe.list[c].head;
      undefine pipe.list[c].tail;
    end;
    undefine pipe.link[t];
  end;

  -- Picker, registered, from the current flops
  pipe.proposal_valid := false;
  undefine pipe.proposal;
  for k: Cq do
    if ready(now, k) then
      if !pipe.proposal_valid | k = pick then
        pipe.proposal_valid := true;
        pipe.proposal := k;
      end;
    end;
  end;

  -- Host head doorbell, checked against the issued tail
  if host >= CQS & host < 2 * CQS then
    c := host - CQS;
    value := host_head[c];
    host_doorbell[c] := value;
    if distance(now.pointers[c].head, value)
       <= distance(now.pointers[c].head, now.pointers[c].tail) then
      s := now.pointers[c].head;
      while s != value do
        assert host_cq[c][s].state = SLOT_READ "host releases a slot it has not read";
        host_cq[c][s].state := SLOT_FREE;
        s := next_slot(s);
      end;
      pipe.pointers[c].head := value;
    else
      error "legal CQ head doorbell rejected";
    end;
  end;

  -- Host reads one CQE
  if host < CQS then
    c := host;
    s := host_head[c];
    assert host_cq[c][s].state = SLOT_WRITTEN "host takes a stale entry for a new CQE";
    host_cq[c][s].state := SLOT_READ;
    if s = CQ_SIZE - 1 then
      host_phase[c] := !host_phase[c];
    end;
    host_head[c] := next_slot(s);
  end;
end;

procedure add_completion(t: Tag; c: Cq);
begin
  assert !listed(t) "tag added while it is listed";
  if pipe.list[c].count = 0 then
    pipe.list[c].head := t;
  else
    if pipe.link_read[1].valid & pipe.stage[1].tag = pipe.list[c].tail then
      error "link RAM read and written at one address in one cycle";
    end;
    pipe.link[pipe.list[c].tail] := t;
  end;
  pipe.list[c].tail := t;
  pipe.list[c].count := pipe.list[c].count + 1;
  pipe.entry[t] := c;
  reference[c].tags[reference[c].count] := t;
  reference[c].count := reference[c].count + 1;
end;

startstate "reset"
begin
  for c: Cq do
    pipe.list[c].count := 0;
    undefine pipe.list[c].head;
    undefine pipe.list[c].tail;
    pipe.list[c].busy := false;
    pipe.pointers[c].tail := 0;
    pipe.pointers[c].phase := true;
    pipe.pointers[c].head := 0;
    for s: Slot do
      host_cq[c][s].phase := false;
      host_cq[c][s].state := SLOT_FREE;
    end;
    host_head[c] := 0;
    host_phase[c] := true;
    host_doorbell[c] := 0;
    undefine reference[c].tags;
    reference[c].count := 0;
  end;
  undefine pipe.link;
  undefine pipe.entry;
  pipe.proposal_valid := false;
  undefine pipe.proposal;
  for k: 1..2 do
    clear_link_read(pipe.link_read[k]);
    clear_stage(pipe.stage[k]);
  end;
  pipe.fifo_count := 0;
end;

-- INPUTS
-- One rule fires per clock. Its parameters are the inputs of that cycle.
function host_action_valid(host: HostAction): boolean;
var c: Cq;
begin
  if host < CQS then
    c := host;
    return host_cq[c][host_head[c]].phase = host_phase[c];
  elsif host < 2 * CQS then
    c := host - CQS;
    return host_doorbell[c] != host_head[c];
  else
    return true;
  end;
end;

function inputs_valid(pick: Cq; host: HostAction; b_valid: boolean): boolean;
begin
  return (pick = 0 | (ready(pipe, 0) & ready(pipe, 1)))
         & host_action_valid(host)
         & (!b_valid | pipe.fifo_count > 0);
end;

ruleset pick: Cq; host: HostAction; b_valid: boolean do
  rule "clock"
    inputs_valid(pick, host, b_valid)
  ==>
  var now: Pipe;
  begin
    now := pipe;
    clock(now, pick, host, b_valid);
  end;

  ruleset t: Tag; c: Cq do
    rule "clock with completion request"
      !listed(t) & inputs_valid(pick, host, b_valid)
    ==>
    var now: Pipe;
    begin
      now := pipe;
      clock(now, pick, host, b_valid);
      add_completion(t, c);
    end;
  end;
end;

-- PROPERTIES
invariant "list count matches the add order"
  forall c: Cq do pipe.list[c].count = reference[c].count end;

invariant "idle head is the oldest entry"
  forall c: Cq do
    (pipe.list[c].count > 0 & !pipe.list[c].busy) -> pipe.list[c].head = reference[c].tags[0]
  end;

invariant "one CQ slot always empty"
  forall c: Cq do free_slots(c) >= 1 end;

invariant "phase marks exactly the unread CQEs"
  forall c: Cq do
    forall s: Slot do
      (host_cq[c][s].phase = expected_phase(c, s)) = (host_cq[c][s].state = SLOT_WRITTEN)
    end
  end;

liveness "lists and pipeline drain"
  drained();

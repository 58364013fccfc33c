const
  TAGS: 2;
  TRANSFERS: 2;          -- transfers per command, at most
  WRITES: 1;             -- host data writes per transfer
  CQ_SIZE: 3;
  CQE_FIFO_DEPTH: 2;
  THRESHOLD: 2;          -- coalescing threshold, in CQEs

type
  Tag: scalarset(TAGS);
  Slot: 0..CQ_SIZE-1;
  TransferIndex: 0..TRANSFERS-1;
  TransferCount: 0..TRANSFERS;
  WriteCount: 0..WRITES;
  ListIndex: 0..TAGS-1;
  ListCount: 0..TAGS;
  FifoIndex: 0..CQE_FIFO_DEPTH-1;
  FifoCount: 0..CQE_FIFO_DEPTH;
  Credit: 0..THRESHOLD;

  Mode: enum { MODE_RUN, MODE_DRAIN };
  ContextState: enum { CONTEXT_FREE, CONTEXT_BACKEND, CONTEXT_PENDING };
  HostCommand: enum { HOST_IDLE, HOST_OUTSTANDING };
  SlotState: enum { SLOT_FREE, SLOT_ISSUED, SLOT_LANDED, SLOT_CONSUMED };

  Context: record
    state: ContextState;
    response: boolean;     -- command response received
    open: TransferCount;   -- open-transfer count
  end;

  Transfer: record
    active: boolean;
    issued: WriteCount;    -- data writes issued
    open: WriteCount;      -- data writes waiting for B
  end;

  Backend: record
    active: boolean;
    sent: TransferCount;
    answered: TransferCount;
    responded: boolean;
  end;

  CqeWrite: record
    tag: Tag;
    slot: Slot;
    phase: boolean;
  end;

  HostSlot: record
    phase: boolean;
    tag: Tag;
    state: SlotState;
  end;

var
  -- BLOCK
  mode: Mode;
  context: array[Tag] of Context;
  transfer: array[Tag] of array[TransferIndex] of Transfer;
  pending: array[ListIndex] of Tag;
  pending_count: ListCount;
  cq_tail: Slot;
  cq_phase: boolean;
  cq_head: Slot;
  fifo: array[FifoIndex] of CqeWrite;
  fifo_count: FifoCount;
  landed_count: FifoCount;
  vector_count: Credit;  -- saturates at the threshold
  timer_expired: boolean;
  msix_valid: boolean;

  -- BACK END
  backend: array[Tag] of Backend;

  -- HOST AND INTERCONNECT
  data_in_flight: array[Tag] of array[TransferIndex] of WriteCount;
  cqe_in_flight: FifoCount;
  host_command: array[Tag] of HostCommand;
  host_cq: array[Slot] of HostSlot;
  host_head: Slot;
  host_phase: boolean;
  host_doorbell: Slot;

  -- CHECKER STATE
  disable_allowed: boolean;
  cqe_written: array[Tag] of boolean;
  credited_since_msix: boolean;

-- HELPERS
function next_slot(s: Slot): Slot;
begin
  return (s + 1) % CQ_SIZE;
end;

function distance(origin: Slot; target: Slot): Slot;
begin
  return (target + CQ_SIZE - origin) % CQ_SIZE;
end;

function data_done(t: Tag): boolean;
begin
  return forall i: TransferIndex do
           !transfer[t][i].active & data_in_flight[t][i] = 0
         end;
end;

function active_transfers(t: Tag): TransferCount;
var n: TransferCount;
begin
  n := 0;
  for i: TransferIndex do
    if transfer[t][i].active then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_slots(): 0..CQ_SIZE;
var n: 0..CQ_SIZE;
begin
  n := 0;
  for s: Slot do
    if host_cq[s].state = SLOT_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function expected_phase(s: Slot): boolean;
begin
  if s >= host_head then
    return host_phase;
  else
    return !host_phase;
  end;
end;

procedure free_context(t: Tag);
begin
  context[t].state := CONTEXT_FREE;
  undefine context[t].response;
  undefine context[t].open;
end;

procedure retire_backend(t: Tag);
begin
  if backend[t].responded & backend[t].answered = backend[t].sent then
    backend[t].active := false;
    undefine backend[t].sent;
    undefine backend[t].answered;
    undefine backend[t].responded;
  end;
end;

-- The data phase ends on whichever of the two events comes last.
procedure check_data_phase(t: Tag);
begin
  if context[t].response & context[t].open = 0 then
    if mode = MODE_RUN then
      pending[pending_count] := t;
      pending_count := pending_count + 1;
      context[t].state := CONTEXT_PENDING;
      undefine context[t].response;
      undefine context[t].open;
    else
      free_context(t);
    end;
  end;
end;

-- Reinitialization after disable. The back end and the interconnect keep their
-- state, because a disable does not reset them.
procedure reinitialize_block();
begin
  mode := MODE_RUN;
  for t: Tag do
    free_context(t);
    for i: TransferIndex do
      transfer[t][i].active := false;
      undefine transfer[t][i].issued;
      undefine transfer[t][i].open;
    end;
  end;
  undefine pending;
  pending_count := 0;
  cq_tail := 0;
  cq_phase := true;
  cq_head := 0;
  undefine fifo;
  fifo_count := 0;
  landed_count := 0;
  vector_count := 0;
  timer_expired := false;
  msix_valid := false;
  credited_since_msix := false;
end;

-- The host rebuilds its queues once RDY has fallen and zeroes the CQ memory.
procedure reinitialize_host();
begin
  for t: Tag do
    host_command[t] := HOST_IDLE;
    cqe_written[t] := false;
  end;
  for s: Slot do
    host_cq[s].phase := false;
    undefine host_cq[s].tag;
    host_cq[s].state := SLOT_FREE;
  end;
  host_head := 0;
  host_phase := true;
  host_doorbell := 0;
end;

startstate "reset"
begin
  reinitialize_block();
  reinitialize_host();
  for t: Tag do
    backend[t].active := false;
    undefine backend[t].sent;
    undefine backend[t].answered;
    undefine backend[t].responded;
    for i: TransferIndex do
      data_in_flight[t][i] := 0;
    end;
  end;
  cqe_in_flight := 0;
  disable_allowed := true;
end;

-- COMMAND START
ruleset t: Tag do
  rule "host submits command"
    mode = MODE_RUN & host_command[t] = HOST_IDLE
  ==>
  begin
    assert context[t].state = CONTEXT_FREE "tag reused while its context is live";
    assert data_done(t) "tag reused with data in flight";
    if backend[t].active then
      error "back end still holds the tag";
    end;
    host_command[t] := HOST_OUTSTANDING;
    context[t].state := CONTEXT_BACKEND;
    context[t].response := false;
    context[t].open := 0;
    backend[t].active := true;
    backend[t].sent := 0;
    backend[t].answered := 0;
    backend[t].responded := false;
  end;
end;

-- BACK END
ruleset t: Tag do
  rule "back end sends transfer request"
    backend[t].active & !backend[t].responded & backend[t].sent < TRANSFERS
  ==>
  var i: TransferIndex;
  begin
    i := backend[t].sent;
    backend[t].sent := backend[t].sent + 1;
    if context[t].state != CONTEXT_BACKEND then
      error "transfer request for a tag not at the back end";
    end;
    if context[t].response then
      error "transfer request after the command response";
    end;
    if mode = MODE_RUN then
      transfer[t][i].active := true;
      transfer[t][i].issued := 0;
      transfer[t][i].open := 0;
      context[t].open := context[t].open + 1;
    else
      -- answered aborted at once, without a write
      backend[t].answered := backend[t].answered + 1;
    end;
  end;

  -- Sent after the last transfer response, or early by a back end that breaks
  -- the rule.
  rule "back end sends command response"
    backend[t].active & !backend[t].responded
  ==>
  begin
    backend[t].responded := true;
    if context[t].state != CONTEXT_BACKEND then
      error "command response for a tag not at the back end";
    end;
    if context[t].response then
      error "second command response";
    end;
    context[t].response := true;
    retire_backend(t);
    check_data_phase(t);
  end;
end;

-- HOST DMA
ruleset t: Tag; i: TransferIndex do
  rule "dma issues data write"
    mode = MODE_RUN & transfer[t][i].active & transfer[t][i].issued < WRITES
  ==>
  begin
    transfer[t][i].issued := transfer[t][i].issued + 1;
    transfer[t][i].open := transfer[t][i].open + 1;
    data_in_flight[t][i] := data_in_flight[t][i] + 1;
  end;

  rule "host acknowledges data write"
    data_in_flight[t][i] > 0
  ==>
  begin
    data_in_flight[t][i] := data_in_flight[t][i] - 1;
    if !transfer[t][i].active then
      error "data B for an idle transfer";
    end;
    if transfer[t][i].open = 0 then
      error "data B nobody waits for";
    end;
    transfer[t][i].open := transfer[t][i].open - 1;
  end;

  -- On disable a transfer stops issuing and is answered aborted once its
  -- issued writes are acknowledged.
  rule "dma sends transfer response"
    transfer[t][i].active & transfer[t][i].open = 0
    & (transfer[t][i].issued = WRITES | mode = MODE_DRAIN)
  ==>
  begin
    transfer[t][i].active := false;
    undefine transfer[t][i].issued;
    undefine transfer[t][i].open;
    if context[t].state != CONTEXT_BACKEND then
      error "transfer response for a tag not at the back end";
    end;
    context[t].open := context[t].open - 1;
    if !backend[t].active then
      error "transfer response to an idle back-end tag";
    end;
    if backend[t].answered >= backend[t].sent then
      error "transfer response the back end does not expect";
    end;
    backend[t].answered := backend[t].answered + 1;
    retire_backend(t);
    check_data_phase(t);
  end;
end;

-- COMPLETION ENGINE
rule "engine issues CQE write"
  mode = MODE_RUN & pending_count > 0 & next_slot(cq_tail) != cq_head
  & fifo_count < CQE_FIFO_DEPTH
==>
var t: Tag;
begin
  t := pending[0];
  for k: ListIndex do
    if k < pending_count - 1 then
      pending[k] := pending[k + 1];
    end;
  end;
  pending_count := pending_count - 1;
  undefine pending[pending_count];

  assert data_done(t) "CQE issued before every data write of its command is acknowledged";
  assert !cqe_written[t] "second CQE for one command";
  assert host_cq[cq_tail].state = SLOT_FREE "CQ slot written before the host released it";
  cqe_written[t] := true;
  host_cq[cq_tail].state := SLOT_ISSUED;

  fifo[fifo_count].tag := t;
  fifo[fifo_count].slot := cq_tail;
  fifo[fifo_count].phase := cq_phase;
  fifo_count := fifo_count + 1;
  cqe_in_flight := cqe_in_flight + 1;

  if cq_tail = CQ_SIZE - 1 then
    cq_phase := !cq_phase;
  end;
  cq_tail := next_slot(cq_tail);
  free_context(t);
end;

-- CQE writes share one AXI ID, so they land and are acknowledged in order.
rule "CQE write lands"
  landed_count < fifo_count
==>
var s: Slot;
begin
  s := fifo[landed_count].slot;
  host_cq[s].phase := fifo[landed_count].phase;
  host_cq[s].tag := fifo[landed_count].tag;
  host_cq[s].state := SLOT_LANDED;
  landed_count := landed_count + 1;
end;

rule "host acknowledges CQE write"
  cqe_in_flight > 0 & landed_count > 0
==>
begin
  cqe_in_flight := cqe_in_flight - 1;
  if fifo_count = 0 then
    error "CQE B with an empty CQE-B FIFO";
  end;
  for k: FifoIndex do
    if k < fifo_count - 1 then
      fifo[k] := fifo[k + 1];
    end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
  landed_count := landed_count - 1;
  if vector_count < THRESHOLD then
    vector_count := vector_count + 1;
  end;
  credited_since_msix := true;
end;

-- COALESCER
rule "coalescing timer expires"
  mode = MODE_RUN & vector_count > 0 & !timer_expired
==>
begin
  timer_expired := true;
end;

rule "coalescer requests MSI-X"
  mode = MODE_RUN & !msix_valid & (vector_count >= THRESHOLD | timer_expired)
==>
begin
  msix_valid := true;
end;

rule "MSI-X handshake"
  msix_valid
==>
begin
  assert credited_since_msix "MSI-X before the B of its CQE";
  msix_valid := false;
  vector_count := 0;
  timer_expired := false;
  credited_since_msix := false;
end;

-- HOST
rule "host consumes CQE"
  mode = MODE_RUN & host_cq[host_head].phase = host_phase
==>
var t: Tag;
begin
  assert host_cq[host_head].state = SLOT_LANDED "host takes a stale entry for a new CQE";
  t := host_cq[host_head].tag;
  assert host_command[t] = HOST_OUTSTANDING "CQE for a command that is not outstanding";
  assert data_done(t) "host sees a CQE before its data";
  host_command[t] := HOST_IDLE;
  cqe_written[t] := false;
  host_cq[host_head].state := SLOT_CONSUMED;
  undefine host_cq[host_head].tag;
  if host_head = CQ_SIZE - 1 then
    host_phase := !host_phase;
  end;
  host_head := next_slot(host_head);
end;

-- The host writes its current head whenever it likes, so doorbells may be
-- late or cover several entries.
rule "host writes CQ head doorbell"
  host_doorbell != host_head
==>
var s: Slot;
begin
  host_doorbell := host_head;
  if distance(cq_head, host_head) <= distance(cq_head, cq_tail) then
    s := cq_head;
    while s != host_head do
      assert host_cq[s].state = SLOT_CONSUMED "host releases a slot it has not read";
      host_cq[s].state := SLOT_FREE;
      s := next_slot(s);
    end;
    cq_head := host_head;
  else
    error "legal CQ head doorbell rejected";
  end;
end;

-- CONTROLLER DISABLE
rule "host disables controller"
  mode = MODE_RUN & disable_allowed
==>
begin
  mode := MODE_DRAIN;
  disable_allowed := false;
  for k: ListIndex do
    if k < pending_count then
      free_context(pending[k]);
    end;
  end;
  undefine pending;
  pending_count := 0;
end;

rule "block reinitializes"
  mode = MODE_DRAIN & fifo_count = 0 & !msix_valid
  & (forall t: Tag do context[t].state = CONTEXT_FREE end)
  & (forall t: Tag do forall i: TransferIndex do !transfer[t][i].active end end)
==>
begin
  assert cqe_in_flight = 0 "CQE write still in flight at reinitialization";
  assert forall t: Tag do !backend[t].active end "back end still owed a response at reinitialization";
  assert forall t: Tag do forall i: TransferIndex do data_in_flight[t][i] = 0 end end
    "data write still in flight at reinitialization";
  reinitialize_block();
  reinitialize_host();
end;

-- PROPERTIES
invariant "phase marks exactly the unread CQEs"
  forall s: Slot do
    (host_cq[s].phase = expected_phase(s)) = (host_cq[s].state = SLOT_LANDED)
  end;

invariant "one CQ slot always empty"
  free_slots() >= 1;

invariant "one live context or one CQE per outstanding command"
  mode = MODE_RUN ->
    forall t: Tag do
      (host_command[t] = HOST_OUTSTANDING)
        = (context[t].state != CONTEXT_FREE | cqe_written[t])
      & !(context[t].state != CONTEXT_FREE & cqe_written[t])
    end;

invariant "open-transfer count matches active transfers"
  forall t: Tag do
    context[t].state = CONTEXT_BACKEND -> context[t].open = active_transfers(t)
  end;

liveness "every command completes"
  forall t: Tag do host_command[t] = HOST_IDLE end;

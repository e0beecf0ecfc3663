-- Message model of one RFC slot. Every message is delivered by its own rule in
-- any order, and a receiver in a state that does not expect it is an error.

const
  REG_COUNT : 2;
  BANK_COUNT : 2;

  -- fix switches, all true for the protocol as specified
  FIX_CLAIM_VICTIM : true;
  FIX_LOCK_VICTIM : true;
  FIX_FLUSH_DIRTY : true;
  FIX_FLUSH_LOCK : true;
  FIX_STAGE_FLUSH : true;
  FIX_STAGE_MATCH : true;

type
  reg_t : 0..REG_COUNT-1;
  bank_t : 0..BANK_COUNT-1;
  bus_t : 0..1;

  warp_state_t : enum { WARP_ACTIVE, WARP_PENDING, WARP_TRAPPED, WARP_ENDED };
  slot_state_t : enum { SLOT_FREE, SLOT_BOUND, SLOT_FLUSHING };

  -- write-back messages to the RFC and the banks
  wb_msg_t : enum { MSG_NONE, MSG_EXEC, MSG_MATCH, MSG_WRITE_HIT, MSG_WRITE_INSTALL, MSG_WRITE_BANK };
  collector_msg_t : enum { COLLECT_NONE, COLLECT_LOOKUP, COLLECT_BANK_READ };

  -- data is true when it holds the last program-order write
  entry_rec_t : record
    valid : boolean;
    tag : reg_t;
    data : boolean;
    dirty : boolean;
    lock : boolean;
    lock_owner : bus_t;
    claim : array [bus_t] of boolean;
    copying : boolean;
    written : boolean;
  end;

  evict_rec_t : record
    valid : boolean;
    tag : reg_t;
    data : boolean;
  end;

  wb_rec_t : record
    msg : wb_msg_t;
    tag : reg_t;
    allocate : boolean;
    squashed : boolean;
    behind : boolean;
  end;

  collector_rec_t : record
    msg : collector_msg_t;
    tag : reg_t;
    data : boolean;
  end;

var
  warp : warp_state_t;
  slot : slot_state_t;
  rfc_enable : boolean;
  entry : entry_rec_t;
  evict : array [bank_t] of evict_rec_t;
  bank : array [reg_t] of boolean;
  wb : array [bus_t] of wb_rec_t;
  collector : collector_rec_t;

function bank_of(r : reg_t) : bank_t;
begin
  return r % BANK_COUNT;
end;

function writing(b : bus_t) : boolean;
begin
  return wb[b].msg = MSG_WRITE_HIT | wb[b].msg = MSG_WRITE_INSTALL | wb[b].msg = MSG_WRITE_BANK;
end;

-- stage 2 keeps the order of stage 1
function next_write(b : bus_t) : boolean;
begin
  return !wb[b].behind | !writing(1 - b);
end;

function claimed() : boolean;
begin
  return entry.valid & exists b : bus_t do entry.claim[b] end;
end;

procedure clear_entry();
begin
  undefine entry;
  entry.valid := false;
  entry.lock := false;
  entry.copying := false;
  for b : bus_t do
    entry.claim[b] := false;
  end;
end;

procedure release(b : bus_t);
begin
  undefine wb[b];
  wb[b].msg := MSG_NONE;
  if writing(1 - b) then
    wb[1 - b].behind := false;
  end;
end;

procedure deliver_evict(k : bank_t);
begin
  if evict[k].valid then
    bank[evict[k].tag] := evict[k].data;
    undefine evict[k];
    evict[k].valid := false;
  end;
end;

startstate "reset"
begin
  warp := WARP_ACTIVE;
  slot := SLOT_BOUND;
  rfc_enable := true;
  clear_entry();
  for k : bank_t do
    undefine evict[k];
    evict[k].valid := false;
  end;
  for r : reg_t do
    bank[r] := true;
  end;
  for b : bus_t do
    undefine wb[b];
    wb[b].msg := MSG_NONE;
  end;
  undefine collector;
  collector.msg := COLLECT_NONE;
end;

-- issue, blocked by pending writes and by reads still to come
ruleset b : bus_t; r : reg_t; allocate : boolean do
rule "issue write"
  warp = WARP_ACTIVE & slot = SLOT_BOUND & wb[b].msg = MSG_NONE
  & !(exists x : bus_t do wb[x].msg != MSG_NONE & wb[x].tag = r end)
  & !(collector.msg != COLLECT_NONE & collector.tag = r)
==>
begin
  bank[r] := false;
  if entry.valid & entry.tag = r then
    entry.data := false;
  end;
  if evict[bank_of(r)].valid & evict[bank_of(r)].tag = r then
    evict[bank_of(r)].data := false;
  end;
  wb[b].msg := MSG_EXEC;
  wb[b].tag := r;
  wb[b].allocate := allocate;
  wb[b].squashed := false;
end;
end;

ruleset b : bus_t do
rule "result"
  wb[b].msg = MSG_EXEC
==>
begin
  wb[b].msg := MSG_MATCH;
end;
end;

-- stage 1 at the RFC: drop, hit, allocate or bank
ruleset b : bus_t; try_allocate : boolean do
rule "rfc receives match"
  wb[b].msg = MSG_MATCH
==>
var
  r : reg_t;
  hit : boolean;
  allowed : boolean;
begin
  r := wb[b].tag;
  hit := slot != SLOT_FREE & entry.valid & entry.tag = r;
  wb[b].behind := writing(1 - b);
  if FIX_STAGE_MATCH & entry.lock then
    hit := false;
  end;

  if wb[b].squashed then
    release(b);
  elsif hit then
    entry.claim[b] := true;
    wb[b].msg := MSG_WRITE_HIT;
  else
    allowed := try_allocate & warp = WARP_ACTIVE & slot = SLOT_BOUND & rfc_enable & wb[b].allocate;
    if allowed & FIX_CLAIM_VICTIM then
      allowed := !claimed();
    end;
    if allowed & FIX_LOCK_VICTIM then
      allowed := !entry.lock;
    end;
    if allowed & entry.valid & entry.dirty then
      allowed := !evict[bank_of(entry.tag)].valid;
    end;

    if allowed then
      if entry.valid & entry.dirty then
        evict[bank_of(entry.tag)].valid := true;
        evict[bank_of(entry.tag)].tag := entry.tag;
        evict[bank_of(entry.tag)].data := entry.data;
        entry.dirty := false;
      end;
      entry.lock := true;
      entry.lock_owner := b;
      wb[b].msg := MSG_WRITE_INSTALL;
    else
      wb[b].msg := MSG_WRITE_BANK;
    end;
  end;
end;
end;

-- stage 2 writes
ruleset b : bus_t do
rule "rfc receives write hit"
  wb[b].msg = MSG_WRITE_HIT & next_write(b)
==>
begin
  if !(slot != SLOT_FREE & entry.valid & entry.claim[b] & entry.tag = wb[b].tag & !entry.lock) then
    error "in-place write to an entry that no longer holds its register";
  end;
  entry.claim[b] := false;
  entry.data := true;
  entry.dirty := true;
  entry.written := true;
  release(b);
end;
end;

ruleset b : bus_t do
rule "rfc receives write install"
  wb[b].msg = MSG_WRITE_INSTALL & next_write(b)
==>
begin
  if !(slot != SLOT_FREE & entry.lock & entry.lock_owner = b) then
    error "install into an entry that is not locked for it";
  end;
  if entry.valid then
    deliver_evict(bank_of(entry.tag));
    if exists x : bus_t do entry.claim[x] end then
      error "install over an entry with a write outstanding";
    end;
  end;
  entry.valid := true;
  entry.tag := wb[b].tag;
  entry.data := true;
  entry.dirty := true;
  entry.lock := false;
  undefine entry.lock_owner;
  entry.written := true;
  release(b);
end;
end;

ruleset b : bus_t do
rule "bank receives write"
  wb[b].msg = MSG_WRITE_BANK & next_write(b)
==>
begin
  -- bank writes are in order, and an eviction was always queued first
  if evict[bank_of(wb[b].tag)].valid then
    deliver_evict(bank_of(wb[b].tag));
  end;
  bank[wb[b].tag] := true;
  release(b);
end;
end;

ruleset k : bank_t do
rule "bank receives eviction"
  evict[k].valid
==>
begin
  deliver_evict(k);
end;
end;

-- flush, copy and clear are one cycle in the hardware with writes between
rule "flush copy"
  slot = SLOT_FLUSHING & entry.valid & entry.dirty & !entry.lock & !entry.copying
  & !evict[bank_of(entry.tag)].valid
==>
begin
  evict[bank_of(entry.tag)].valid := true;
  evict[bank_of(entry.tag)].tag := entry.tag;
  evict[bank_of(entry.tag)].data := entry.data;
  entry.copying := true;
  entry.written := false;
end;

rule "flush clear"
  entry.valid & entry.copying
==>
begin
  if !(FIX_FLUSH_DIRTY & entry.written) then
    entry.dirty := false;
  end;
  entry.copying := false;
end;

rule "flush end"
  slot = SLOT_FLUSHING
  & !(entry.valid & (entry.dirty | entry.copying))
  & !(FIX_FLUSH_LOCK & entry.lock)
  & !(FIX_STAGE_FLUSH & claimed())
==>
begin
  for k : bank_t do
    deliver_evict(k);
  end;
  clear_entry();
  if warp = WARP_ACTIVE then
    slot := SLOT_BOUND;
  else
    slot := SLOT_FREE;
  end;
end;

-- scheduler, trap unit and control register
rule "demote"
  warp = WARP_ACTIVE & slot = SLOT_BOUND
==>
begin
  warp := WARP_PENDING;
  slot := SLOT_FLUSHING;
end;

rule "promote"
  warp = WARP_PENDING & slot = SLOT_FREE
==>
begin
  if entry.valid | entry.lock then
    error "promotion into a slot that holds entries";
  end;
  warp := WARP_ACTIVE;
  slot := SLOT_BOUND;
end;

ruleset squash0 : boolean; squash1 : boolean do
rule "trap"
  warp = WARP_ACTIVE | warp = WARP_PENDING
==>
begin
  warp := WARP_TRAPPED;
  if slot != SLOT_FREE then
    slot := SLOT_FLUSHING;
  end;
  if wb[0].msg = MSG_EXEC & squash0 then
    wb[0].squashed := true;
  end;
  if wb[1].msg = MSG_EXEC & squash1 then
    wb[1].squashed := true;
  end;
end;
end;

rule "warp end"
  warp = WARP_TRAPPED & slot = SLOT_FREE & collector.msg = COLLECT_NONE
  & forall b : bus_t do wb[b].msg = MSG_NONE end
==>
begin
  warp := WARP_ENDED;
end;

rule "launch"
  warp = WARP_ENDED & forall k : bank_t do !evict[k].valid end
==>
begin
  for r : reg_t do
    bank[r] := true;
  end;
  warp := WARP_ACTIVE;
  slot := SLOT_BOUND;
end;

rule "rfc disable"
  rfc_enable
==>
begin
  rfc_enable := false;
  if slot = SLOT_BOUND then
    slot := SLOT_FLUSHING;
  end;
end;

rule "rfc enable"
  !rfc_enable
==>
begin
  rfc_enable := true;
end;

-- collector lookup, then bank read
ruleset r : reg_t do
rule "collector sends lookup"
  warp = WARP_ACTIVE & slot = SLOT_BOUND & collector.msg = COLLECT_NONE
  & !(exists x : bus_t do wb[x].msg != MSG_NONE & wb[x].tag = r end)
==>
begin
  collector.msg := COLLECT_LOOKUP;
  collector.tag := r;
  collector.data := false;
end;
end;

rule "rfc receives lookup"
  collector.msg = COLLECT_LOOKUP
==>
begin
  if slot != SLOT_FREE & entry.valid & entry.tag = collector.tag then
    collector.data := entry.data;
    if warp != WARP_TRAPPED then
      assert collector.data "operand read returns an old value";
    end;
    undefine collector;
    collector.msg := COLLECT_NONE;
  else
    collector.msg := COLLECT_BANK_READ;
  end;
end;

rule "bank receives read"
  collector.msg = COLLECT_BANK_READ
==>
begin
  if evict[bank_of(collector.tag)].valid & evict[bank_of(collector.tag)].tag = collector.tag then
    error "bank read overtakes an eviction of its register";
  end;
  collector.data := bank[collector.tag];
  if warp != WARP_TRAPPED then
    assert collector.data "operand read returns an old value";
  end;
  undefine collector;
  collector.msg := COLLECT_NONE;
end;

invariant "last write kept"
  warp = WARP_TRAPPED | warp = WARP_ENDED
  | forall r : reg_t do
      (exists b : bus_t do wb[b].msg != MSG_NONE & wb[b].tag = r end)
      | ((slot != SLOT_FREE & entry.valid & entry.tag = r)
         -> (entry.data
             & (entry.dirty | entry.copying
                | (evict[bank_of(r)].valid & evict[bank_of(r)].tag = r & evict[bank_of(r)].data)
                | (!(evict[bank_of(r)].valid & evict[bank_of(r)].tag = r) & bank[r]))))
      & (!(slot != SLOT_FREE & entry.valid & entry.tag = r)
         -> ((evict[bank_of(r)].valid & evict[bank_of(r)].tag = r & evict[bank_of(r)].data)
             | (!(evict[bank_of(r)].valid & evict[bank_of(r)].tag = r) & bank[r])))
    end;

invariant "no entries outside a binding"
  slot != SLOT_FREE | (!entry.valid & !entry.lock);

liveness "slot drains"
  slot != SLOT_FLUSHING & collector.msg = COLLECT_NONE
  & forall b : bus_t do wb[b].msg = MSG_NONE end
  & forall k : bank_t do !evict[k].valid end;

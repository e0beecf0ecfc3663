-- Message model of the LSU port. The block issues, presents, squashes and
-- retires the instructions of one warp, another warp of the partition presents
-- loads of its own, and the load-store unit performs and answers the accesses.
-- Every answer is delivered by its own rule in any order, and a message that
-- the receiving state does not expect is an error.

const
  INST_COUNT : 5;
  HALF_COUNT : 2;      -- 1 for the full-rate variant
  QUEUE_SIZE : 6;

  -- fix switches, all true for the protocol as specified
  FIX_PORT_ORDER : true;
  FIX_HALF_TOGETHER : true;
  FIX_STORE_ACK : true;
  FIX_DISCARD : true;
  FIX_DISCARD_ORDER : true;
  FIX_DISCARD_NO_WAIT : true;
  FIX_DISCARD_WARP : true;
  FIX_RESET_DISCARD : true;
  FIX_RESET_ANSWERS : true;
  FIX_RESET_ACCESSES : true;
  FIX_PRESENT_ORDER : true;
  FIX_HALF_ADJACENT : true;
  FIX_SEND_HIGH : true;
  FIX_WITHDRAW : true;
  FIX_STORE_WAIT : true;
  FIX_BAR_WAIT : true;
  FIX_DONE_AFTER_DRAIN : true;
  FIX_DONE_BEFORE_LAUNCH : true;

type
  inst_t : 0..INST_COUNT-1;
  count_t : 0..INST_COUNT;
  half_t : 0..HALF_COUNT-1;
  slot_t : 0..QUEUE_SIZE-1;
  position_t : 0..QUEUE_SIZE;
  value_t : 0..2;

  op_t : enum { OP_LD, OP_ST, OP_ALU, OP_END };
  warp_state_t : enum { WARP_FREE, WARP_RUNNING, WARP_ENDED };
  inst_state_t : enum { INST_IDLE, INST_ISSUED, INST_DONE, INST_RETIRED };
  half_state_t : enum { HALF_WAIT, HALF_PRESENTED, HALF_RELEASED, HALF_WITHDRAWN };
  other_state_t : enum { OTHER_IDLE, OTHER_QUEUED, OTHER_ANSWERED };

  inst_rec_t : record
    state : inst_state_t;
    squashed : boolean;
    poison : boolean;
    half : array [half_t] of half_state_t;
    data : array [half_t] of value_t;
  end;

  -- cut is the oldest instruction that has no effect in the precise program
  warp_rec_t : record
    state : warp_state_t;
    end_bar : boolean;
    pc : count_t;
    stopped : boolean;
    trapped : boolean;
    cut : count_t;
    inst : array [inst_t] of inst_rec_t;
  end;

  -- accesses of the warp held by the load-store unit, in order of presentation
  access_rec_t : record
    valid : boolean;
    inst : inst_t;
    half : half_t;
    bad : boolean;
    discard : boolean;
    acked : boolean;
    stale : boolean;
  end;

  answer_rec_t : record
    valid : boolean;
    poison : boolean;
    data : value_t;
  end;

var
  warp : warp_rec_t;
  queue : array [slot_t] of access_rec_t;
  answer : array [inst_t] of array [half_t] of answer_rec_t;
  discarding : boolean;
  done_pending : boolean;
  memory : array [half_t] of value_t;

  other : other_state_t;
  other_discard : boolean;
  other_discarding : boolean;
  other_poison : boolean;

  reset_used : boolean;

-- the program is ST, LD, ALU, ST, then BAR or EXIT, all on one word
function op(i : inst_t) : op_t;
begin
  if i = 0 | i = 3 then
    return OP_ST;
  elsif i = 1 then
    return OP_LD;
  elsif i = 2 then
    return OP_ALU;
  end;
  return OP_END;
end;

function is_access(i : inst_t) : boolean;
begin
  return op(i) = OP_LD | op(i) = OP_ST;
end;

function store_value(i : inst_t) : value_t;
begin
  if i = 3 then
    return 2;
  end;
  return 1;
end;

-- the word after the stores older than limit
function stored_before(limit : count_t) : value_t;
var
  v : value_t;
begin
  v := 0;
  for i : inst_t do
    if i < limit & op(i) = OP_ST then
      v := store_value(i);
    end;
  end;
  return v;
end;

function presented(i : inst_t; h : half_t) : boolean;
begin
  return warp.inst[i].half[h] = HALF_PRESENTED | warp.inst[i].half[h] = HALF_RELEASED;
end;

-- a squashed access is withdrawn unless its low half was presented
function may_send(i : inst_t; h : half_t) : boolean;
begin
  if !warp.inst[i].squashed then
    return true;
  elsif h = 0 then
    return !FIX_WITHDRAW;
  end;
  return FIX_SEND_HIGH;
end;

-- the collectors load the LSU dispatch register in program order
function collector_order(i : inst_t; h : half_t) : boolean;
begin
  if h != 0 then
    return true;
  end;
  for j : inst_t do
    if j < i & is_access(j) & warp.inst[j].state = INST_ISSUED then
      if FIX_PRESENT_ORDER & warp.inst[j].half[0] = HALF_WAIT then
        return false;
      end;
      if FIX_HALF_ADJACENT & presented(j, 0)
         & exists g : half_t do warp.inst[j].half[g] = HALF_WAIT end then
        return false;
      end;
    end;
  end;
  return true;
end;

function issue_ready(i : inst_t) : boolean;
begin
  for j : inst_t do
    if j < i then
      if op(j) = OP_END & warp.inst[j].state = INST_ISSUED then
        return false;
      end;
      if FIX_STORE_WAIT & op(i) = OP_ST & op(j) = OP_ALU & warp.inst[j].state = INST_ISSUED then
        return false;
      end;
      if FIX_BAR_WAIT & op(i) = OP_END & warp.end_bar & warp.inst[j].state != INST_RETIRED then
        return false;
      end;
    end;
  end;
  return true;
end;

function head() : count_t;
begin
  for i : inst_t do
    if i < warp.pc & warp.inst[i].state != INST_RETIRED then
      return i;
    end;
  end;
  return warp.pc;
end;

function port_holds(i : inst_t; h : half_t) : boolean;
begin
  return answer[i][h].valid
         | exists k : slot_t do queue[k].valid & queue[k].inst = i & queue[k].half = h end;
end;

function port_holds_warp() : boolean;
begin
  return exists i : inst_t do exists h : half_t do port_holds(i, h) end end;
end;

function queue_count() : position_t;
var
  n : position_t;
begin
  n := 0;
  for k : slot_t do
    if queue[k].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function high_slot(k : slot_t) : position_t;
begin
  for m : slot_t do
    if queue[m].valid & queue[m].inst = queue[k].inst & queue[m].half != 0 then
      return m;
    end;
  end;
  return QUEUE_SIZE;
end;

-- at half rate a store is taken as a pair when its high half has arrived
function store_pair(k : slot_t) : boolean;
begin
  return HALF_COUNT > 1 & FIX_HALF_TOGETHER & op(queue[k].inst) = OP_ST & !queue[k].discard;
end;

function store_waits(k : slot_t) : boolean;
begin
  return store_pair(k) & (queue[k].half != 0 | high_slot(k) = QUEUE_SIZE);
end;

procedure clear_warp();
begin
  undefine warp;
  warp.state := WARP_FREE;
end;

procedure clear_answer(i : inst_t; h : half_t);
begin
  undefine answer[i][h];
  answer[i][h].valid := false;
end;

procedure clear_slot(k : slot_t);
begin
  undefine queue[k];
  queue[k].valid := false;
end;

procedure remove(k : slot_t);
begin
  for j : slot_t do
    if j >= k & j < QUEUE_SIZE - 1 then
      queue[j] := queue[j + 1];
    end;
  end;
  clear_slot(QUEUE_SIZE - 1);
end;

procedure send_answer(k : slot_t; poison : boolean; data : value_t);
var
  i : inst_t;
  h : half_t;
begin
  i := queue[k].inst;
  h := queue[k].half;
  if !queue[k].acked & !queue[k].stale then
    if answer[i][h].valid then
      error "second answer for one access";
    end;
    answer[i][h].valid := true;
    answer[i][h].poison := poison;
    if !poison & op(i) = OP_LD then
      answer[i][h].data := data;
    end;
  end;
end;

-- accesses presented after slot after are discarded
procedure mark_discard(after : position_t);
begin
  discarding := true;
  for j : slot_t do
    if j > after & queue[j].valid then
      queue[j].discard := true;
    end;
  end;
  if !FIX_DISCARD_WARP then
    other_discarding := true;
    if other = OTHER_QUEUED then
      other_discard := true;
    end;
  end;
end;

procedure start_discard(k : slot_t);
begin
  if FIX_DISCARD & FIX_DISCARD_ORDER then
    mark_discard(k);
  end;
end;

procedure warp_done();
begin
  discarding := false;
  for k : slot_t do
    if queue[k].valid then
      queue[k].discard := false;
    end;
  end;
end;

procedure fault_seen(i : inst_t);
begin
  warp.stopped := true;
  for j : inst_t do
    if j > i & warp.inst[j].state != INST_IDLE then
      warp.inst[j].squashed := true;
    end;
  end;
end;

procedure set_cut(i : count_t);
begin
  if i < warp.cut then
    warp.cut := i;
  end;
end;

procedure try_complete(i : inst_t);
begin
  if forall h : half_t do
       warp.inst[i].half[h] = HALF_RELEASED | warp.inst[i].half[h] = HALF_WITHDRAWN
     end then
    warp.inst[i].state := INST_DONE;
    if warp.inst[i].poison & !warp.inst[i].squashed then
      fault_seen(i);
    end;
  end;
end;

startstate "reset"
begin
  clear_warp();
  for k : slot_t do
    clear_slot(k);
  end;
  for i : inst_t do
    for h : half_t do
      clear_answer(i, h);
    end;
  end;
  discarding := false;
  done_pending := false;
  for h : half_t do
    memory[h] := 0;
  end;
  other := OTHER_IDLE;
  other_discard := false;
  other_discarding := false;
  undefine other_poison;
  reset_used := false;
end;

-- warp control
ruleset end_bar : boolean do
rule "launch"
  warp.state = WARP_FREE & !(FIX_DONE_BEFORE_LAUNCH & done_pending)
==>
begin
  warp.state := WARP_RUNNING;
  warp.end_bar := end_bar;
  warp.pc := 0;
  warp.stopped := false;
  warp.trapped := false;
  warp.cut := INST_COUNT;
  for i : inst_t do
    warp.inst[i].state := INST_IDLE;
  end;
  -- the testbench writes the word before each launch
  for h : half_t do
    memory[h] := 0;
  end;
end;
end;

rule "exit record accepted"
  warp.state = WARP_ENDED & head() = warp.pc
==>
begin
  for h : half_t do
    if memory[h] != stored_before(warp.cut) then
      error "memory differs from the precise program";
    end;
  end;
  if port_holds_warp() then
    error "exit record while the load-store unit holds an access of the warp";
  end;
  clear_warp();
  done_pending := true;
end;

rule "lsu receives warp done"
  done_pending
==>
begin
  warp_done();
  done_pending := false;
end;

rule "warp done at the end of the warp"
  !FIX_DONE_AFTER_DRAIN & warp.state = WARP_ENDED & discarding
==>
begin
  warp_done();
end;

-- A reset discards every warp without a pulse. It comes once per run, because
-- a reset that could always follow would meet the drain property by itself.
rule "reset"
  !reset_used & (warp.state != WARP_FREE | other != OTHER_IDLE)
==>
begin
  reset_used := true;
  clear_warp();
  done_pending := false;
  if FIX_RESET_DISCARD then
    warp_done();
    other_discarding := false;
  end;
  for k : slot_t do
    if queue[k].valid & FIX_RESET_ACCESSES then
      clear_slot(k);
    elsif queue[k].valid then
      queue[k].stale := true;
    end;
  end;
  if FIX_RESET_ANSWERS then
    for i : inst_t do
      for h : half_t do
        clear_answer(i, h);
      end;
    end;
  end;
  if (FIX_RESET_ACCESSES & other = OTHER_QUEUED) | (FIX_RESET_ANSWERS & other = OTHER_ANSWERED) then
    other := OTHER_IDLE;
    other_discard := false;
    undefine other_poison;
  end;
end;

-- scheduler and scoreboard
rule "issue"
  warp.state = WARP_RUNNING & !warp.stopped & warp.pc < INST_COUNT & issue_ready(warp.pc)
==>
var
  i : inst_t;
begin
  i := warp.pc;
  warp.inst[i].state := INST_ISSUED;
  warp.inst[i].squashed := false;
  warp.inst[i].poison := false;
  if is_access(i) then
    for h : half_t do
      warp.inst[i].half[h] := HALF_WAIT;
    end;
  end;
  warp.pc := i + 1;
end;

ruleset i : inst_t; poison : boolean do
rule "ALU result"
  warp.state != WARP_FREE & op(i) = OP_ALU & i < warp.pc & warp.inst[i].state = INST_ISSUED
==>
begin
  warp.inst[i].state := INST_DONE;
  if poison & !warp.inst[i].squashed then
    warp.inst[i].poison := true;
    set_cut(i);
    fault_seen(i);
  end;
end;
end;

-- the warp is alone in its CTA, so it leaves the barrier at once and exits
ruleset i : inst_t do
rule "stack unit completes"
  warp.state != WARP_FREE & op(i) = OP_END & i < warp.pc & warp.inst[i].state = INST_ISSUED
==>
begin
  warp.inst[i].state := INST_DONE;
  if !warp.inst[i].squashed then
    if warp.end_bar then
      for h : half_t do
        if memory[h] != stored_before(i) then
          error "a store older than BAR is not performed when the warp leaves the barrier";
        end;
      end;
    end;
    warp.state := WARP_ENDED;
  end;
end;
end;

rule "retire"
  warp.state != WARP_FREE & head() < warp.pc & warp.inst[head()].state = INST_DONE
==>
var
  i : inst_t;
begin
  i := head();
  if warp.trapped | warp.inst[i].squashed then
  elsif warp.inst[i].poison then
    if i != warp.cut then
      error "trap record names an instruction that did not fault";
    end;
    -- the trap record is followed by the kill
    warp.trapped := true;
    warp.state := WARP_ENDED;
  else
    if i >= warp.cut then
      error "an instruction younger than a fault retires";
    end;
    if op(i) = OP_LD then
      for h : half_t do
        if warp.inst[i].data[h] != stored_before(i) then
          error "load returns a word other than that of the last older store";
        end;
      end;
    end;
  end;
  undefine warp.inst[i];
  warp.inst[i].state := INST_RETIRED;
end;

-- the watchdog squashes every instruction, and presented stores still count
rule "watchdog"
  warp.state = WARP_RUNNING & !warp.trapped
  & !exists i : inst_t do
       op(i) = OP_END & warp.end_bar & i < warp.pc & warp.inst[i].state = INST_ISSUED
     end
==>
begin
  for i : inst_t do
    if op(i) = OP_ST
       & (i >= warp.pc | (warp.inst[i].state = INST_ISSUED & !presented(i, 0))) then
      set_cut(i);
    end;
    if i < warp.pc & warp.inst[i].state != INST_RETIRED then
      warp.inst[i].squashed := true;
    end;
  end;
  warp.stopped := true;
  warp.trapped := true;
  warp.state := WARP_ENDED;
end;

-- collectors and LSU dispatch register
ruleset i : inst_t; h : half_t; bad : boolean do
rule "present access"
  warp.state != WARP_FREE & is_access(i) & i < warp.pc & warp.inst[i].state = INST_ISSUED
  & warp.inst[i].half[h] = HALF_WAIT & may_send(i, h) & (h = 0 | presented(i, 0))
  & collector_order(i, h)
==>
var
  k : slot_t;
begin
  for j : inst_t do
    for g : half_t do
      if (j > i | (j = i & g > h)) & is_access(j) & j < warp.pc
         & warp.inst[j].state != INST_RETIRED & presented(j, g) then
        error "the load-store unit sees an access of the warp out of program order";
      end;
    end;
  end;
  if port_holds(i, h) then
    error "access presented while the load-store unit still holds it";
  end;
  if queue_count() = QUEUE_SIZE then
    error "load-store queue overflow";
  end;

  warp.inst[i].half[h] := HALF_PRESENTED;
  if bad then
    set_cut(i);
  end;

  k := queue_count();
  queue[k].valid := true;
  queue[k].inst := i;
  queue[k].half := h;
  queue[k].bad := bad;
  queue[k].discard := discarding;
  queue[k].acked := false;
  queue[k].stale := false;
end;
end;

ruleset i : inst_t do
rule "withdraw squashed access"
  warp.state != WARP_FREE & is_access(i) & i < warp.pc & warp.inst[i].state = INST_ISSUED
  & warp.inst[i].squashed
  & exists h : half_t do warp.inst[i].half[h] = HALF_WAIT & !may_send(i, h) end
==>
begin
  for h : half_t do
    if warp.inst[i].half[h] = HALF_WAIT then
      warp.inst[i].half[h] := HALF_WITHDRAWN;
    end;
  end;
  try_complete(i);
end;
end;

-- write-back takes each answer in any order
ruleset i : inst_t; h : half_t do
rule "block receives answer"
  answer[i][h].valid
==>
begin
  if !(warp.state != WARP_FREE & is_access(i) & i < warp.pc
       & warp.inst[i].state = INST_ISSUED & warp.inst[i].half[h] = HALF_PRESENTED) then
    error "answer for an access that is not outstanding";
  end;
  if answer[i][h].poison then
    warp.inst[i].poison := true;
    if FIX_DISCARD & !FIX_DISCARD_ORDER then
      mark_discard(QUEUE_SIZE);
    end;
  elsif op(i) = OP_LD & !warp.inst[i].squashed then
    warp.inst[i].data[h] := answer[i][h].data;
  end;
  warp.inst[i].half[h] := HALF_RELEASED;
  clear_answer(i, h);
  try_complete(i);
end;
end;

-- another warp of the partition loads from a word of its own
rule "other warp presents load"
  other = OTHER_IDLE
==>
begin
  other := OTHER_QUEUED;
  other_discard := other_discarding;
end;

rule "lsu answers other warp"
  other = OTHER_QUEUED
==>
begin
  other := OTHER_ANSWERED;
  other_poison := other_discard;
  other_discard := false;
end;

rule "other warp receives answer"
  other = OTHER_ANSWERED
==>
begin
  if other_poison then
    error "an access of another warp is discarded";
  end;
  other := OTHER_IDLE;
  undefine other_poison;
end;

-- load-store unit
ruleset k : slot_t do
rule "lsu performs access"
  queue[k].valid & (!FIX_PORT_ORDER | k = 0)
  & !(queue[k].discard & !FIX_DISCARD_NO_WAIT & discarding)
  & !store_waits(k)
==>
var
  i : inst_t;
  h : half_t;
  m : position_t;
begin
  i := queue[k].inst;
  h := queue[k].half;

  if queue[k].discard then
    send_answer(k, true, 0);
    remove(k);

  elsif op(i) = OP_LD then
    if queue[k].bad then
      send_answer(k, true, 0);
      start_discard(k);
    else
      send_answer(k, false, memory[h]);
    end;
    remove(k);

  elsif store_pair(k) then
    -- both halves together, and neither when one of them faults
    m := high_slot(k);
    if queue[k].bad then
      start_discard(k);
    elsif queue[m].bad & !queue[m].discard then
      start_discard(m);
    end;
    if !(queue[k].bad | queue[m].bad | queue[m].discard) then
      for g : half_t do
        memory[g] := store_value(i);
      end;
    end;
    send_answer(k, queue[k].bad, 0);
    send_answer(m, queue[m].bad | queue[m].discard, 0);
    remove(m);
    remove(k);

  else
    if queue[k].bad then
      send_answer(k, true, 0);
      start_discard(k);
    else
      memory[h] := store_value(i);
      send_answer(k, false, 0);
    end;
    remove(k);
  end;
end;
end;

ruleset k : slot_t do
rule "lsu answers store before performing it"
  !FIX_STORE_ACK & queue[k].valid & op(queue[k].inst) = OP_ST
  & !queue[k].bad & !queue[k].discard & !queue[k].acked
==>
begin
  send_answer(k, false, 0);
  queue[k].acked := true;
end;
end;

liveness "port drains"
  warp.state = WARP_FREE & !done_pending & other = OTHER_IDLE & !port_holds_warp();

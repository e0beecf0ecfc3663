-- Cycle model of the write-back and collector pipeline around one RFC slot.
-- The clock rule is one clock edge. The other rules are inputs that arrive
-- between edges and only fill empty registers or set request flags.

const
  ENTRY_COUNT : 1;
  REG_COUNT : 2;
  LANE_COUNT : 2;
  MASK_FULL : 3;
  BANK_COUNT : 2;
  FLUSH_LIMIT : 12;

  HALF_RESULTS : true;

  -- fix switches, all true for the protocol as specified
  FIX_ONE_ALLOC : true;
  FIX_HIT_VICTIM : true;
  FIX_FLUSH_DIRTY : true;
  FIX_FLUSH_ALLOC : true;
  FIX_FLUSH_LOCK : true;
  FIX_STAGE_VICTIM : true;
  FIX_LOCK_VICTIM : true;
  FIX_STAGE_MATCH : true;
  FIX_STAGE_FLUSH : true;
  FIX_FLUSH_ISSUE : true;

type
  entry_t : 0..ENTRY_COUNT-1;
  choice_t : 0..ENTRY_COUNT;
  reg_t : 0..REG_COUNT-1;
  lane_t : 0..LANE_COUNT-1;
  bank_t : 0..BANK_COUNT-1;
  bus_t : 0..1;
  mask_code_t : 1..MASK_FULL;
  mask_t : array [lane_t] of boolean;
  flush_count_t : 0..FLUSH_LIMIT;

  warp_state_t : enum { WARP_ACTIVE, WARP_PENDING, WARP_TRAPPED, WARP_ENDED };
  action_t : enum { ACT_HIT, ACT_ALLOC, ACT_BANK };
  collector_state_t : enum { COLLECTOR_IDLE, COLLECTOR_LOOKUP, COLLECTOR_BANK };

  -- data lanes are true when they hold the last program-order write
  entry_rec_t : record
    valid : boolean;
    lock : boolean;
    tag : reg_t;
    lane_valid : mask_t;
    data : mask_t;
    dirty : boolean;
  end;

  evict_rec_t : record
    valid : boolean;
    tag : reg_t;
    lane_valid : mask_t;
    data : mask_t;
  end;

  pend_rec_t : record
    valid : boolean;
    tag : reg_t;
    mask : mask_t;
    allocate : boolean;
    split : boolean;
    sent : mask_t;
    done : mask_t;
    squashed : boolean;
  end;

  stage1_rec_t : record
    valid : boolean;
    mask : mask_t;
  end;

  stage2_rec_t : record
    valid : boolean;
    mask : mask_t;
    action : action_t;
    entry : entry_t;
  end;

  collector_rec_t : record
    state : collector_state_t;
    tag : reg_t;
    need : mask_t;
    captured : mask_t;
    data : mask_t;
  end;

var
  warp : warp_state_t;
  bound : boolean;
  flushing : boolean;
  flush_cycles : flush_count_t;
  rfc_enable : boolean;
  entry : array [entry_t] of entry_rec_t;
  evict : array [bank_t] of evict_rec_t;
  bank : array [reg_t] of mask_t;
  pend : array [bus_t] of pend_rec_t;
  stage1 : array [bus_t] of stage1_rec_t;
  stage2 : array [bus_t] of stage2_rec_t;
  collector : collector_rec_t;

function bank_of(r : reg_t) : bank_t;
begin
  return r % BANK_COUNT;
end;

function lane_in(code : mask_code_t; l : lane_t) : boolean;
var
  v : 0..MASK_FULL;
begin
  v := code;
  for i : lane_t do
    if i < l then
      v := v / 2;
    end;
  end;
  return v % 2 = 1;
end;

function bank_written(k : bank_t) : boolean;
begin
  if evict[k].valid then
    return true;
  end;
  for b : bus_t do
    if stage2[b].valid & stage2[b].action = ACT_BANK & bank_of(pend[b].tag) = k then
      return true;
    end;
  end;
  return false;
end;

function lane_pending(r : reg_t; l : lane_t) : boolean;
begin
  for b : bus_t do
    if pend[b].valid & pend[b].tag = r & pend[b].mask[l] & !pend[b].done[l] then
      return true;
    end;
  end;
  return false;
end;

function memory_lane(r : reg_t; l : lane_t) : boolean;
var
  k : bank_t;
begin
  k := bank_of(r);
  if evict[k].valid & evict[k].tag = r & evict[k].lane_valid[l] then
    return evict[k].data[l];
  end;
  return bank[r][l];
end;

procedure clear_entry(e : entry_t);
begin
  undefine entry[e];
  entry[e].valid := false;
  entry[e].lock := false;
end;

procedure clear_evict(k : bank_t);
begin
  undefine evict[k];
  evict[k].valid := false;
end;

procedure clear_pend(b : bus_t);
begin
  undefine pend[b];
  pend[b].valid := false;
end;

procedure clear_collector();
begin
  undefine collector;
  collector.state := COLLECTOR_IDLE;
end;

procedure check_operand();
begin
  if warp != WARP_TRAPPED then
    for l : lane_t do
      assert (!collector.need[l] | collector.data[l]) "operand read returns an old value";
    end;
  end;
end;

procedure retire_lanes(b : bus_t; m : mask_t);
begin
  assert pend[b].valid "write-back of a released entry";
  for l : lane_t do
    if m[l] then
      assert !pend[b].done[l] "lane written twice";
      pend[b].done[l] := true;
    end;
  end;
  if pend[b].done = pend[b].mask then
    clear_pend(b);
  end;
end;

startstate "reset"
begin
  warp := WARP_ACTIVE;
  bound := true;
  flushing := false;
  flush_cycles := 0;
  rfc_enable := true;
  for e : entry_t do
    clear_entry(e);
  end;
  for k : bank_t do
    clear_evict(k);
  end;
  for r : reg_t do
    for l : lane_t do
      bank[r][l] := true;
    end;
  end;
  for b : bus_t do
    clear_pend(b);
    undefine stage1[b];
    stage1[b].valid := false;
    undefine stage2[b];
    stage2[b].valid := false;
  end;
  clear_collector();
end;

-- issue of an instruction that writes r
ruleset b : bus_t; r : reg_t; code : mask_code_t; allocate : boolean; split : boolean do
rule "issue write"
  warp = WARP_ACTIVE
  & !pend[b].valid
  & !(FIX_FLUSH_ISSUE & flushing)
  & !(split & (code != MASK_FULL | !HALF_RESULTS))
  & !(exists x : bus_t do pend[x].valid & pend[x].tag = r end)
  & !(collector.state != COLLECTOR_IDLE & collector.tag = r)
==>
begin
  for l : lane_t do
    if lane_in(code, l) then
      bank[r][l] := false;
      for e : entry_t do
        if entry[e].valid & entry[e].tag = r & entry[e].lane_valid[l] then
          entry[e].data[l] := false;
        end;
      end;
      if evict[bank_of(r)].valid & evict[bank_of(r)].tag = r & evict[bank_of(r)].lane_valid[l] then
        evict[bank_of(r)].data[l] := false;
      end;
    end;
  end;

  pend[b].valid := true;
  pend[b].tag := r;
  pend[b].allocate := allocate;
  pend[b].split := split;
  pend[b].squashed := false;
  for l : lane_t do
    pend[b].mask[l] := lane_in(code, l);
    pend[b].sent[l] := false;
    pend[b].done[l] := false;
  end;
end;
end;

-- result (or its next half) enters write-back stage 1
ruleset b : bus_t do
rule "result"
  pend[b].valid & !stage1[b].valid & pend[b].sent != pend[b].mask
==>
var
  first : boolean;
begin
  first := true;
  stage1[b].valid := true;
  for l : lane_t do
    stage1[b].mask[l] := false;
    if pend[b].mask[l] & !pend[b].sent[l] & (first | !pend[b].split) then
      stage1[b].mask[l] := true;
      pend[b].sent[l] := true;
      first := false;
    end;
  end;
end;
end;

-- collector allocation with RFC lookup and capture
ruleset r : reg_t; code : mask_code_t do
rule "collector allocate"
  warp = WARP_ACTIVE
  & !(FIX_FLUSH_ISSUE & flushing)
  & collector.state = COLLECTOR_IDLE
  & !(exists x : bus_t do pend[x].valid & pend[x].tag = r end)
==>
var
  complete : boolean;
begin
  collector.tag := r;
  complete := true;
  for l : lane_t do
    collector.need[l] := lane_in(code, l);
    collector.captured[l] := false;
    collector.data[l] := false;
    for e : entry_t do
      if bound & entry[e].valid & entry[e].tag = r & entry[e].lane_valid[l] & !collector.captured[l] then
        collector.captured[l] := true;
        collector.data[l] := entry[e].data[l];
      end;
    end;
    if collector.need[l] & !collector.captured[l] then
      complete := false;
    end;
  end;

  if complete then
    check_operand();
    clear_collector();
  else
    collector.state := COLLECTOR_LOOKUP;
  end;
end;
end;

rule "collector bank read"
  collector.state = COLLECTOR_BANK & !bank_written(bank_of(collector.tag))
==>
begin
  for l : lane_t do
    if collector.need[l] & !collector.captured[l] then
      collector.data[l] := bank[collector.tag][l];
    end;
  end;
  check_operand();
  clear_collector();
end;

-- slot events
rule "demote"
  warp = WARP_ACTIVE
==>
begin
  warp := WARP_PENDING;
  flushing := true;
end;

rule "promote"
  warp = WARP_PENDING & !bound
==>
begin
  for e : entry_t do
    assert !entry[e].valid & !entry[e].lock "promotion into a slot that holds entries";
  end;
  warp := WARP_ACTIVE;
  bound := true;
end;

ruleset squash0 : boolean; squash1 : boolean do
rule "trap"
  warp = WARP_ACTIVE | warp = WARP_PENDING
==>
begin
  warp := WARP_TRAPPED;
  if bound then
    flushing := true;
  end;
  if pend[0].valid & squash0 then
    pend[0].squashed := true;
  end;
  if pend[1].valid & squash1 then
    pend[1].squashed := true;
  end;
end;
end;

rule "warp end"
  warp = WARP_TRAPPED & !bound
  & collector.state = COLLECTOR_IDLE
  & forall b : bus_t do !pend[b].valid end
==>
begin
  warp := WARP_ENDED;
end;

rule "launch"
  warp = WARP_ENDED & forall k : bank_t do !evict[k].valid end
==>
begin
  for r : reg_t do
    for l : lane_t do
      bank[r][l] := true;
    end;
  end;
  warp := WARP_ACTIVE;
  bound := true;
end;

rule "rfc disable"
  rfc_enable
==>
begin
  rfc_enable := false;
  if bound then
    flushing := true;
  end;
end;

rule "rfc enable"
  !rfc_enable
==>
begin
  rfc_enable := true;
end;

-- one clock edge, with the victim offered to each bus as input
ruleset pick0 : choice_t; pick1 : choice_t do
rule "clock"
  true
==>
var
  pick : array [bus_t] of choice_t;
  hit : array [bus_t] of choice_t;
  go : array [bus_t] of boolean;
  drop : array [bus_t] of boolean;
  action : array [bus_t] of action_t;
  target : array [bus_t] of entry_t;
  stage2_target : array [entry_t] of boolean;
  stage2_install : array [entry_t] of boolean;
  stage2_write : array [entry_t] of boolean;
  stage1_hit : array [entry_t] of boolean;
  lock_set : array [entry_t] of boolean;
  flush_clear : array [entry_t] of boolean;
  claim : array [bank_t] of boolean;
  load : array [bank_t] of evict_rec_t;
  allocated : boolean;
  allowed : boolean;
  flush_end : boolean;
  r : reg_t;
  c : choice_t;
  k : bank_t;
  found : boolean;
begin
  pick[0] := pick0;
  pick[1] := pick1;
  allocated := false;
  for e : entry_t do
    stage2_target[e] := false;
    stage2_install[e] := false;
    stage2_write[e] := false;
    stage1_hit[e] := false;
    lock_set[e] := false;
    flush_clear[e] := false;
  end;
  for k2 : bank_t do
    claim[k2] := false;
    undefine load[k2];
    load[k2].valid := false;
  end;

  -- entries stage 2 writes this cycle
  for b : bus_t do
    if stage2[b].valid & stage2[b].action != ACT_BANK then
      stage2_target[stage2[b].entry] := true;
      if stage2[b].action = ACT_ALLOC then
        stage2_install[stage2[b].entry] := true;
      end;
    end;
  end;

  -- stage 1 scoreboard read and RFC match
  for b : bus_t do
    go[b] := false;
    drop[b] := false;
    hit[b] := ENTRY_COUNT;
    action[b] := ACT_BANK;
    target[b] := 0;
    if stage1[b].valid then
      r := pend[b].tag;
      if pend[b].squashed then
        drop[b] := true;
      elsif bound then
        for e : entry_t do
          if FIX_STAGE_MATCH then
            -- match the tags that stage 2 leaves behind
            for x : bus_t do
              if stage2[x].valid & stage2[x].action = ACT_ALLOC & stage2[x].entry = e & pend[x].tag = r then
                hit[b] := e;
              end;
            end;
            if entry[e].valid & !entry[e].lock & entry[e].tag = r then
              hit[b] := e;
            end;
          else
            if entry[e].valid & entry[e].tag = r then
              hit[b] := e;
            end;
          end;
        end;
        if hit[b] != ENTRY_COUNT then
          stage1_hit[hit[b]] := true;
        end;
      end;
    end;
  end;

  -- stage 1 victim choice and bank arbitration
  for b : bus_t do
    if stage1[b].valid & !drop[b] then
      r := pend[b].tag;
      if hit[b] != ENTRY_COUNT then
        go[b] := true;
        action[b] := ACT_HIT;
        target[b] := hit[b];
      else
        c := pick[b];
        allowed := c != ENTRY_COUNT & warp = WARP_ACTIVE & bound & rfc_enable & pend[b].allocate;
        if allowed & FIX_FLUSH_ALLOC then
          allowed := !flushing;
        end;
        if allowed & FIX_ONE_ALLOC then
          allowed := !allocated;
        end;
        if allowed & FIX_HIT_VICTIM then
          allowed := !stage1_hit[c];
        end;
        if allowed & FIX_STAGE_VICTIM then
          allowed := !(stage2_target[c] & !stage2_install[c]);
        end;
        if allowed & FIX_LOCK_VICTIM then
          allowed := !stage2_install[c] & !entry[c].lock;
        end;

        if allowed then
          if entry[c].valid & entry[c].dirty then
            k := bank_of(entry[c].tag);
            if !claim[k] then
              claim[k] := true;
              load[k].valid := true;
              load[k].tag := entry[c].tag;
              load[k].lane_valid := entry[c].lane_valid;
              load[k].data := entry[c].data;
              go[b] := true;
            end;
          else
            go[b] := true;
          end;
          if go[b] then
            action[b] := ACT_ALLOC;
            target[b] := c;
            lock_set[c] := true;
            allocated := true;
          end;
        else
          k := bank_of(r);
          if !claim[k] then
            claim[k] := true;
            go[b] := true;
            action[b] := ACT_BANK;
          end;
        end;
      end;
    end;
  end;

  -- flush takes one dirty entry per free bank
  if flushing then
    for k2 : bank_t do
      found := false;
      for e : entry_t do
        if !claim[k2] & !found & entry[e].valid & !entry[e].lock & !lock_set[e]
           & entry[e].dirty & bank_of(entry[e].tag) = k2 then
          found := true;
          claim[k2] := true;
          flush_clear[e] := true;
          load[k2].valid := true;
          load[k2].tag := entry[e].tag;
          load[k2].lane_valid := entry[e].lane_valid;
          load[k2].data := entry[e].data;
        end;
      end;
    end;
  end;

  -- flush end
  flush_end := flushing;
  for e : entry_t do
    if entry[e].valid & entry[e].dirty then
      flush_end := false;
    end;
    if FIX_FLUSH_LOCK & entry[e].lock then
      flush_end := false;
    end;
    if FIX_STAGE_FLUSH & (stage2_target[e] | stage1_hit[e]) then
      flush_end := false;
    end;
  end;

  -- eviction registers write their banks
  for k2 : bank_t do
    if evict[k2].valid then
      for l : lane_t do
        if evict[k2].lane_valid[l] then
          bank[evict[k2].tag][l] := evict[k2].data[l];
        end;
      end;
    end;
  end;

  -- stage 2 writes and release
  for b : bus_t do
    if stage2[b].valid then
      r := pend[b].tag;
      switch stage2[b].action
      case ACT_HIT:
        if entry[stage2[b].entry].valid then
          stage2_write[stage2[b].entry] := true;
          for l : lane_t do
            if stage2[b].mask[l] then
              entry[stage2[b].entry].lane_valid[l] := true;
              entry[stage2[b].entry].data[l] := true;
            end;
          end;
          entry[stage2[b].entry].dirty := true;
        end;
      case ACT_ALLOC:
        stage2_write[stage2[b].entry] := true;
        entry[stage2[b].entry].valid := true;
        entry[stage2[b].entry].lock := false;
        entry[stage2[b].entry].tag := r;
        entry[stage2[b].entry].lane_valid := stage2[b].mask;
        entry[stage2[b].entry].data := stage2[b].mask;
        entry[stage2[b].entry].dirty := true;
      case ACT_BANK:
        for l : lane_t do
          if stage2[b].mask[l] then
            bank[r][l] := true;
          end;
        end;
      end;
      retire_lanes(b, stage2[b].mask);
    end;
  end;

  -- stage 1 effects
  for e : entry_t do
    if lock_set[e] then
      entry[e].lock := true;
      if entry[e].valid then
        entry[e].dirty := false;
      end;
    end;
    if flush_clear[e] & !(FIX_FLUSH_DIRTY & stage2_write[e]) then
      entry[e].dirty := false;
    end;
  end;
  for k2 : bank_t do
    evict[k2] := load[k2];
  end;
  for b : bus_t do
    undefine stage2[b];
    stage2[b].valid := false;
    if go[b] then
      stage2[b].valid := true;
      stage2[b].mask := stage1[b].mask;
      stage2[b].action := action[b];
      stage2[b].entry := target[b];
    end;
    if drop[b] then
      retire_lanes(b, stage1[b].mask);
    end;
    if go[b] | drop[b] then
      undefine stage1[b];
      stage1[b].valid := false;
    end;
  end;

  -- slot leaves the flush
  if flush_end then
    for e : entry_t do
      clear_entry(e);
    end;
    flushing := false;
    flush_cycles := 0;
    if warp != WARP_ACTIVE then
      bound := false;
    end;
  elsif flushing then
    assert flush_cycles < FLUSH_LIMIT "flush does not end";
    flush_cycles := flush_cycles + 1;
  end;

  if collector.state = COLLECTOR_LOOKUP then
    collector.state := COLLECTOR_BANK;
  end;
end;
end;

-- one copy per register
invariant "register held by one entry"
  forall e : entry_t do forall f : entry_t do
    (e != f & entry[e].valid & entry[f].valid & !entry[e].lock & !entry[f].lock)
    -> entry[e].tag != entry[f].tag
  end end;

-- the newest value of every settled lane is reachable
invariant "last write kept"
  (warp = WARP_TRAPPED | warp = WARP_ENDED)
  | forall r : reg_t do forall l : lane_t do
      lane_pending(r, l)
      | ((exists e : entry_t do entry[e].valid & entry[e].tag = r & entry[e].lane_valid[l] end)
         -> forall e : entry_t do
              (entry[e].valid & entry[e].tag = r & entry[e].lane_valid[l])
              -> (entry[e].data[l] & (entry[e].dirty | memory_lane(r, l)))
            end)
      & ((!exists e : entry_t do entry[e].valid & entry[e].tag = r & entry[e].lane_valid[l] end)
         -> memory_lane(r, l))
    end end;

invariant "no entries outside a binding"
  bound | forall e : entry_t do !entry[e].valid & !entry[e].lock end;

liveness "pipeline drains"
  !flushing
  & collector.state = COLLECTOR_IDLE
  & forall b : bus_t do !pend[b].valid & !stage1[b].valid & !stage2[b].valid end
  & forall k : bank_t do !evict[k].valid end;

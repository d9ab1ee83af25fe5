-- LSU cache port messages

const
  ENTRIES : 4;
  SLOTS : 3;
  LANES : 4;

  -- Rules under check. Setting one false brings back the fault it removes.
  SHARED_RESET : true;
  DROP_LATE_RESPONSE : true;
  DISTINCT_LANE_TAGS : true;

type
  entry_t : 0..ENTRIES-1;
  slot_t : 0..SLOTS-1;
  lane_t : 0..LANES-1;
  ready_t : 0..(1 << LANES) - 1;

  op_t : enum { OP_LOAD, OP_STORE };
  access_state_t : enum { ACCESS_FREE, ACCESS_SEND, ACCESS_WAIT };
  slot_state_t : enum { SLOT_FREE, SLOT_BUSY, SLOT_DROP };

  access_t : record
    state : access_state_t;
    op : op_t;
    slot : slot_t;
  end;

  slot_entry_t : record
    state : slot_state_t;
    entry : entry_t;
  end;

  -- Cache side. Owner and live are ghost fields that the LSU never reads.
  request_t : record
    valid : boolean;
    op : op_t;
    owner : entry_t;
    live : boolean;
  end;

var
  access : array [entry_t] of access_t;
  slot : array [slot_t] of slot_entry_t;
  cache : array [slot_t] of request_t;

-- Clear one queue entry
procedure free_access(e : entry_t);
begin
  access[e].state := ACCESS_FREE;
  undefine access[e].op;
  undefine access[e].slot;
end;

-- Clear one slot
procedure free_slot(t : slot_t);
begin
  slot[t].state := SLOT_FREE;
  undefine slot[t].entry;
end;

-- Forget one cache request
procedure clear_request(t : slot_t);
begin
  cache[t].valid := false;
  undefine cache[t].op;
  undefine cache[t].owner;
  undefine cache[t].live;
end;

function lane_ready(ready : ready_t; l : lane_t) : boolean;
begin
  return ((ready >> l) & 1) = 1;
end;

startstate "reset"
begin
  for e : entry_t do
    free_access(e);
  end;
  for t : slot_t do
    free_slot(t);
    clear_request(t);
  end;
end;

-- Allocate a new access
ruleset e : entry_t; op : op_t do
  rule "allocate"
    access[e].state = ACCESS_FREE
  ==>
  begin
    access[e].state := ACCESS_SEND;
    access[e].op := op;
  end;
end;

-- Kill or flush a load
ruleset e : entry_t do
  rule "kill load"
    access[e].state != ACCESS_FREE & access[e].op = OP_LOAD
  ==>
  begin
    if access[e].state = ACCESS_WAIT then
      if DROP_LATE_RESPONSE then
        slot[access[e].slot].state := SLOT_DROP;
        undefine slot[access[e].slot].entry;
      else
        free_slot(access[e].slot);
      end;
    end;
    for t : slot_t do
      if cache[t].valid & cache[t].owner = e then
        cache[t].live := false;
      end;
    end;
    free_access(e);
  end;
end;

-- One port cycle
--
-- Each queue entry that still has to send takes the next lane in entry order
-- and the next free slot. A lane whose ready is low leaves the entry to retry
-- and takes no slot.
ruleset ready : ready_t do
  rule "port cycle"
    exists e : entry_t do access[e].state = ACCESS_SEND endexists
  ==>
  var
    lane : 0..LANES;
    taken : array [slot_t] of boolean;
    pick : 0..SLOTS;
  begin
    lane := 0;
    for t : slot_t do
      taken[t] := slot[t].state != SLOT_FREE;
    end;

    for e : entry_t do
      if access[e].state = ACCESS_SEND & lane < LANES &
         exists t : slot_t do !taken[t] endexists then

        -- Pick the lowest free slot
        pick := SLOTS;
        for t : slot_t do
          if pick = SLOTS & !taken[t] then
            pick := t;
          end;
        end;

        -- Accept on ready
        if lane_ready(ready, lane) then
          assert !cache[pick].valid "tag given to two accesses";
          cache[pick].valid := true;
          cache[pick].op := access[e].op;
          cache[pick].owner := e;
          cache[pick].live := true;
          slot[pick].state := SLOT_BUSY;
          slot[pick].entry := e;
          access[e].state := ACCESS_WAIT;
          access[e].slot := pick;
          if DISTINCT_LANE_TAGS then
            taken[pick] := true;
          end;
        end;
        lane := lane + 1;
      end;
    end;
  end;
end;

-- Cache response
ruleset t : slot_t do
  rule "response"
    cache[t].valid
  ==>
  var
    owner : entry_t;
  begin
    assert slot[t].state != SLOT_FREE "response with nothing outstanding";

    if slot[t].state = SLOT_DROP then
      assert !cache[t].live "response of a live access dropped";
      free_slot(t);
    else
      owner := slot[t].entry;
      assert access[owner].state = ACCESS_WAIT & access[owner].slot = t
        "response to an entry that is not waiting for it";
      assert cache[t].live & cache[t].owner = owner "response reaches the wrong access";
      assert cache[t].op = access[owner].op "response of the wrong operation";
      free_access(owner);
      free_slot(t);
    end;

    clear_request(t);
  end;
end;

-- Reset shared with the cache
rule "reset"
  true
==>
begin
  for e : entry_t do
    free_access(e);
  end;
  for t : slot_t do
    free_slot(t);
    if SHARED_RESET then
      clear_request(t);
    elsif cache[t].valid then
      cache[t].live := false;
    end;
  end;
end;

-- Bookkeeping
invariant "busy slot has exactly one waiting owner"
  forall t : slot_t do
    slot[t].state = SLOT_BUSY ->
      (access[slot[t].entry].state = ACCESS_WAIT & access[slot[t].entry].slot = t)
  endforall;

invariant "waiting access holds its own slot"
  forall e : entry_t do
    access[e].state = ACCESS_WAIT ->
      (slot[access[e].slot].state = SLOT_BUSY & slot[access[e].slot].entry = e)
  endforall;

invariant "slot in use has one cache request"
  forall t : slot_t do
    (slot[t].state != SLOT_FREE) = cache[t].valid
  endforall;

invariant "store is never abandoned outside reset"
  forall t : slot_t do
    (cache[t].valid & cache[t].op = OP_STORE) -> cache[t].live
  endforall;

liveness "port drains"
  forall e : entry_t do access[e].state = ACCESS_FREE endforall &
  forall t : slot_t do !cache[t].valid endforall;

-- Reachability
cover "both lanes accepted in one cycle"
  forall t : slot_t do slot[t].state = SLOT_BUSY endforall;

cover "late response pending for a freed entry"
  exists t : slot_t do
    slot[t].state = SLOT_DROP & access[0].state = ACCESS_WAIT
  endexists;

cover "entry waits for a slot"
  forall t : slot_t do slot[t].state != SLOT_FREE endforall &
  exists e : entry_t do access[e].state = ACCESS_SEND endexists;

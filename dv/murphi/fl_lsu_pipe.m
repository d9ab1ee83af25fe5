-- LSU pipeline ordering

const
  ROB_SIZE : 3;
  LQ_SIZE : 2;
  SQ_SIZE : 2;
  SLOTS : 2;
  PIPES : 2;
  BYTES : 2;

  -- Drain forcing, scaled from 16 cycles and half of the SQ
  DRAIN_AGE : 2;
  DRAIN_OCCUPANCY : 2;

  -- Writes counted since a value was current, saturating
  STALE_MAX : 1;

  -- The byte that both shapes cover and the other hart writes
  REMOTE_BYTE : 1;

  -- Rules under check. Setting one false brings back the fault it removes.
  SAME_CYCLE_COMPARE : true;
  LOAD_ORDER_AT_ACCEPT : true;
  ACQUIRE_BEFORE_SEARCH : true;
  FENCE_BEFORE_SEARCH : true;
  DRAIN_FORCE : true;
  DRAIN_OVERLAP_ORDER : true;
  LOST_FORWARD_SEARCH : true;

type
  rob_t : 0..ROB_SIZE-1;
  rob_count_t : 0..ROB_SIZE;
  issue_t : 0..ROB_SIZE;
  csq_t : 0..SQ_SIZE-1;
  csq_count_t : 0..SQ_SIZE;
  slot_t : 0..SLOTS-1;
  lane_t : 0..PIPES-1;
  lane_count_t : 0..PIPES;
  ready_t : 0..(1 << PIPES) - 1;
  byte_t : 0..BYTES-1;
  stale_t : 0..STALE_MAX;
  age_t : 0..DRAIN_AGE+1;
  position_t : 0..ROB_SIZE-1;

  kind_t : enum { K_LOAD, K_STORE, K_AMO, K_LR, K_SC, K_FENCE };
  shape_t : enum { SHAPE_HALF, SHAPE_HIGH, SHAPE_LOW };

  -- Load: ISSUE searches, SEND asks the cache, WAIT holds a slot.
  -- Store: ISSUE until the address is known, then DONE.
  -- AMO, LR, SC: ISSUE until the address is known, SEND at the head.
  -- FENCE: SEND until it completes at the head.
  state_t : enum { M_ISSUE, M_SEND, M_WAIT, M_DONE };

  source_kind_t : enum { SRC_MEM, SRC_ROB, SRC_CSQ };
  source_t : record
    kind : source_kind_t;
    pos : position_t;
    stale : stale_t;
  end;

  entry_t : record
    kind : kind_t;
    aq : boolean;
    shape : shape_t;
    state : state_t;
    marked : boolean;
    slot : slot_t;
    sc_fail : boolean;
    src : array [byte_t] of source_t;
  end;

  committed_state_t : enum { C_WAIT, C_SENT };
  committed_t : record
    shape : shape_t;
    state : committed_state_t;
    slot : slot_t;
  end;

  queue_t : enum { Q_ROB, Q_CSQ };
  slot_state_t : enum { SLOT_FREE, SLOT_BUSY, SLOT_DROP };
  slot_entry_t : record
    state : slot_state_t;
    queue : queue_t;
    pos : position_t;
  end;

  request_kind_t : enum { REQ_NONE, REQ_DRAIN, REQ_ROB };

var
  rob : array [rob_t] of entry_t;
  rob_count : rob_count_t;
  csq : array [csq_t] of committed_t;
  csq_count : csq_count_t;
  slot : array [slot_t] of slot_entry_t;
  drain_age : age_t;
  reserved : boolean;
  reserved_shape : shape_t;

  -- Ghost: writes to each byte since the freshest value a younger load may return
  floor : array [byte_t] of stale_t;

-- Shapes and kinds

function covers(s : shape_t; b : byte_t) : boolean;
begin
  return s = SHAPE_HALF | (s = SHAPE_HIGH & b = 1) | (s = SHAPE_LOW & b = 0);
end;

function overlap(a : shape_t; b : shape_t) : boolean;
begin
  return a = SHAPE_HALF | b = SHAPE_HALF | a = b;
end;

function is_load(k : kind_t) : boolean;
begin
  return k = K_LOAD | k = K_LR;
end;

function is_store(k : kind_t) : boolean;
begin
  return k = K_STORE | k = K_AMO | k = K_SC;
end;

function is_atomic(k : kind_t) : boolean;
begin
  return k = K_AMO | k = K_LR | k = K_SC;
end;

function saturate(s : stale_t) : stale_t;
begin
  if s = STALE_MAX then
    return s;
  end;
  return s + 1;
end;

-- Clearing

procedure clear_entry(i : rob_t);
begin
  undefine rob[i];
end;

procedure clear_committed(k : csq_t);
begin
  undefine csq[k];
end;

procedure free_slot(t : slot_t);
begin
  slot[t].state := SLOT_FREE;
  undefine slot[t].queue;
  undefine slot[t].pos;
end;

procedure drop_slot(t : slot_t);
begin
  slot[t].state := SLOT_DROP;
  undefine slot[t].queue;
  undefine slot[t].pos;
end;

-- Occupancy

function load_count() : 0..ROB_SIZE;
var n : 0..ROB_SIZE;
begin
  n := 0;
  for i : rob_t do
    if i < rob_count then
      if is_load(rob[i].kind) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function store_count() : 0..ROB_SIZE + SQ_SIZE;
var n : 0..ROB_SIZE + SQ_SIZE;
begin
  n := csq_count;
  for i : rob_t do
    if i < rob_count then
      if is_store(rob[i].kind) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Ordering gates

function older_acquire(i : rob_t) : boolean;
begin
  for j : rob_t do
    if j < i then
      if is_atomic(rob[j].kind) & rob[j].aq & rob[j].state != M_DONE then
        return true;
      end;
    end;
  end;
  return false;
end;

function older_fence(i : rob_t) : boolean;
begin
  for j : rob_t do
    if j < i then
      if rob[j].kind = K_FENCE then
        return true;
      end;
    end;
  end;
  return false;
end;

function can_issue(i : rob_t) : boolean;
begin
  if i >= rob_count then
    return false;
  end;
  if rob[i].state != M_ISSUE then
    return false;
  end;
  if ACQUIRE_BEFORE_SEARCH & older_acquire(i) then
    return false;
  end;
  if FENCE_BEFORE_SEARCH & rob[i].kind = K_LOAD & older_fence(i) then
    return false;
  end;
  return true;
end;

function can_request(i : rob_t) : boolean;
begin
  return !older_acquire(i) & !older_fence(i);
end;

-- A load has passed its search once it holds forwarded bytes or a cache request
function passed(i : rob_t) : boolean;
begin
  return rob[i].kind = K_LOAD & rob[i].state != M_ISSUE;
end;

function head_waits_on_drain() : boolean;
begin
  return rob_count > 0 & csq_count > 0 &
    (rob[0].kind = K_FENCE | is_atomic(rob[0].kind));
end;

-- Memory writes

-- Count one more write on every value of byte b held by a live load
procedure write_byte(b : byte_t);
begin
  floor[b] := saturate(floor[b]);
  for i : rob_t do
    if i < rob_count then
      if rob[i].kind = K_LOAD & covers(rob[i].shape, b) then
        if !isundefined(rob[i].src[b].kind) then
          if rob[i].src[b].kind = SRC_MEM then
            rob[i].src[b].stale := saturate(rob[i].src[b].stale);
          end;
        end;
      end;
    end;
  end;
  if reserved then
    if covers(reserved_shape, b) then
      reserved := false;
      undefine reserved_shape;
    end;
  end;
end;

-- An own write leaves no older value for younger loads
procedure own_write(s : shape_t);
begin
  for b : byte_t do
    if covers(s, b) then
      write_byte(b);
      floor[b] := 0;
    end;
  end;
end;

-- Marking for replay

procedure mark_oldest(first : rob_t; s : shape_t; candidate : array [rob_t] of boolean);
var done : boolean;
begin
  done := false;
  for i : rob_t do
    if !done & i >= first & i < rob_count then
      if candidate[i] then
        if overlap(rob[i].shape, s) then
          rob[i].marked := true;
          done := true;
        end;
      end;
    end;
  end;
end;

-- Queue shifts

procedure rob_pop();
begin
  for i : rob_t do
    if i + 1 < rob_count then
      rob[i] := rob[i + 1];
      for b : byte_t do
        if !isundefined(rob[i].src[b].kind) then
          if rob[i].src[b].kind = SRC_ROB then
            if rob[i].src[b].pos = 0 then
              rob[i].src[b].kind := SRC_CSQ;
              rob[i].src[b].pos := csq_count - 1;
            else
              rob[i].src[b].pos := rob[i].src[b].pos - 1;
            end;
          end;
        end;
      end;
    end;
  end;
  clear_entry(rob_count - 1);
  rob_count := rob_count - 1;
  for t : slot_t do
    if slot[t].state = SLOT_BUSY then
      if slot[t].queue = Q_ROB then
        slot[t].pos := slot[t].pos - 1;
      end;
    end;
  end;
end;

procedure csq_remove(k : csq_t);
begin
  for j : csq_t do
    if j >= k & j + 1 < csq_count then
      csq[j] := csq[j + 1];
    end;
  end;
  clear_committed(csq_count - 1);
  csq_count := csq_count - 1;
  for t : slot_t do
    if slot[t].state = SLOT_BUSY then
      if slot[t].queue = Q_CSQ & slot[t].pos > k then
        slot[t].pos := slot[t].pos - 1;
      end;
    end;
  end;
  for i : rob_t do
    if i < rob_count then
      for b : byte_t do
        if !isundefined(rob[i].src[b].kind) then
          if rob[i].src[b].kind = SRC_CSQ then
            assert rob[i].src[b].pos != k "load forwards from a store already written";
            if rob[i].src[b].pos > k then
              rob[i].src[b].pos := rob[i].src[b].pos - 1;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Discard entries first and younger
procedure rob_kill(first : rob_t);
begin
  for t : slot_t do
    if slot[t].state = SLOT_BUSY then
      if slot[t].queue = Q_ROB & slot[t].pos >= first then
        drop_slot(t);
      end;
    end;
  end;
  for i : rob_t do
    if i >= first & i < rob_count then
      clear_entry(i);
    end;
  end;
  rob_count := first;
end;

-- Single-hart value check at commit
procedure check_load(i : rob_t);
var
  found : boolean;
  k : csq_t;
begin
  for b : byte_t do
    if covers(rob[i].shape, b) then
      found := false;
      for o : csq_t do
        if !found & o < csq_count then
          k := csq_count - 1 - o;
          if csq[k].state = C_WAIT & covers(csq[k].shape, b) then
            found := true;
            assert rob[i].src[b].kind = SRC_CSQ & rob[i].src[b].pos = k
              "load misses the youngest older store";
          end;
        end;
      end;
      if !found then
        assert rob[i].src[b].kind = SRC_MEM "load returns a written store from the queue";
        assert rob[i].src[b].stale <= floor[b] "load returns an overwritten value";
        floor[b] := rob[i].src[b].stale;
      end;
    end;
  end;
end;

startstate "reset"
begin
  undefine rob;
  rob_count := 0;
  undefine csq;
  csq_count := 0;
  for t : slot_t do
    free_slot(t);
  end;
  drain_age := 0;
  reserved := false;
  undefine reserved_shape;
  for b : byte_t do
    floor[b] := 0;
  end;
end;

-- Rename allocates in program order
ruleset kind : kind_t; shape : shape_t; aq : boolean do
  rule "allocate"
    rob_count < ROB_SIZE &
    (kind = K_AMO | (kind = K_LR) = aq) &
    (is_atomic(kind) = (shape = SHAPE_LOW)) &
    (kind != K_FENCE | shape = SHAPE_HALF) &
    (!is_load(kind) | load_count() < LQ_SIZE) &
    (!is_store(kind) | store_count() < SQ_SIZE)
  ==>
  var i : rob_t;
  begin
    i := rob_count;
    rob[i].kind := kind;
    rob[i].aq := aq;
    if kind = K_FENCE then
      rob[i].state := M_SEND;
    else
      rob[i].shape := shape;
      rob[i].state := M_ISSUE;
    end;
    if kind = K_LOAD | kind = K_LR then
      rob[i].marked := false;
    end;
    rob_count := rob_count + 1;
  end;
end;

-- Another hart writes the shared byte
rule "remote write"
  true
==>
begin
  write_byte(REMOTE_BYTE);
end;

-- Mispredict kills younger entries
ruleset first : rob_t do
  rule "kill"
    first < rob_count &
    (first > 0 | !is_atomic(rob[0].kind) | rob[0].state = M_ISSUE | rob[0].state = M_SEND)
  ==>
  begin
    rob_kill(first);
  end;
end;

-- Cache response
--
-- A response is taken between cycles, so its slot is free for the next one.
ruleset t : slot_t do
  rule "response"
    slot[t].state != SLOT_FREE
  ==>
  var i : rob_t;
  begin
    if slot[t].state = SLOT_DROP then
      free_slot(t);
    elsif slot[t].queue = Q_CSQ then
      assert csq[slot[t].pos].state = C_SENT & csq[slot[t].pos].slot = t
        "store response to the wrong entry";
      csq_remove(slot[t].pos);
      free_slot(t);
    else
      i := slot[t].pos;
      assert rob[i].state = M_WAIT & rob[i].slot = t "response to the wrong access";
      rob[i].state := M_DONE;
      undefine rob[i].slot;
      free_slot(t);
    end;
  end;
end;

-- One LSU cycle
--
-- Entries a and b (if below ROB_SIZE) are in the search stage of the two
-- pipes. Searches use the state from before the cycle, and requests are
-- accepted on lanes with ready high. The order check of a load, LR or AMO
-- accepted in the cycle runs after every search and accept of the cycle, on
-- the state that the LQ's check reads in the next cycle.
ruleset a : issue_t; b : issue_t; ready : ready_t do
  rule "cycle"
    (a = ROB_SIZE & b = ROB_SIZE) |
    (a < b & can_issue(a) & (b = ROB_SIZE | can_issue(b)))
  ==>
  var
    issued : array [rob_t] of boolean;
    accepted_now : array [rob_t] of boolean;
    forwarded : array [rob_t] of boolean;
    was_passed : array [rob_t] of boolean;
    candidate : array [rob_t] of boolean;
    taken : array [slot_t] of boolean;
    lane : lane_count_t;
    lane_kind : array [lane_t] of request_kind_t;
    lane_pos : array [lane_t] of position_t;
    wait : boolean;
    found : boolean;
    need_cache : boolean;
    pick : 0..SLOTS;
    i : rob_t;
    k : csq_t;
    load_took_lane : boolean;
    load_presented : boolean;
    drain_presented : boolean;
    oldest_wait : 0..SQ_SIZE;
    unsent_older : boolean;
    forced : boolean;
  begin
    for j : rob_t do
      issued[j] := (j = a | j = b);
      forwarded[j] := false;
      accepted_now[j] := false;
    end;

    for t : slot_t do
      taken[t] := slot[t].state != SLOT_FREE;
    end;

    -- Snapshot loads past their search
    for j : rob_t do
      was_passed[j] := false;
      if j < rob_count then
        was_passed[j] := passed(j);
      end;
    end;

    -- Search the store queue for each load in the search stage
    for j : rob_t do
      if issued[j] & rob[j].kind = K_LOAD then
        wait := false;
        need_cache := false;
        for byte : byte_t do
          if covers(rob[j].shape, byte) then
            found := false;
            for o : rob_t do
              if !found & o < j then
                i := j - 1 - o;
                if is_store(rob[i].kind) & rob[i].state != M_ISSUE &
                   !issued[i] & covers(rob[i].shape, byte) then
                  found := true;
                  if rob[i].kind = K_STORE then
                    rob[j].src[byte].kind := SRC_ROB;
                    rob[j].src[byte].pos := i;
                  elsif rob[i].state = M_SEND then
                    wait := true;
                  else
                    found := false;
                  end;
                end;
              end;
            end;
            for o : csq_t do
              if !found & o < csq_count then
                k := csq_count - 1 - o;
                if csq[k].state = C_WAIT & covers(csq[k].shape, byte) then
                  found := true;
                  rob[j].src[byte].kind := SRC_CSQ;
                  rob[j].src[byte].pos := k;
                end;
              end;
            end;
            if !found then
              need_cache := true;
            end;
          end;
        end;

        -- Wait when the forwarded bytes come from more than one store
        for byte : byte_t do
          for other : byte_t do
            if !isundefined(rob[j].src[byte].kind) & !isundefined(rob[j].src[other].kind) then
              if rob[j].src[byte].kind != SRC_MEM & rob[j].src[other].kind != SRC_MEM then
                if rob[j].src[byte].kind != rob[j].src[other].kind |
                   rob[j].src[byte].pos != rob[j].src[other].pos then
                  wait := true;
                end;
              end;
            end;
          end;
        end;

        for byte : byte_t do
          if !isundefined(rob[j].src[byte].kind) then
            if rob[j].src[byte].kind != SRC_MEM then
              forwarded[j] := true;
            end;
          end;
        end;

        if wait then
          undefine rob[j].src;
        else
          if need_cache then
            rob[j].state := M_SEND;
          else
            rob[j].state := M_DONE;
          end;

          -- Address-time load order check
          if !LOAD_ORDER_AT_ACCEPT then
            for o : rob_t do
              candidate[o] := o > j &
                (was_passed[o] | (SAME_CYCLE_COMPARE & issued[o] & rob[o].kind = K_LOAD));
            end;
            mark_oldest(j, rob[j].shape, candidate);
          end;
        end;
      end;
    end;

    -- Store addresses search younger loads
    for j : rob_t do
      if issued[j] & rob[j].kind != K_LOAD then
        if is_store(rob[j].kind) then
          for o : rob_t do
            candidate[o] := o > j &
              (was_passed[o] |
               (SAME_CYCLE_COMPARE & issued[o] & rob[o].kind = K_LOAD));
          end;
          mark_oldest(j, rob[j].shape, candidate);
        end;
        if rob[j].kind = K_STORE then
          rob[j].state := M_DONE;
        else
          rob[j].state := M_SEND;
        end;
      end;
    end;

    -- Lane choice
    lane := 0;
    for l : lane_t do
      lane_kind[l] := REQ_NONE;
    end;
    oldest_wait := SQ_SIZE;
    for o : csq_t do
      if oldest_wait = SQ_SIZE & o < csq_count then
        if csq[o].state = C_WAIT then
          oldest_wait := o;
        end;
      end;
    end;
    forced := DRAIN_FORCE & oldest_wait < SQ_SIZE &
      (drain_age >= DRAIN_AGE | store_count() >= DRAIN_OCCUPANCY | head_waits_on_drain());

    -- Force a lane for the oldest committed store
    if forced & exists t : slot_t do !taken[t] endexists then
      lane_kind[lane] := REQ_DRAIN;
      lane_pos[lane] := oldest_wait;
      lane := lane + 1;
    end;

    -- Send the atomic at the head
    if rob_count > 0 & lane < PIPES then
      if is_atomic(rob[0].kind) & rob[0].state = M_SEND & csq_count = 0 then
        lane_kind[lane] := REQ_ROB;
        lane_pos[lane] := 0;
        lane := lane + 1;
      end;
    end;

    -- Send loads oldest first
    load_took_lane := false;
    for j : rob_t do
      if j < rob_count & lane < PIPES then
        if rob[j].kind = K_LOAD & rob[j].state = M_SEND & can_request(j) then
          lane_kind[lane] := REQ_ROB;
          lane_pos[lane] := j;
          lane := lane + 1;
          load_took_lane := true;
        end;
      end;
    end;

    -- Drain takes the lanes left over
    for o : csq_t do
      if o < csq_count & lane < PIPES then
        if csq[o].state = C_WAIT & !(forced & o = oldest_wait) then
          unsent_older := false;
          for p : csq_t do
            if p < o & csq[p].state = C_WAIT then
              if !DRAIN_OVERLAP_ORDER | overlap(csq[p].shape, csq[o].shape) then
                unsent_older := true;
              end;
            end;
          end;
          if !unsent_older | !DRAIN_OVERLAP_ORDER then
            lane_kind[lane] := REQ_DRAIN;
            lane_pos[lane] := o;
            lane := lane + 1;
          end;
        end;
      end;
    end;

    -- Accept requests, lane 0 first
    drain_presented := false;
    load_presented := false;
    for l : lane_t do
      if lane_kind[l] != REQ_NONE then
        pick := SLOTS;
        for t : slot_t do
          if pick = SLOTS & !taken[t] then
            pick := t;
          end;
        end;
        if lane_kind[l] = REQ_DRAIN & pick < SLOTS & lane_pos[l] = oldest_wait then
          drain_presented := true;
        end;
        if lane_kind[l] = REQ_ROB & pick < SLOTS then
          load_presented := true;
        end;
        if pick < SLOTS & ((ready >> l) & 1) = 1 then
          taken[pick] := true;
          slot[pick].state := SLOT_BUSY;
          slot[pick].pos := lane_pos[l];

          if lane_kind[l] = REQ_DRAIN then
            k := lane_pos[l];
            slot[pick].queue := Q_CSQ;
            assert csq[k].state = C_WAIT "store written twice";
            for p : csq_t do
              if p < k then
                assert !(csq[p].state = C_WAIT & overlap(csq[p].shape, csq[k].shape))
                  "stores to one byte written out of order";
              end;
            end;
            csq[k].state := C_SENT;
            csq[k].slot := pick;
            own_write(csq[k].shape);

            -- Forwarded bytes now live in the cache
            for o : rob_t do
              if o < rob_count then
                for byte : byte_t do
                  if !isundefined(rob[o].src[byte].kind) then
                    if rob[o].src[byte].kind = SRC_CSQ & rob[o].src[byte].pos = k then
                      rob[o].src[byte].kind := SRC_MEM;
                      undefine rob[o].src[byte].pos;
                      rob[o].src[byte].stale := 0;
                    end;
                  end;
                end;
              end;
            end;
          else
            i := lane_pos[l];
            slot[pick].queue := Q_ROB;
            rob[i].slot := pick;
            rob[i].state := M_WAIT;

            -- Perform at the cache
            if rob[i].kind = K_LOAD then
              for byte : byte_t do
                if covers(rob[i].shape, byte) & isundefined(rob[i].src[byte].kind) then
                  rob[i].src[byte].kind := SRC_MEM;
                  rob[i].src[byte].stale := 0;
                end;
              end;
            elsif rob[i].kind = K_LR then
              reserved := true;
              reserved_shape := rob[i].shape;
            elsif rob[i].kind = K_SC then
              rob[i].sc_fail := !(reserved & reserved_shape = rob[i].shape);
              if !rob[i].sc_fail then
                own_write(rob[i].shape);
              end;
              reserved := false;
              undefine reserved_shape;
            else
              own_write(rob[i].shape);
            end;

            -- Read order on one address
            if rob[i].kind = K_LR | rob[i].kind = K_AMO then
              for byte : byte_t do
                if covers(rob[i].shape, byte) then
                  floor[byte] := 0;
                end;
              end;
            end;
            accepted_now[i] := true;

            -- Acquire
            if is_atomic(rob[i].kind) & rob[i].aq then
              for byte : byte_t do
                floor[byte] := 0;
              end;
            end;
          end;
        end;
      end;
    end;

    -- Order checks of the requests accepted in this cycle
    -- Loads accepted in the same cycle read the same memory and are left out.
    if LOAD_ORDER_AT_ACCEPT then
      for j : rob_t do
        if accepted_now[j] & (is_load(rob[j].kind) | rob[j].kind = K_AMO) then
          for o : rob_t do
            candidate[o] := o > j & o < rob_count & rob[o].kind = K_LOAD &
              rob[o].state != M_ISSUE & !accepted_now[o];
          end;
          mark_oldest(j, rob[j].shape, candidate);
        end;
      end;
    end;

    -- Search again a load whose forwarded bytes found no accepted request
    for j : rob_t do
      if LOST_FORWARD_SEARCH & issued[j] & forwarded[j] & rob[j].kind = K_LOAD &
         rob[j].state = M_SEND then
        rob[j].state := M_ISSUE;
        undefine rob[j].src;
      end;
    end;

    -- Drain age
    if oldest_wait < SQ_SIZE & !drain_presented & load_took_lane & load_presented then
      drain_age := drain_age + 1;
    elsif oldest_wait = SQ_SIZE | drain_presented then
      drain_age := 0;
    end;

    -- Commit the head
    if rob_count > 0 then
      i := 0;
      if rob[0].kind = K_LOAD & rob[0].state = M_DONE then
        if rob[0].marked then
          rob_kill(0);
        else
          check_load(0);
          rob_pop();
        end;
      elsif rob[0].kind = K_STORE & rob[0].state = M_DONE & csq_count < SQ_SIZE then
        csq[csq_count].shape := rob[0].shape;
        csq[csq_count].state := C_WAIT;
        csq_count := csq_count + 1;
        rob_pop();
      elsif rob[0].kind = K_FENCE & csq_count = 0 then
        for byte : byte_t do
          floor[byte] := 0;
        end;
        rob_pop();
      elsif is_atomic(rob[0].kind) & rob[0].state = M_DONE then
        if rob[0].kind = K_LR & rob[0].marked then
          rob_kill(0);
        else
          rob_pop();
        end;
      end;
    end;
  end;
end;

-- Bookkeeping
invariant "busy slot has one owner that holds it"
  forall t : slot_t do
    slot[t].state = SLOT_BUSY ->
      ((slot[t].queue = Q_ROB & slot[t].pos < rob_count &
        rob[slot[t].pos].state = M_WAIT & rob[slot[t].pos].slot = t) |
       (slot[t].queue = Q_CSQ & slot[t].pos < csq_count &
        csq[slot[t].pos].state = C_SENT & csq[slot[t].pos].slot = t))
  endforall;

invariant "waiting access holds a busy slot"
  forall i : rob_t do
    (i < rob_count & rob[i].kind != K_FENCE & rob[i].kind != K_STORE) ->
      (rob[i].state = M_WAIT ->
        (slot[rob[i].slot].state = SLOT_BUSY & slot[rob[i].slot].queue = Q_ROB &
         slot[rob[i].slot].pos = i))
  endforall;

invariant "written store holds a busy slot"
  forall k : csq_t do
    (k < csq_count & csq[k].state = C_SENT) ->
      (slot[csq[k].slot].state = SLOT_BUSY & slot[csq[k].slot].queue = Q_CSQ &
       slot[csq[k].slot].pos = k)
  endforall;

invariant "store queue within depth"
  store_count() <= SQ_SIZE;

invariant "drain is never passed over for longer than its age"
  drain_age <= DRAIN_AGE;

liveness "pipeline drains"
  rob_count = 0 & csq_count = 0 &
  forall t : slot_t do slot[t].state = SLOT_FREE endforall;

-- Reachability
cover "partial overlap forwards one byte"
  exists i : rob_t do
    i < rob_count & rob[i].kind = K_LOAD & rob[i].state = M_DONE &
    rob[i].shape = SHAPE_HALF & !isundefined(rob[i].src[0].kind) &
    !isundefined(rob[i].src[1].kind) &
    rob[i].src[0].kind = SRC_MEM & rob[i].src[1].kind != SRC_MEM
  endexists;

cover "load marked for replay"
  exists i : rob_t do
    i < rob_count & rob[i].kind = K_LOAD & rob[i].marked
  endexists;

cover "late response outstanding"
  exists t : slot_t do slot[t].state = SLOT_DROP endexists;

cover "committed store waits behind loads"
  drain_age = DRAIN_AGE;

cover "SC sent after its reservation was lost"
  rob_count > 0 & rob[0].kind = K_SC & rob[0].state = M_WAIT & rob[0].sc_fail;

cover "SC sent holding its reservation"
  rob_count > 0 & rob[0].kind = K_SC & rob[0].state = M_WAIT & !rob[0].sc_fail;

cover "load waits on an atomic"
  exists i : rob_t do
    i < rob_count & rob[i].kind = K_LOAD & rob[i].state = M_ISSUE &
    exists j : rob_t do
      j < i & (rob[j].kind = K_AMO | rob[j].kind = K_SC) & rob[j].state = M_SEND &
      overlap(rob[j].shape, rob[i].shape)
    endexists
  endexists;

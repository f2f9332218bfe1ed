-- External fetch port, keystream, fill buffers, prefetch and Q-Channel at message level

const
  LINES: 2;
  BEATS: 2;
  READS: 3;
  DEMAND_READS: 2;
  SLOTS: 1;
  LOOKUPS: 1;
  ENGINE_DEPTH: 4;

type
  Line: 0..LINES-1;
  Beat: 0..BEATS-1;
  ReadId: 0..READS-1;
  Slot: 0..SLOTS-1;
  LookupId: 0..LOOKUPS-1;
  BeatCount: 0..BEATS;
  EngineCount: 0..ENGINE_DEPTH;
  EngineIndex: 0..ENGINE_DEPTH-1;

  ReadState: enum { R_IDLE, R_PRESENTED, R_ACTIVE };
  BeatState: enum { B_EMPTY, B_CIPHER, B_ERROR, B_KILLED, B_PLAIN };
  KeyState: enum { K_NONE, K_PENDING, K_READY, K_WRONG, K_KILLED };
  SlotState: enum { S_EMPTY, S_LOADED, S_ZEROIZED };
  QState: enum { Q_RUN, Q_REQUEST, Q_STOPPED };
  LookupState: enum { L_IDLE, L_MISS, L_JOINED };

  -- one counter block in the keystream engine
  Entry: record
    position: Beat;
    line: Line;
    beat: Beat;
    key_good: boolean;
    killed: boolean;
  end;

  Read: record
    state: ReadState;
    line: Line;
    critical: Beat;
    stale: boolean;
    killed: boolean;
    received: BeatCount;
    beats: array [Beat] of BeatState;
    keys: array [Beat] of KeyState;
  end;

  Engine: record
    count: EngineCount;
    entries: array [EngineIndex] of Entry;
  end;

  Lookup: record
    state: LookupState;
    line: Line;
    beat: Beat;
    read: ReadId;
  end;

var
  reads: array [ReadId] of Read;
  engine: array [ReadId] of Engine;
  lookups: array [LookupId] of Lookup;
  cache_valid: array [Line] of boolean;
  slots: array [Slot] of SlotState;
  demand_line: Line;
  demand_seen: boolean;
  qstate: QState;

-- All lines lie in region 0 under key slot 0.
function region_of(line: Line): Slot;
begin
  return 0;
end;

function slot_of(line: Line): Slot;
begin
  return region_of(line);
end;

function is_demand(id: ReadId): boolean;
begin
  return id < DEMAND_READS;
end;

function beat_at(id: ReadId; position: Beat): Beat;
begin
  return (reads[id].critical + position) % BEATS;
end;

function position_of(id: ReadId; beat: Beat): Beat;
begin
  return (beat + BEATS - reads[id].critical) % BEATS;
end;

function on_bus(id: ReadId): boolean;
begin
  return reads[id].state = R_PRESENTED
       | (reads[id].state = R_ACTIVE & reads[id].received < BEATS);
end;

-- a read an invalidate has not covered, which lookups may join
function live_read(line: Line): boolean;
begin
  return exists id: ReadId do
    reads[id].state != R_IDLE & reads[id].line = line & !reads[id].stale
  endexists;
end;

function lookup_can_move(w: LookupId): boolean;
var line: Line;
begin
  line := lookups[w].line;
  if slots[slot_of(line)] != S_LOADED | cache_valid[line] | live_read(line) then
    return true;
  endif;
  return qstate = Q_RUN
       & exists id: ReadId do is_demand(id) & reads[id].state = R_IDLE endexists;
end;

procedure clear_read(id: ReadId);
begin
  reads[id].state := R_IDLE;
  undefine reads[id].line;
  undefine reads[id].critical;
  undefine reads[id].stale;
  undefine reads[id].killed;
  undefine reads[id].received;
  undefine reads[id].beats;
  undefine reads[id].keys;
end;

procedure present(id: ReadId; line: Line; critical: Beat);
begin
  assert reads[id].state = R_IDLE "read presented on a busy ID";
  assert qstate = Q_RUN "read presented while the Q-Channel is not running";
  assert slots[slot_of(line)] = S_LOADED "read presented under an unloaded key slot";
  reads[id].state := R_PRESENTED;
  reads[id].line := line;
  reads[id].critical := critical;
  reads[id].stale := false;
  reads[id].killed := false;
end;

-- Every beat of a killed read is dropped, the ones already decrypted included.
procedure kill_read(id: ReadId);
begin
  reads[id].killed := true;
  if reads[id].state = R_ACTIVE then
    for p: Beat do
      if reads[id].beats[p] != B_EMPTY then
        reads[id].beats[p] := B_KILLED;
        undefine reads[id].keys[p];
      else
        reads[id].keys[p] := K_KILLED;
      endif;
    endfor;
  endif;
end;

startstate
begin
  for id: ReadId do
    clear_read(id);
    engine[id].count := 0;
    undefine engine[id].entries;
  endfor;
  for w: LookupId do
    lookups[w].state := L_IDLE;
    undefine lookups[w].line;
    undefine lookups[w].beat;
    undefine lookups[w].read;
  endfor;
  for line: Line do
    cache_valid[line] := false;
  endfor;
  slots[0] := S_LOADED;
  undefine demand_line;
  demand_seen := false;
  qstate := Q_RUN;
end;

-- fetch side

-- The lookup always needs beat 1. A lookup that joins a prefetch (critical beat 0) is
-- then served off the critical beat.
ruleset w: LookupId; line: Line do
  rule "fetch needs a beat"
    lookups[w].state = L_IDLE
  ==>
  begin
    lookups[w].state := L_MISS;
    lookups[w].line := line;
    lookups[w].beat := 1;
    demand_line := line;
    demand_seen := true;
  end;
endruleset;

ruleset w: LookupId do
  rule "lookup"
    lookups[w].state = L_MISS & lookup_can_move(w)
  ==>
  var line: Line;
      found: boolean;
  begin
    line := lookups[w].line;
    found := false;

    -- key fault, hit, join a read, or issue a new one
    if slots[slot_of(line)] != S_LOADED then
      assert !cache_valid[line] "hit on a line whose key slot is not loaded";
      lookups[w].state := L_IDLE;
      undefine lookups[w].line;
      undefine lookups[w].beat;
    elsif cache_valid[line] then
      lookups[w].state := L_IDLE;
      undefine lookups[w].line;
      undefine lookups[w].beat;
    elsif live_read(line) then
      for id: ReadId do
        if !found & reads[id].state != R_IDLE & reads[id].line = line & !reads[id].stale then
          lookups[w].state := L_JOINED;
          lookups[w].read := id;
          found := true;
        endif;
      endfor;
    else
      for id: ReadId do
        if !found & is_demand(id) & reads[id].state = R_IDLE then
          present(id, line, lookups[w].beat);
          lookups[w].state := L_JOINED;
          lookups[w].read := id;
          found := true;
        endif;
      endfor;
    endif;
  end;

  rule "take the beat"
    lookups[w].state = L_JOINED
  ==>
  var id: ReadId;
      b: BeatState;
  begin
    id := lookups[w].read;
    if reads[id].state = R_IDLE | reads[id].line != lookups[w].line then
      error "lookup waits on a read that no longer holds its line";
    endif;
    if reads[id].state = R_ACTIVE then
      b := reads[id].beats[position_of(id, lookups[w].beat)];
      if b = B_KILLED then
        assert reads[id].killed "key fault from a read that was not killed";
      endif;
      if b = B_PLAIN | b = B_ERROR | b = B_KILLED then
        lookups[w].state := L_IDLE;
        undefine lookups[w].line;
        undefine lookups[w].beat;
        undefine lookups[w].read;
      endif;
    endif;
  end;
endruleset;

-- prefetcher

ruleset id: ReadId; ahead: 1..2 do
  rule "prefetch"
    !is_demand(id) & reads[id].state = R_IDLE & qstate = Q_RUN & demand_seen
    & demand_line + ahead < LINES
    & region_of(demand_line + ahead) = region_of(demand_line)
    & !cache_valid[demand_line + ahead] & !live_read(demand_line + ahead)
    & slots[slot_of(demand_line + ahead)] = S_LOADED
  ==>
  begin
    present(id, demand_line + ahead, 0);
  end;
endruleset;

-- AXI read address and data

ruleset id: ReadId do
  rule "read accepted"
    reads[id].state = R_PRESENTED
  ==>
  var line: Line;
  begin
    line := reads[id].line;
    assert engine[id].count = 0 "read issued while its ID still has keystream in the engine";
    reads[id].state := R_ACTIVE;
    reads[id].received := 0;
    for p: Beat do
      reads[id].beats[p] := B_EMPTY;
      reads[id].keys[p] := K_PENDING;
      engine[id].entries[engine[id].count].position := p;
      engine[id].entries[engine[id].count].line := line;
      engine[id].entries[engine[id].count].beat := beat_at(id, p);
      engine[id].entries[engine[id].count].key_good := slots[slot_of(line)] = S_LOADED;
      engine[id].entries[engine[id].count].killed := reads[id].killed;
      engine[id].count := engine[id].count + 1;
    endfor;
    if reads[id].killed then
      for p: Beat do
        reads[id].keys[p] := K_KILLED;
      endfor;
    endif;
  end;
endruleset;

ruleset id: ReadId; bus_error: boolean do
  rule "read data beat"
    reads[id].state = R_ACTIVE & reads[id].received < BEATS
  ==>
  var p: Beat;
  begin
    p := reads[id].received;
    assert reads[id].beats[p] = B_EMPTY "beat arrived twice";
    if reads[id].killed then
      reads[id].beats[p] := B_KILLED;
      undefine reads[id].keys[p];
    -- Only the last beat of a read can have a bus error.
    elsif bus_error & p = BEATS-1 then
      reads[id].beats[p] := B_ERROR;
      undefine reads[id].keys[p];
    else
      reads[id].beats[p] := B_CIPHER;
    endif;
    reads[id].received := reads[id].received + 1;
  end;
endruleset;

-- keystream engine

ruleset id: ReadId do
  rule "keystream out"
    engine[id].count > 0
  ==>
  var e: Entry;
  begin
    e := engine[id].entries[0];
    for i: EngineIndex do
      if i + 1 < engine[id].count then
        engine[id].entries[i] := engine[id].entries[i + 1];
      endif;
    endfor;
    engine[id].count := engine[id].count - 1;
    undefine engine[id].entries[engine[id].count];

    -- A beat that is already done keeps no key, to keep such states apart only where
    -- they differ.
    if reads[id].state = R_ACTIVE
       & (reads[id].beats[e.position] = B_EMPTY | reads[id].beats[e.position] = B_CIPHER) then
      if e.killed then
        reads[id].keys[e.position] := K_KILLED;
      elsif e.line = reads[id].line & e.beat = beat_at(id, e.position) & e.key_good then
        reads[id].keys[e.position] := K_READY;
      else
        reads[id].keys[e.position] := K_WRONG;
      endif;
    endif;
  end;

  rule "decrypt"
    reads[id].state = R_ACTIVE
    & exists p: Beat do reads[id].beats[p] = B_CIPHER & reads[id].keys[p] != K_PENDING endexists
  ==>
  begin
    for p: Beat do
      if reads[id].beats[p] = B_CIPHER & reads[id].keys[p] != K_PENDING then
        switch reads[id].keys[p]
          case K_READY:
            reads[id].beats[p] := B_PLAIN;
          case K_KILLED:
            assert reads[id].killed "live beat paired with a killed keystream entry";
            reads[id].beats[p] := B_KILLED;
          case K_WRONG:
            error "beat decrypted with the keystream of another address or key";
          else
            error "beat decrypted without a keystream entry";
        endswitch;
        undefine reads[id].keys[p];
      endif;
    endfor;
  end;

  -- The ID is reused only once its keystream has left the engine.
  rule "read complete"
    reads[id].state = R_ACTIVE & reads[id].received = BEATS
    & forall p: Beat do reads[id].beats[p] != B_CIPHER endforall
    & forall w: LookupId do !(lookups[w].state = L_JOINED & lookups[w].read = id) endforall
    & engine[id].count = 0
  ==>
  var line: Line;
      good: boolean;
  begin
    line := reads[id].line;
    good := forall p: Beat do reads[id].beats[p] = B_PLAIN endforall;
    if good & !reads[id].stale & !reads[id].killed then
      assert !cache_valid[line] "line installed by a second fill";
      assert slots[slot_of(line)] = S_LOADED "line installed under a zeroized slot";
      cache_valid[line] := true;
    endif;
    clear_read(id);
  end;
endruleset;

-- registers

-- Invalidate by line is tried on line 0 only, because the lines are alike here.
ruleset line: 0..0 do
  rule "invalidate line"
    true
  ==>
  begin
    cache_valid[line] := false;
    for id: ReadId do
      if reads[id].state != R_IDLE & reads[id].line = line then
        reads[id].stale := true;
      endif;
    endfor;
  end;
endruleset;

rule "invalidate all"
  true
==>
begin
  for line: Line do
    cache_valid[line] := false;
  endfor;
  for id: ReadId do
    if reads[id].state != R_IDLE then
      reads[id].stale := true;
    endif;
  endfor;
end;

ruleset s: Slot do
  -- A read still waiting on the address channel is killed too, so it issues killed.
  rule "zeroize"
    slots[s] != S_ZEROIZED
  ==>
  begin
    slots[s] := S_ZEROIZED;
    for id: ReadId do
      for i: EngineIndex do
        if i < engine[id].count then
          if slot_of(engine[id].entries[i].line) = s then
            engine[id].entries[i].killed := true;
          endif;
        endif;
      endfor;
      if reads[id].state != R_IDLE then
        if slot_of(reads[id].line) = s then
          kill_read(id);
        endif;
      endif;
    endfor;
    for line: Line do
      if slot_of(line) = s then
        cache_valid[line] := false;
      endif;
    endfor;
  end;
endruleset;

-- Q-Channel

rule "power controller requests quiesce"
  qstate = Q_RUN
==>
begin
  qstate := Q_REQUEST;
end;

rule "quiesce accepted"
  qstate = Q_REQUEST & forall id: ReadId do !on_bus(id) endforall
==>
begin
  qstate := Q_STOPPED;
end;

-- The exit is one step. The model has no cycles, so the exit state would only repeat
-- the stopped one.
rule "power controller ends quiesce"
  qstate = Q_STOPPED
==>
begin
  qstate := Q_RUN;
end;

-- properties

invariant "no read outstanding while stopped"
  qstate = Q_STOPPED -> forall id: ReadId do !on_bus(id) endforall;

invariant "one live read per line"
  forall a: ReadId do forall b: ReadId do
    (a != b & reads[a].state != R_IDLE & reads[b].state != R_IDLE & !reads[a].stale & !reads[b].stale)
    -> reads[a].line != reads[b].line
  endforall endforall;

invariant "a cached line has no live read"
  forall line: Line do cache_valid[line] -> !live_read(line) endforall;

invariant "no cached line under a zeroized slot"
  forall line: Line do cache_valid[line] -> slots[slot_of(line)] = S_LOADED endforall;

invariant "one read per demand ID"
  forall w: LookupId do forall v: LookupId do
    (w != v & lookups[w].state = L_JOINED & lookups[v].state = L_JOINED & lookups[w].read = lookups[v].read)
    -> lookups[w].line = lookups[v].line
  endforall endforall;

liveness "quiesce is accepted" qstate != Q_REQUEST;
liveness "the lookup is served" lookups[0].state = L_IDLE;
liveness "reads drain" forall id: ReadId do reads[id].state = R_IDLE endforall;

-- Cache lookup against fills, invalidate, LRU and lock, one rule per clock cycle

const
  LINES: 3;
  WAYS: 2;
  FILLS: 2;
  DEMAND_FILLS: 1;
  BEATS: 2;

type
  Line: 0..LINES-1;
  Way: 0..WAYS-1;
  FillId: 0..FILLS-1;
  Beat: 0..BEATS-1;
  BeatCount: 0..BEATS;

  Tag: record
    valid: boolean;
    line: Line;
    data: array [Beat] of Line;
  end;

  Fill: record
    busy: boolean;
    line: Line;
    stale: boolean;
    received: BeatCount;
    written: BeatCount;
    victim: Way;
  end;

var
  tags: array [Way] of Tag;
  fills: array [FillId] of Fill;
  lru: Way;
  locked: array [Way] of boolean;
  writing: boolean;
  invalidated: array [Line] of boolean;

function live_fill(line: Line): boolean;
begin
  return exists f: FillId do fills[f].busy & !fills[f].stale & fills[f].line = line endexists;
end;

function hit_way(line: Line): Way;
begin
  for w: Way do
    if tags[w].valid & tags[w].line = line then return w; endif;
  endfor;
  return 0;
end;

function hits(line: Line): boolean;
begin
  return exists w: Way do tags[w].valid & tags[w].line = line endexists;
end;

procedure free_fill(var fill: Fill);
begin
  fill.busy := false;
  undefine fill.line;
  undefine fill.stale;
  undefine fill.received;
  undefine fill.written;
  undefine fill.victim;
end;

startstate
begin
  for w: Way do
    tags[w].valid := false;
    undefine tags[w].line;
    undefine tags[w].data;
    locked[w] := false;
  endfor;
  for f: FillId do
    free_fill(fills[f]);
  endfor;
  lru := 0;
  writing := false;
  for line: Line do
    invalidated[line] := false;
  endfor;
end;

-- Inputs of one cycle: lookup in A, prefetch request, one beat and one register write.
-- The value one past the range means no such event. The prefetcher only ever asks for
-- the last line. The APB port takes one write at a time, so a cycle has at most one of
-- an invalidate of line 0, an invalidate of all and a lock toggle of a way.
ruleset lookup: 0..LINES; prefetch: LINES-1..LINES; beat: 0..FILLS; write: 0..2+WAYS do
  rule "cycle"
    true
  ==>
  var next_tags: array [Way] of Tag;
      next_fills: array [FillId] of Fill;
      next_lru: Way;
      next_writing: boolean;
      w: Way;
      way_found: boolean;
      allocated: boolean;
      writer_found: boolean;
      invalidate: 0..LINES+1;
      lock: 0..WAYS;
  begin
    switch write
      case 0:
        invalidate := 0;
        lock := WAYS;
      case 1:
        invalidate := LINES + 1;
        lock := WAYS;
      case 2:
        invalidate := LINES;
        lock := WAYS;
      else
        invalidate := LINES;
        lock := write - 3;
    endswitch;

    next_tags := tags;
    next_fills := fills;
    next_lru := lru;
    next_writing := writing;

    -- stage A
    if lookup < LINES then
      if hits(lookup) then
        w := hit_way(lookup);
        for b: Beat do
          assert tags[w].data[b] = lookup "hit on a way whose data belongs to another line";
        endfor;
        assert !invalidated[lookup] "hit on an invalidated line";
        next_lru := (w + 1) % WAYS;
      elsif !live_fill(lookup) then
        allocated := false;
        for f: FillId do
          if !allocated & f < DEMAND_FILLS & !fills[f].busy then
            next_fills[f].busy := true;
            next_fills[f].line := lookup;
            next_fills[f].stale := false;
            next_fills[f].received := 0;
            next_fills[f].written := 0;
            allocated := true;
          endif;
        endfor;
      endif;
    endif;

    -- prefetch
    -- A prefetch drops a line that the lookup in A misses in the same cycle, because
    -- both decisions read the same registered fill state.
    if prefetch < LINES & !fills[FILLS-1].busy & !hits(prefetch) & !live_fill(prefetch)
       & !(lookup = prefetch & !hits(lookup)) then
      next_fills[FILLS-1].busy := true;
      next_fills[FILLS-1].line := prefetch;
      next_fills[FILLS-1].stale := false;
      next_fills[FILLS-1].received := 0;
      next_fills[FILLS-1].written := 0;
    endif;

    -- read data
    if beat < FILLS then
      if fills[beat].busy & fills[beat].received < BEATS then
        next_fills[beat].received := fills[beat].received + 1;
      endif;
    endif;

    -- Drop fills that an invalidate covered, or that find both ways locked.
    for f: FillId do
      if fills[f].busy & fills[f].received = BEATS & fills[f].written = 0
         & (fills[f].stale | (locked[0] & locked[1])) then
        free_fill(next_fills[f]);
      endif;
    endfor;

    -- line write
    -- The write port is idle in a lookup cycle, because the fetch goes first. A line
    -- write, once started, finishes before another fill starts its own.
    if lookup = LINES then
      writer_found := false;
      for f: FillId do
        if !writer_found & fills[f].busy & fills[f].received = BEATS & !fills[f].stale
           & (fills[f].written > 0 | (!writing & !(locked[0] & locked[1]))) then
          writer_found := true;

          if fills[f].written = 0 then
            way_found := false;
            for v: Way do
              if !way_found & !tags[v].valid & !locked[v] then
                w := v;
                way_found := true;
              endif;
            endfor;
            if !way_found then
              if !locked[lru] then w := lru; else w := (lru + 1) % WAYS; endif;
            endif;
            next_fills[f].victim := w;
            next_writing := true;

            -- The victim stops hitting at its first write, not at the install.
            next_tags[w].valid := false;
            undefine next_tags[w].line;
          else
            w := fills[f].victim;
          endif;

          next_tags[w].data[fills[f].written] := fills[f].line;
          next_fills[f].written := fills[f].written + 1;

          if fills[f].written + 1 = BEATS then
            next_tags[w].valid := true;
            next_tags[w].line := fills[f].line;
            next_lru := (w + 1) % WAYS;
            next_writing := false;
            invalidated[fills[f].line] := false;
            free_fill(next_fills[f]);
          endif;
        endif;
      endfor;
    endif;

    -- CACHE_INV write
    -- The invalidate wins over an install in the same cycle.
    if invalidate < LINES + 2 & invalidate != LINES then
      for v: Way do
        if next_tags[v].valid & (invalidate = LINES + 1 | next_tags[v].line = invalidate) then
          next_tags[v].valid := false;
          undefine next_tags[v].line;
        endif;
      endfor;
      for f: FillId do
        if fills[f].busy & next_fills[f].busy
           & (invalidate = LINES + 1 | fills[f].line = invalidate) then
          next_fills[f].stale := true;
          if fills[f].written > 0 then
            next_writing := false;
          endif;
        endif;
      endfor;
      for line: Line do
        if invalidate = LINES + 1 | line = invalidate then
          invalidated[line] := true;
        endif;
      endfor;
    endif;

    -- CACHE_LOCK write
    if lock < WAYS then
      locked[lock] := !locked[lock];
    endif;

    tags := next_tags;
    fills := next_fills;
    lru := next_lru;
    writing := next_writing;

    -- A stale fill in mid-write gives up its way, which stays invalid.
    for f: FillId do
      if fills[f].busy then
        if fills[f].stale & fills[f].written > 0 then
          free_fill(fills[f]);
        endif;
      endif;
    endfor;
    for v: Way do
      if !tags[v].valid then
        undefine tags[v].line;
        if !exists f: FillId do fills[f].busy & fills[f].written > 0 & fills[f].victim = v endexists then
          undefine tags[v].data;
        endif;
      endif;
    endfor;
    if lru != 0 & !tags[0].valid & !tags[1].valid then
      lru := 0;
    endif;

    -- Only a fill that was in flight at the invalidate can install the line again, so
    -- the mark is dropped once no fill of the line is busy.
    for line: Line do
      if !exists f: FillId do fills[f].busy & fills[f].line = line endexists then
        invalidated[line] := false;
      endif;
    endfor;
  end;
endruleset;

invariant "one live fill per line"
  forall f: FillId do forall g: FillId do
    (f != g & fills[f].busy & fills[g].busy & !fills[f].stale & !fills[g].stale)
    -> fills[f].line != fills[g].line
  endforall endforall;

invariant "a line sits in one way"
  tags[0].valid & tags[1].valid -> tags[0].line != tags[1].line;

invariant "a cached line has no live fill"
  forall w: Way do tags[w].valid -> !live_fill(tags[w].line) endforall;

invariant "one line write at a time"
  forall f: FillId do forall g: FillId do
    (f != g & fills[f].busy & fills[g].busy) -> !(fills[f].written > 0 & fills[g].written > 0)
  endforall endforall;

invariant "a victim in mid-write does not hit"
  forall f: FillId do
    (fills[f].busy & fills[f].written > 0) -> !tags[fills[f].victim].valid
  endforall;

liveness "fills drain" forall f: FillId do !fills[f].busy endforall;

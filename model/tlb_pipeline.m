const
  -- variants that undo one decision each (all false for the design as specified)
  HOLD_READ_DATA : false;
  FORCED_FILL_FIRST : false;
  FORCE_ONLY_WHEN_FULL : false;
  NO_PIN_ENTRY : false;
  CLEAR_BEATS_FILL : false;
  NO_HELD_UPDATE : false;
  HELD_ONE_CYCLE : false;
  NO_FILL_FORWARD : false;
  NO_FILL_MERGE : false;
  NO_FILL_HOLD : false;
  NO_PIN_CLASH : false;

  ALTERNATIVE : CLEAR_BEATS_FILL | FORCE_ONLY_WHEN_FULL;

  FILL_DEPTH : 3;
  SCAN_EVERY : 4;
  INVAL_LIMIT : 2;
  PIN_WAYS_MAX : 1;

  PROGRESS_LIMIT : 12;

type
  page_t : enum { PAGE_A, PAGE_B };
  size_t : enum { SIZE_4K, SIZE_2M };
  set_t : 0..1;
  way_t : 0..1;
  scan_next_t : 0..2;

  -- software has remapped page A, so its old entry is the one an invalidation covers
  entry_t : enum { A_OLD_4K, A_NEW_4K, A_NEW_2M };

  -- page B is never filled, so its lookups are SRAM traffic that misses both probes
  input_t : enum { IN_NONE, IN_A_4K, IN_A_2M, IN_B_4K, IN_PIN_A, IN_INVAL, IN_INVAL_ALL };
  fill_input_t : enum { FILL_NONE, FILL_A_OLD_4K, FILL_A_NEW_4K, FILL_A_NEW_2M };

  op_kind_t : enum { OP_LOOKUP, OP_INVAL };

  op_t : record
    valid : boolean;
    kind : op_kind_t;
    pin : boolean;
    all : boolean;
    page : page_t;
    size : size_t;
    second : boolean;
    read_done : boolean;
    match : array [way_t] of boolean;
    data : array [way_t] of entry_t;
    fresh : boolean;
  end;

  row_t : record
    valid : array [way_t] of boolean;
    pinned : array [way_t] of boolean;
    victim : way_t;
  end;

  user_t : enum { SRAM_IDLE, SRAM_FILL, SRAM_SCAN, SRAM_SECOND_PROBE, SRAM_FIRST_PROBE };

var
  row : array [set_t] of row_t;
  tag : array [set_t] of array [way_t] of entry_t;

  -- victim stage, defined while the queue holds a head
  staged : row_t;
  held : boolean;
  held_set : set_t;
  held_row : row_t;

  pin_ok : boolean;
  pin_set : set_t;
  pin_way : way_t;

  -- one entry beyond the depth, which only the fill of a waiting PIN may take
  fill_queue : array [0..FILL_DEPTH] of entry_t;
  fill_count : 0..FILL_DEPTH+1;
  pin_fill_last : boolean;

  context_stage : op_t;
  read_stage : op_t;
  compare_stage : op_t;

  inval_entered : boolean;
  invals_issued : 0..INVAL_LIMIT;
  inval_active : boolean;
  inval_passed : boolean;
  inval_finished : boolean;
  scan_next : scan_next_t;
  scan_wait : 0..SCAN_EVERY-1;
  clear_pending : boolean;
  clear_set : set_t;
  clear_match : array [way_t] of boolean;

  stall_cycles : 0..PROGRESS_LIMIT;

function set_of(p : page_t; s : size_t) : set_t;
begin
  if (p = PAGE_A) = (s = SIZE_4K) then return 0; end;
  return 1;
end;

function page_of(e : entry_t) : page_t;
begin
  return PAGE_A;
end;

function size_of(e : entry_t) : size_t;
begin
  if e = A_NEW_2M then return SIZE_2M; end;
  return SIZE_4K;
end;

function set_of_entry(e : entry_t) : set_t;
begin
  return set_of(page_of(e), size_of(e));
end;

function other(s : size_t) : size_t;
begin
  if s = SIZE_4K then return SIZE_2M; end;
  return SIZE_4K;
end;

function fill_entry(f : fill_input_t) : entry_t;
begin
  switch f
  case FILL_A_OLD_4K: return A_OLD_4K;
  case FILL_A_NEW_4K: return A_NEW_4K;
  else return A_NEW_2M;
  end;
end;

function empty_row() : row_t;
var r : row_t;
begin
  for w : way_t do
    r.valid[w] := false;
    r.pinned[w] := false;
  end;
  r.victim := 0;
  return r;
end;

function same_row(a : row_t; b : row_t) : boolean;
begin
  return a.victim = b.victim & forall w : way_t do a.valid[w] = b.valid[w] & a.pinned[w] = b.pinned[w] end;
end;

-- lowest invalid way, else the victim bit's way, else the lowest unpinned way
function victim_way(r : row_t) : way_t;
begin
  if !r.valid[0] then return 0; end;
  if !r.valid[1] then return 1; end;
  if !r.pinned[r.victim] then return r.victim; end;
  if !r.pinned[0] then return 0; end;
  return 1;
end;

-- bits of the head's set that the write stage uses
function head_row() : row_t;
begin
  if held then
    if held_set = set_of_entry(fill_queue[0]) then return held_row; end;
  end;
  return staged;
end;

function head_matches() : boolean;
var used : row_t;
begin
  used := head_row();
  return same_row(used, row[set_of_entry(fill_queue[0])]);
end;

procedure clear_op(var o : op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure read_set(var o : op_t);
var s : set_t;
begin
  s := set_of(o.page, o.size);
  for w : way_t do
    o.match[w] := row[s].valid[w] & page_of(tag[s][w]) = o.page & size_of(tag[s][w]) = o.size;
    if o.match[w] then o.data[w] := tag[s][w]; else undefine o.data[w]; end;
  end;
  o.read_done := true;
end;

startstate begin
  for s : set_t do
    row[s] := empty_row();
    for w : way_t do
      undefine tag[s][w];
    end;
  end;
  row[0].valid[0] := true;
  tag[0][0] := A_OLD_4K;

  undefine staged;
  held := false;
  undefine held_set;
  undefine held_row;
  pin_ok := false;
  undefine pin_set;
  undefine pin_way;

  undefine fill_queue;
  fill_count := 0;
  pin_fill_last := false;

  clear_op(context_stage);
  clear_op(read_stage);
  clear_op(compare_stage);

  inval_entered := false;
  invals_issued := 0;
  inval_active := false;
  inval_passed := false;
  inval_finished := false;
  undefine scan_next;
  undefine scan_wait;
  clear_pending := false;
  undefine clear_set;
  undefine clear_match;
  stall_cycles := 0;
end;

-- a fill that finds the queue full may be the first to serve a PIN that went to the walker; two
-- such fills are two cycles apart at least, because the second PIN goes to the walker after the
-- first fill
ruleset input : input_t; fill_in : fill_input_t; pin_fill : boolean do
  rule "clock"
    ((input != IN_INVAL & input != IN_INVAL_ALL) | invals_issued < INVAL_LIMIT)
    & ((input != IN_PIN_A & input != IN_INVAL_ALL) | !inval_entered)
    & (fill_in != FILL_NONE | !pin_fill)
    & (fill_in != FILL_A_OLD_4K | !inval_entered)
    & (!pin_fill | (fill_count >= FILL_DEPTH & !pin_fill_last))
    -- an alternative sends one address invalidation and no PIN, and FORCE_ONLY_WHEN_FULL sends no
    -- lookup of page B, to stay within five minutes
    & (!ALTERNATIVE | (input != IN_INVAL_ALL & input != IN_PIN_A))
    & (!ALTERNATIVE | input != IN_INVAL | !inval_entered)
    & (!FORCE_ONLY_WHEN_FULL | input != IN_B_4K)
  ==>
  var user : user_t;
  var inval_now : boolean;
  var scan_forced : boolean;
  var fill_forced : boolean;
  var fill_hold : boolean;
  var compare_had_data : boolean;
  var answered : boolean;
  var queued_before : 0..FILL_DEPTH+1;
  var rows_before : array [set_t] of row_t;
  var head : row_t;
  var head_set : set_t;
  var fill_written : boolean;
  var fill_set : set_t;
  var fill_way : way_t;
  var fill_value : entry_t;
  var fill_row : row_t;
  var next_known : boolean;
  var next_set : set_t;
  var accepted : boolean;
  var update : boolean;
  var update_set : set_t;
  var update_row : row_t;
  var clearing : boolean;
  var clear_ways : array [way_t] of boolean;
  var clear_all : boolean;
  var hit : boolean;
  var hit_way : way_t;
  var hit_entry : entry_t;
  var ways_pinned : 0..2;
  var s : set_t;
  var scanned : boolean;
  var scan_set : set_t;
  var scan_match : array [way_t] of boolean;
  begin
    answered := false;
    fill_written := false;
    next_known := false;
    update := false;
    clearing := false;
    clear_all := false;
    scanned := false;
    queued_before := fill_count;
    rows_before := row;
    inval_now := compare_stage.valid & compare_stage.kind = OP_INVAL & !inval_active;
    compare_had_data := compare_stage.valid & compare_stage.kind = OP_LOOKUP & compare_stage.read_done;
    if fill_count > 0 then
      head_set := set_of_entry(fill_queue[0]);
      head := head_row();
    end;

    -- sram port arbitration
    scan_forced := inval_active & scan_next < 2 & scan_wait = SCAN_EVERY - 1;
    if FORCE_ONLY_WHEN_FULL then
      fill_forced := fill_count >= FILL_DEPTH;
    else
      fill_forced := fill_count >= FILL_DEPTH - 1;
    end;
    fill_forced := fill_forced & !inval_now;
    fill_hold := fill_count > 0 & compare_had_data & compare_stage.pin;
    if fill_hold then fill_hold := set_of(compare_stage.page, compare_stage.size) = head_set; end;
    user := SRAM_IDLE;
    if fill_forced & (FORCED_FILL_FIRST | !scan_forced) then
      user := SRAM_FILL;
    elsif scan_forced then
      user := SRAM_SCAN;
    elsif compare_stage.valid & compare_stage.kind = OP_LOOKUP & !compare_stage.read_done then
      user := SRAM_SECOND_PROBE;
    elsif read_stage.valid & read_stage.kind = OP_LOOKUP & !read_stage.read_done
          & !(compare_stage.valid & (compare_stage.kind = OP_INVAL | !compare_stage.read_done)) then
      user := SRAM_FIRST_PROBE;
    elsif inval_active & scan_next < 2 then
      user := SRAM_SCAN;
    elsif fill_count > 0 & !inval_now & (NO_FILL_HOLD | !fill_hold) then
      user := SRAM_FILL;
    end;
    cover "forced fill yields to the scan" fill_forced & user = SRAM_SCAN;
    fill_forced := fill_forced & user = SRAM_FILL;

    switch user
    case SRAM_FILL:
      fill_set := head_set;
      fill_way := victim_way(head);
      fill_value := fill_queue[0];
      fill_written := true;
      if fill_count >= 2 then
        next_known := true;
        next_set := set_of_entry(fill_queue[1]);
      end;
      for k : 0..FILL_DEPTH do
        if k + 1 < fill_count then fill_queue[k] := fill_queue[k + 1]; end;
      end;
      undefine fill_queue[fill_count - 1];
      fill_count := fill_count - 1;
    case SRAM_SCAN:
      scan_set := scan_next;
      for w : way_t do
        scan_match[w] := row[scan_set].valid[w] & page_of(tag[scan_set][w]) = PAGE_A;
      end;
      scanned := true;
      scan_next := scan_next + 1;
      scan_wait := 0;
    case SRAM_SECOND_PROBE:
      read_set(compare_stage);
    case SRAM_FIRST_PROBE:
      read_set(read_stage);
    else
    end;
    if inval_active & !scanned & scan_next < 2 then
      assert scan_wait < SCAN_EVERY - 1 "scan got no sram cycle in four";
      scan_wait := scan_wait + 1;
    end;

    -- scan clear of the set read in the cycle before
    if clear_pending then
      clearing := true;
      clear_ways := clear_match;
      update := true;
      update_set := clear_set;
      update_row := row[clear_set];
      for w : way_t do
        if clear_match[w] then
          update_row.valid[w] := false;
          update_row.pinned[w] := false;
        end;
      end;
      clear_pending := false;
      undefine clear_set;
      undefine clear_match;
    end;

    -- compare stage
    if compare_had_data then
      hit := false;
      s := set_of(compare_stage.page, compare_stage.size);
      for w : way_t do
        if !hit & compare_stage.match[w] & row[s].valid[w] then
          hit := true;
          hit_way := w;
          hit_entry := compare_stage.data[w];
        end;
      end;
      if hit & inval_active & page_of(hit_entry) = PAGE_A then hit := false; end;
      if hit & compare_stage.pin & fill_forced & fill_set = s & !NO_PIN_CLASH then
        -- the forced fill may take this way, so the PIN walks and is sent again
        hit := false;
      end;
      if hit then
        assert !(compare_stage.fresh & hit_entry = A_OLD_4K) "lookup behind an invalidation hit the entry it covers";
        assert !update "two row updates in one cycle";
        update := true;
        update_set := s;
        update_row := row[s];
        update_row.victim := 1 - hit_way;
        if compare_stage.pin then
          ways_pinned := 0;
          for w : way_t do
            if row[s].pinned[w] then ways_pinned := ways_pinned + 1; end;
          end;
          if row[s].pinned[hit_way] | ways_pinned < PIN_WAYS_MAX then
            update_row.pinned[hit_way] := true;
            pin_ok := true;
            pin_set := s;
            pin_way := hit_way;
          end;
        end;
        answered := true;
      elsif !compare_stage.second then
        compare_stage.second := true;
        compare_stage.size := other(compare_stage.size);
        compare_stage.read_done := false;
        undefine compare_stage.match;
        undefine compare_stage.data;
      else
        answered := true;
      end;
      if answered then clear_op(compare_stage); end;
    elsif inval_now then
      pin_ok := false;
      undefine pin_set;
      undefine pin_way;
      inval_passed := true;
      if compare_stage.all then
        clear_all := true;
        inval_finished := true;
      else
        inval_active := true;
        scan_next := 0;
        scan_wait := 0;
      end;
      undefine fill_queue;
      fill_count := 0;
      answered := true;
      clear_op(compare_stage);
    end;

    -- fill row, merged with an update of its set, in which the fill wins its own way and the
    -- victim bit
    if fill_written then
      if update & update_set = fill_set & !NO_FILL_MERGE then
        fill_row := update_row;
      else
        fill_row := head;
      end;
      fill_row.valid[fill_way] := true;
      if CLEAR_BEATS_FILL & clearing & update_set = fill_set then
        fill_row.valid[fill_way] := !clear_ways[fill_way];
      end;
      cover "fill written to a way that the scan clears"
        clearing & update_set = fill_set & clear_ways[fill_way];
      fill_row.pinned[fill_way] := false;
      fill_row.victim := 1 - fill_way;
    end;

    -- row flops and sram writes at the clock edge
    if clear_all then
      for t : set_t do
        row[t] := empty_row();
        undefine tag[t];
      end;
    else
      if update then
        row[update_set] := update_row;
        if clearing then
          for w : way_t do
            if clear_ways[w] then undefine tag[update_set][w]; end;
          end;
        end;
      end;
      if fill_written then
        row[fill_set] := fill_row;
        tag[fill_set][fill_way] := fill_value;
      end;
    end;
    if scanned then
      clear_pending := true;
      clear_set := scan_set;
      clear_match := scan_match;
    end;
    if inval_active & scan_next = 2 & !clear_pending & !scanned then
      inval_active := false;
      inval_finished := true;
      undefine scan_next;
      undefine scan_wait;
    end;

    -- stage moves
    if !compare_stage.valid & read_stage.valid & (read_stage.kind = OP_INVAL | read_stage.read_done) then
      compare_stage := read_stage;
      clear_op(read_stage);
    elsif read_stage.valid & read_stage.kind = OP_LOOKUP & read_stage.read_done & !HOLD_READ_DATA then
      -- read data that cannot move on is dropped, and the set is read again
      read_stage.read_done := false;
      undefine read_stage.match;
      undefine read_stage.data;
    end;
    if !read_stage.valid & context_stage.valid then
      read_stage := context_stage;
      clear_op(context_stage);
    end;
    if !context_stage.valid & input != IN_NONE then
      context_stage.valid := true;
      context_stage.fresh := inval_entered;
      if input = IN_INVAL | input = IN_INVAL_ALL then
        context_stage.kind := OP_INVAL;
        context_stage.all := input = IN_INVAL_ALL;
        inval_entered := true;
        if input = IN_INVAL_ALL then
          invals_issued := INVAL_LIMIT;
        else
          invals_issued := invals_issued + 1;
        end;
      else
        context_stage.kind := OP_LOOKUP;
        context_stage.pin := input = IN_PIN_A;
        context_stage.second := false;
        context_stage.read_done := false;
        if input = IN_B_4K then
          context_stage.page := PAGE_B;
        else
          context_stage.page := PAGE_A;
        end;
        if input = IN_A_2M then
          context_stage.size := SIZE_2M;
        else
          context_stage.size := SIZE_4K;
        end;
      end;
    end;

    -- walker fills, which an invalidation drops as it passes
    accepted := false;
    if fill_in != FILL_NONE & !inval_now then
      if fill_count < FILL_DEPTH | (pin_fill & !NO_PIN_ENTRY & fill_count = FILL_DEPTH) then
        fill_queue[fill_count] := fill_entry(fill_in);
        fill_count := fill_count + 1;
        accepted := true;
      else
        -- a dropped fill only costs the walk of a later miss
        assert !pin_fill "fill that serves a waiting PIN dropped";
      end;
    end;
    cover "fill dropped at a full queue" fill_in != FILL_NONE & !inval_now & !accepted;
    cover "fill of a waiting PIN takes the extra entry" accepted & fill_count = FILL_DEPTH + 1;
    pin_fill_last := pin_fill;
    if accepted & (queued_before = 0 | (fill_written & queued_before = 1)) then
      next_known := true;
      next_set := set_of_entry(fill_entry(fill_in));
    end;

    -- victim stage for the head of the next cycle
    if queued_before > 0 & !fill_written then
      if !HELD_ONE_CYCLE then staged := head; end;
    elsif next_known then
      if fill_written & next_set = fill_set & !NO_FILL_FORWARD then
        staged := fill_row;
      else
        staged := rows_before[next_set];
      end;
    end;
    if clear_all then staged := empty_row(); end;

    -- held update for the head of the next cycle, unless a fill of its set merged it
    held := update & !clear_all & !NO_HELD_UPDATE;
    if held & fill_written then held := update_set != fill_set; end;
    if held then
      held_set := update_set;
      held_row := update_row;
    else
      undefine held_set;
      undefine held_row;
    end;
    if fill_count = 0 then
      undefine staged;
      held := false;
      undefine held_set;
      undefine held_row;
    end;

    -- progress, counted in cycles without a fill, because forced fills may hold the sram for as
    -- long as the walker delivers one a cycle
    if answered | !(read_stage.valid | compare_stage.valid) then
      stall_cycles := 0;
    elsif fill_in = FILL_NONE then
      assert stall_cycles < PROGRESS_LIMIT "pipeline made no progress";
      stall_cycles := stall_cycles + 1;
    end;
  end;
end;

-- a cleared way has no tag, so a valid way without one is an entry that an invalidation removed
invariant "entry cleared by an invalidation valid again"
  forall s : set_t do forall w : way_t do row[s].valid[w] -> !isundefined(tag[s][w]) end end;

invariant "no old fill queued behind an invalidation"
  inval_passed -> forall k : 0..FILL_DEPTH do k < fill_count -> fill_queue[k] != A_OLD_4K end;

invariant "no old entry left once an invalidation has finished"
  inval_finished -> forall s : set_t do forall w : way_t do row[s].valid[w] -> tag[s][w] != A_OLD_4K end end;

invariant "victim bits differ from the row of the head set"
  fill_count > 0 -> head_matches();

invariant "PIN answered OK lost its entry"
  pin_ok -> (row[pin_set].valid[pin_way] & row[pin_set].pinned[pin_way]);

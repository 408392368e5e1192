const
  -- variants that undo one decision each (all false for the design as specified)
  HOLD_READ_DATA : false;
  FORCED_FILL_FIRST : false;
  FORCE_ONLY_WHEN_FULL : false;
  NO_PIN_ENTRY : false;
  CLEAR_BEATS_FILL : false;

  FILL_DEPTH : 3;
  SCAN_EVERY : 4;
  INVAL_LIMIT : 2;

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
  input_t : enum { IN_NONE, IN_A_4K, IN_A_2M, IN_B_4K, IN_INVAL };
  fill_input_t : enum { FILL_NONE, FILL_A_OLD_4K, FILL_A_NEW_4K, FILL_A_NEW_2M };

  op_kind_t : enum { OP_LOOKUP, OP_INVAL };

  op_t : record
    valid : boolean;
    kind : op_kind_t;
    page : page_t;
    size : size_t;
    second : boolean;
    read_done : boolean;
    match : array [way_t] of boolean;
    data : array [way_t] of entry_t;
    fresh : boolean;
  end;

  user_t : enum { SRAM_IDLE, SRAM_FILL, SRAM_SCAN, SRAM_SECOND_PROBE, SRAM_FIRST_PROBE };

var
  valid : array [set_t] of array [way_t] of boolean;
  tag : array [set_t] of array [way_t] of entry_t;
  victim : array [set_t] of way_t;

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
    o.match[w] := valid[s][w] & page_of(tag[s][w]) = o.page & size_of(tag[s][w]) = o.size;
    if o.match[w] then o.data[w] := tag[s][w]; else undefine o.data[w]; end;
  end;
  o.read_done := true;
end;

startstate begin
  for s : set_t do
    for w : way_t do
      valid[s][w] := false;
      undefine tag[s][w];
    end;
    victim[s] := 0;
  end;
  valid[0][0] := true;
  tag[0][0] := A_OLD_4K;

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
    (input != IN_INVAL | invals_issued < INVAL_LIMIT)
    & (fill_in != FILL_A_OLD_4K | !inval_entered)
    & (!pin_fill | (fill_in != FILL_NONE & fill_count >= FILL_DEPTH & !pin_fill_last))
  ==>
  var user : user_t;
  var scan_forced : boolean;
  var fill_forced : boolean;
  var compare_had_data : boolean;
  var answered : boolean;
  var fill_written : boolean;
  var conflict : boolean;
  var fill_set : set_t;
  var fill_way : way_t;
  var hit : boolean;
  var hit_entry : entry_t;
  var fill_value : entry_t;
  var s : set_t;
  var scanned : boolean;
  var scan_set : set_t;
  var scan_match : array [way_t] of boolean;
  begin
    answered := false;
    fill_written := false;
    scanned := false;
    compare_had_data := compare_stage.valid & compare_stage.kind = OP_LOOKUP & compare_stage.read_done;

    -- sram port arbitration
    scan_forced := inval_active & scan_next < 2 & scan_wait = SCAN_EVERY - 1;
    if FORCE_ONLY_WHEN_FULL then
      fill_forced := fill_count >= FILL_DEPTH;
    else
      fill_forced := fill_count >= FILL_DEPTH - 1;
    end;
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
    elsif fill_count > 0 then
      user := SRAM_FILL;
    end;

    switch user
    case SRAM_FILL:
      fill_set := set_of(page_of(fill_queue[0]), size_of(fill_queue[0]));
      if !valid[fill_set][0] then
        fill_way := 0;
      elsif !valid[fill_set][1] then
        fill_way := 1;
      else
        fill_way := victim[fill_set];
      end;
      fill_value := fill_queue[0];
      fill_written := true;
      for k : 0..FILL_DEPTH do
        if k + 1 < fill_count then fill_queue[k] := fill_queue[k + 1]; end;
      end;
      undefine fill_queue[fill_count - 1];
      fill_count := fill_count - 1;
    case SRAM_SCAN:
      scan_set := scan_next;
      for w : way_t do
        scan_match[w] := valid[scan_set][w] & page_of(tag[scan_set][w]) = PAGE_A;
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

    -- compare stage
    if compare_had_data then
      hit := false;
      s := set_of(compare_stage.page, compare_stage.size);
      for w : way_t do
        if !hit & compare_stage.match[w] & valid[s][w] then
          hit := true;
          hit_entry := compare_stage.data[w];
        end;
      end;
      if hit & inval_active & page_of(hit_entry) = PAGE_A then hit := false; end;
      if hit then
        assert !(compare_stage.fresh & hit_entry = A_OLD_4K) "lookup behind an invalidation hit the entry it covers";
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
    elsif compare_stage.valid & compare_stage.kind = OP_INVAL & !inval_active then
      inval_active := true;
      inval_passed := true;
      scan_next := 0;
      scan_wait := 0;
      undefine fill_queue;
      fill_count := 0;
      answered := true;
      clear_op(compare_stage);
    end;

    -- valid flops and sram writes at the clock edge
    conflict := clear_pending & fill_written;
    if conflict then conflict := fill_set = clear_set & clear_match[fill_way]; end;
    if clear_pending then
      for w : way_t do
        if clear_match[w] & !(conflict & w = fill_way & !CLEAR_BEATS_FILL) then
          valid[clear_set][w] := false;
          undefine tag[clear_set][w];
        end;
      end;
      clear_pending := false;
      undefine clear_set;
      undefine clear_match;
    end;
    if fill_written & !(conflict & CLEAR_BEATS_FILL) then
      valid[fill_set][fill_way] := true;
      tag[fill_set][fill_way] := fill_value;
      victim[fill_set] := 1 - fill_way;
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
      if input = IN_INVAL then
        context_stage.kind := OP_INVAL;
        inval_entered := true;
        invals_issued := invals_issued + 1;
      else
        context_stage.kind := OP_LOOKUP;
        context_stage.second := false;
        context_stage.read_done := false;
        if input = IN_A_4K | input = IN_A_2M then
          context_stage.page := PAGE_A;
        else
          context_stage.page := PAGE_B;
        end;
        if input != IN_A_2M then
          context_stage.size := SIZE_4K;
        else
          context_stage.size := SIZE_2M;
        end;
      end;
    end;

    -- walker fills
    if fill_in != FILL_NONE then
      if fill_count < FILL_DEPTH | (pin_fill & !NO_PIN_ENTRY & fill_count = FILL_DEPTH) then
        fill_queue[fill_count] := fill_entry(fill_in);
        fill_count := fill_count + 1;
      else
        -- a dropped fill only costs the walk of a later miss
        assert !pin_fill "fill that serves a waiting PIN dropped";
      end;
    end;
    pin_fill_last := pin_fill;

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

invariant "no old fill queued behind an invalidation"
  inval_passed -> forall k : 0..FILL_DEPTH do k < fill_count -> fill_queue[k] != A_OLD_4K end;

invariant "no old entry left once an invalidation has finished"
  inval_finished -> forall s : set_t do forall w : way_t do valid[s][w] -> tag[s][w] != A_OLD_4K end end;

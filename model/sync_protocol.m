const
  -- variants that undo one decision each (all false for the design as specified)
  FLIP_KEEPS_HELD : false;
  REPLAY_LOOKS_UP : false;
  COMMANDS_FIRST : false;
  MERGE_BY_PAGE : false;
  RING_RESUME_ONLY : false;
  RECORD_BEFORE_RESPONSE : false;
  NO_EARLY_PRGR : false;
  PRGR_WAITS_FULL : false;
  SYNC_IGNORES_PRQ : false;
  EARLY_STALE_CHECK : false;

  SECOND_SYNC : true;
  STALL_MODE : true;

  -- stands in for the look-ahead of eight, scaled to the ring below
  LOOKAHEAD : 1;

  TX_COUNT : 2;
  SLOT_COUNT : 2;
  ROUTER_DEPTH : 5;
  RING_DEPTH : 5;
  RESPONSE_DEPTH : 2;

  -- the page-request unit holds one credit, so it needs one request slot of its own
  PRQ : TX_COUNT;

type
  tx_t : 0..TX_COUNT-1;
  requester_t : 0..TX_COUNT;
  slot_t : 0..SLOT_COUNT-1;
  epoch_t : 0..1;
  count_t : 0..TX_COUNT;
  router_index_t : 0..ROUTER_DEPTH-1;
  router_count_t : 0..ROUTER_DEPTH;
  ring_index_t : 0..RING_DEPTH-1;
  ring_count_t : 0..RING_DEPTH;
  response_index_t : 0..RESPONSE_DEPTH-1;
  response_count_t : 0..RESPONSE_DEPTH;
  last_t : 0..1;

  page_t : enum { PAGE_P, PAGE_Q };
  access_t : enum { ACCESS_READ, ACCESS_WRITE };
  axi_id_t : 0..1;

  -- page P maps the old frame until software remaps it to the new one
  translation_t : enum { OLD_RW, NEW_RW, NEW_RO, Q_RW };

  -- the new device context points at new tables, in which page P maps the new frame
  -- CONTEXT_PRE is the old context with page requests enabled
  context_t : enum { CONTEXT_OLD, CONTEXT_NEW, CONTEXT_PRE };

  tx_phase_t : enum {
    TX_IDLE,
    TX_MISS,
    TX_WAITER,
    TX_HELD,
    TX_LOOKUP,
    TX_ISSUED,
    TX_STALLED,
    TX_FAULTED,
    TX_HINTED,
    TX_PAGE_WAIT,
    TX_DONE
  };

  transaction_t : record
    phase : tx_phase_t;
    page : page_t;
    access : access_t;
    axi_id : axi_id_t;
    dependent : boolean;
    leader : tx_t;
    held : translation_t;
    held_epoch : epoch_t;
    bound_epoch : epoch_t;
    may_fault : boolean;
    responses : 0..2;
  end;

  location_t : enum {
    AT_NONE,
    AT_ARBITER,
    AT_CONTEXT,
    AT_PARKED,
    AT_ATTACHED,
    AT_REPLAY,
    AT_REPLAY_WALK,
    AT_TLB,
    AT_WALK_QUEUE,
    AT_WALK,
    AT_WALK_RESPONSE,
    AT_ROUTER
  };

  answer_t : enum { ANSWER_TRANSLATION, ANSWER_STALL, ANSWER_TERMINATE, ANSWER_HINT };

  request_t : record
    location : location_t;
    stale : boolean;
    context : context_t;
    slot : slot_t;
    answer : answer_t;
    translation : translation_t;
  end;

  stage_op_t : enum { OP_REQUEST, OP_INVAL };

  stage_t : record
    valid : boolean;
    op : stage_op_t;
    by_context : boolean;
    tx : requester_t;
    direct : boolean;
  end;

  walk_t : record
    active : boolean;
    context : context_t;
    page : page_t;
    access : access_t;
    read_done : boolean;
    answer : answer_t;
    translation : translation_t;
  end;

  item_kind_t : enum { ITEM_RESPONSE, ITEM_INVAL, ITEM_INVAL_CONTEXT, ITEM_FLIP, ITEM_RESUME, ITEM_PAGE_REQUEST };

  item_t : record
    kind : item_kind_t;
    tx : tx_t;
  end;

  command_kind_t : enum { CMD_INVAL, CMD_SYNC, CMD_RESUME, CMD_PRGR };

  command_t : record
    kind : command_kind_t;
    by_context : boolean;
    tx : tx_t;
    done_early : boolean;
  end;

  sync_step_t : enum { SYNC_NONE, SYNC_INVALS, SYNC_STALE, SYNC_FLIP, SYNC_REPORT, SYNC_COMPLETE };

  software_t : enum { SW_START, SW_REMAPPED, SW_SWITCHED, SW_PRE_CLEARED, SW_COMMANDS_WRITTEN };

  mode_t : enum { MODE_TRANSLATION, MODE_STREAM, MODE_PAGE_REQUEST, MODE_DEVICE_RESET };

  device_t : enum { DEVICE_IDLE, DEVICE_ASKING, DEVICE_WAITING, DEVICE_RESET };

  response_code_t : enum { CODE_SUCCESS, CODE_INVALID, CODE_FAILURE };

  record_state_t : enum { RECORD_NONE, RECORD_QUEUED, RECORD_ISSUED };

  -- the ring has one slot, which may start with a record of another device
  ring_slot_t : enum { SLOT_FREE, SLOT_OTHER, SLOT_LAST0, SLOT_LAST1 };

  ring_setup_t : enum { RING_FREE, RING_FULL, RING_OFF };

  handler_t : enum { HANDLER_IDLE, HANDLER_RESUME };

var
  -- memory
  pte_p : translation_t;
  q_mapped : boolean;
  context_memory : context_t;
  software : software_t;

  -- port
  tx : array [tx_t] of transaction_t;
  micro_tlb : array [translation_t] of boolean;
  epoch : epoch_t;
  outstanding : array [epoch_t] of count_t;
  flip_report_pending : boolean;

  -- central path
  request : array [requester_t] of request_t;
  context_valid : boolean;
  context_cached : context_t;
  directory_walk_active : boolean;
  directory_walk_read : boolean;
  directory_walk_context : context_t;
  directory_walk_killed : boolean;
  replay_turn : boolean;
  context_stage : stage_t;
  tlb_stage : stage_t;
  main_tlb : array [translation_t] of boolean;
  fill_pending : array [translation_t] of boolean;
  walk : array [slot_t] of walk_t;

  router : array [router_index_t] of item_t;
  router_count : router_count_t;

  -- command and fault queues
  ring : array [ring_index_t] of command_t;
  ring_head : ring_count_t;
  ring_tail : ring_count_t;
  inval_waiting : boolean;
  inval_by_context : boolean;
  inval_active : boolean;
  sync_step : sync_step_t;
  flip_reported : boolean;
  record_reserved : boolean;
  record_visible : boolean;
  record_tx : tx_t;
  handler : handler_t;
  handler_tx : tx_t;

  -- commands wait at the context stage for ever once the stream is on
  mode : mode_t;
  stream_on : boolean;

  -- device page requests and responses
  device : device_t;
  device_sent_first : boolean;

  -- page-request unit and its ring
  prq_buffer_valid : boolean;
  prq_buffer_last : last_t;
  prq_central_last : last_t;
  prq_reserved : boolean;
  prq_record : record_state_t;
  prq_record_last : last_t;
  prq_record_stale : boolean;
  responses : array [response_index_t] of response_code_t;
  response_count : response_count_t;
  ring_enabled : boolean;
  ring_write_error : boolean;
  ring_slot : ring_slot_t;
  prgr_full : boolean;

  -- checker
  inval_executed : boolean;
  covering_sync_done : boolean;
  disabling_sync_done : boolean;
  page_request_open : array [last_t] of boolean;

function page_of(t : translation_t) : page_t;
begin
  if t = Q_RW then return PAGE_Q; end;
  return PAGE_P;
end;

function writable(t : translation_t) : boolean;
begin
  return t != NEW_RO;
end;

function permits(t : translation_t; a : access_t) : boolean;
begin
  return a = ACCESS_READ | writable(t);
end;

function pte_denies(p : page_t; a : access_t) : boolean;
begin
  if p = PAGE_Q then return !q_mapped; end;
  return !permits(pte_p, a);
end;

procedure router_push(k : item_kind_t; t : tx_t);
begin
  assert router_count < ROUTER_DEPTH "router overflow";
  router[router_count].kind := k;
  router[router_count].tx := t;
  router_count := router_count + 1;
end;

procedure clear_request(t : requester_t);
begin
  undefine request[t];
  request[t].location := AT_NONE;
end;

function is_earlier_same_order(j : tx_t; i : tx_t) : boolean;
begin
  if j >= i then return false; end;
  if tx[j].phase = TX_IDLE then return false; end;
  if tx[j].phase = TX_DONE then return false; end;
  if tx[i].access = ACCESS_WRITE & tx[j].access = ACCESS_WRITE then return true; end;
  return tx[i].access = ACCESS_READ & tx[j].access = ACCESS_READ & tx[i].axi_id = tx[j].axi_id;
end;

-- head of ID order, and for writes head of AW order
function at_head(i : tx_t) : boolean;
begin
  for j : tx_t do
    if is_earlier_same_order(j, i) & tx[j].phase != TX_ISSUED then return false; end;
  end;
  return true;
end;

function earlier_all_answered(i : tx_t) : boolean;
begin
  for j : tx_t do
    if is_earlier_same_order(j, i) then
      if tx[i].access = ACCESS_READ | tx[i].axi_id = tx[j].axi_id then return false; end;
    end;
  end;
  return true;
end;

-- a copy engine writes data that its earlier read returned
function write_data_ready(i : tx_t) : boolean;
begin
  if tx[i].access = ACCESS_READ | !tx[i].dependent then return true; end;
  return tx[0].phase = TX_DONE;
end;

procedure bind(i : tx_t);
begin
  if FLIP_KEEPS_HELD & tx[i].held_epoch != epoch then
    tx[i].phase := TX_LOOKUP;
    undefine tx[i].held;
    undefine tx[i].held_epoch;
  else
    assert !(covering_sync_done & tx[i].held = OLD_RW) "old frame used after its SYNC completed";
    assert permits(tx[i].held, tx[i].access) "write issued through a read-only translation";
    tx[i].phase := TX_ISSUED;
    tx[i].bound_epoch := epoch;
    undefine tx[i].held_epoch;
    outstanding[epoch] := outstanding[epoch] + 1;
  end;
end;

-- a transaction that reaches the head of order with a translation binds at once
procedure advance_heads();
begin
  for i : tx_t do
    if tx[i].phase = TX_HELD then
      if at_head(i) then bind(i); end;
    end;
  end;
end;

procedure hold(i : tx_t; t : translation_t);
begin
  tx[i].phase := TX_HELD;
  tx[i].held := t;
  tx[i].held_epoch := epoch;
  undefine tx[i].leader;
  advance_heads();
end;

procedure send_request(i : tx_t);
begin
  tx[i].phase := TX_MISS;
  undefine tx[i].leader;
  undefine tx[i].held;
  undefine tx[i].held_epoch;
  request[i].location := AT_ARBITER;
  request[i].stale := false;
end;

-- micro-TLB miss, or no hit that permits the access
procedure miss(i : tx_t);
var joined : boolean;
begin
  joined := false;
  for j : tx_t do
    if !joined & j != i & tx[j].phase = TX_MISS & tx[j].page = tx[i].page then
      tx[i].phase := TX_WAITER;
      tx[i].leader := j;
      undefine tx[i].held;
      undefine tx[i].held_epoch;
      joined := true;
    end;
  end;
  if !joined then send_request(i); end;
end;

-- the lowest matching entry that permits the access wins
procedure lookup(i : tx_t);
var hit : boolean;
begin
  hit := false;
  for t : translation_t do
    if !hit & micro_tlb[t] & page_of(t) = tx[i].page & permits(t, tx[i].access) then
      hit := true;
      hold(i, t);
    end;
  end;
  if !hit then miss(i); end;
end;

procedure deliver_fault(i : tx_t; a : answer_t);
begin
  assert tx[i].may_fault "fault reported for an access that the page table allowed";
  undefine tx[i].leader;
  undefine tx[i].held;
  undefine tx[i].held_epoch;
  if a = ANSWER_STALL then
    tx[i].phase := TX_STALLED;
  elsif a = ANSWER_HINT then
    tx[i].phase := TX_HINTED;
  else
    tx[i].phase := TX_FAULTED;
  end;
end;

-- a waiter takes the answer of the entry it waits on
procedure answer_waiters(leader : tx_t; a : answer_t; t : translation_t);
begin
  for j : tx_t do
    if tx[j].phase = TX_WAITER then
      if tx[j].leader = leader then
        if a = ANSWER_TRANSLATION & permits(t, tx[j].access) then
          hold(j, t);
        elsif MERGE_BY_PAGE then
          if a = ANSWER_TRANSLATION then
            hold(j, t);
          else
            deliver_fault(j, ANSWER_TERMINATE);
          end;
        else
          send_request(j);
        end;
      end;
    end;
  end;
end;

function stale_in_central_path() : boolean;
begin
  for i : requester_t do
    if request[i].location != AT_NONE & request[i].location != AT_ARBITER & request[i].location != AT_ROUTER then
      if request[i].stale then return true; end;
    end;
  end;
  return false;
end;

function replay_waiting() : boolean;
begin
  for i : requester_t do
    if request[i].location = AT_REPLAY | request[i].location = AT_REPLAY_WALK then return true; end;
  end;
  return false;
end;

-- a request between its first context lookup and the main-TLB stage
function context_miss_pending() : boolean;
begin
  for i : requester_t do
    switch request[i].location
    case AT_CONTEXT, AT_PARKED, AT_ATTACHED, AT_REPLAY, AT_REPLAY_WALK:
      return true;
    else
    end;
  end;
  return false;
end;

function slot_stale(s : slot_t) : boolean;
begin
  for i : tx_t do
    if request[i].location = AT_WALK then
      if request[i].slot = s & request[i].stale then return true; end;
    end;
  end;
  return false;
end;

function frame_old_in_flight() : boolean;
begin
  for i : tx_t do
    if tx[i].phase = TX_ISSUED then
      if tx[i].held = OLD_RW then return true; end;
    end;
  end;
  return false;
end;

-- a device under reset sends nothing and takes no page response
function finished() : boolean;
begin
  for i : tx_t do
    if tx[i].phase != TX_DONE & mode != MODE_DEVICE_RESET then return false; end;
  end;
  for l : last_t do
    if page_request_open[l] then return false; end;
  end;
  return software = SW_COMMANDS_WRITTEN & ring_head = ring_tail & sync_step = SYNC_NONE
         & router_count = 0 & handler = HANDLER_IDLE & !record_reserved & !inval_waiting & !inval_active
         & (device = DEVICE_IDLE | device = DEVICE_RESET) & (response_count = 0 | device = DEVICE_RESET)
         & ring_slot = SLOT_FREE;
end;

function pre_of(c : context_t) : boolean;
begin
  return c = CONTEXT_PRE;
end;

function prq_stale() : boolean;
begin
  return prq_record != RECORD_NONE & prq_record_stale;
end;

function response_room() : boolean;
begin
  return response_count + (prq_reserved ? 1 : 0) < RESPONSE_DEPTH;
end;

procedure response_push(c : response_code_t);
begin
  assert response_count < RESPONSE_DEPTH "page response buffer overflow";
  responses[response_count] := c;
  response_count := response_count + 1;
end;

-- recorded, answered or dropped
procedure page_request_ends(l : last_t);
begin
  assert page_request_open[l] "page request ended twice";
  page_request_open[l] := false;
end;

-- the answer takes the entry reserved for the request, and a request with last=0 is dropped instead
procedure answer_automatically(l : last_t; c : response_code_t);
begin
  assert prq_reserved "automatic answer without a reservation";
  if l = 1 then response_push(c); end;
  prq_reserved := false;
  page_request_ends(l);
end;

procedure prgr_execute();
begin
  if response_room() then
    response_push(CODE_SUCCESS);
  else
    assert !PRGR_WAITS_FULL "PRGR executed with the response buffer full";
    prgr_full := true;
  end;
end;

procedure ring_append(k : command_kind_t; c : boolean; t : tx_t);
begin
  assert ring_tail < RING_DEPTH "ring overflow";
  ring[ring_tail].kind := k;
  if k = CMD_INVAL then
    ring[ring_tail].by_context := c;
  else
    undefine ring[ring_tail].by_context;
  end;
  if k = CMD_RESUME then
    ring[ring_tail].tx := t;
  else
    undefine ring[ring_tail].tx;
  end;
  ring[ring_tail].done_early := false;
  ring_tail := ring_tail + 1;
end;

procedure initialise(q : boolean; m : mode_t; r : ring_setup_t);
begin
  pte_p := OLD_RW;
  q_mapped := q;
  if m = MODE_TRANSLATION | m = MODE_STREAM then
    context_memory := CONTEXT_OLD;
  else
    context_memory := CONTEXT_PRE;
  end;
  software := SW_START;

  for i : tx_t do
    undefine tx[i];
    tx[i].phase := TX_IDLE;
  end;
  for i : requester_t do
    clear_request(i);
  end;
  for t : translation_t do
    micro_tlb[t] := (t = OLD_RW);
    main_tlb[t] := (t = OLD_RW);
    fill_pending[t] := false;
  end;
  epoch := 0;
  outstanding[0] := 0;
  outstanding[1] := 0;
  flip_report_pending := false;

  context_valid := false;
  undefine context_cached;
  directory_walk_active := false;
  undefine directory_walk_read;
  undefine directory_walk_context;
  undefine directory_walk_killed;
  replay_turn := false;
  undefine context_stage;
  context_stage.valid := false;
  undefine tlb_stage;
  tlb_stage.valid := false;
  for s : slot_t do
    undefine walk[s];
    walk[s].active := false;
  end;
  undefine router;
  router_count := 0;

  undefine ring;
  ring_head := 0;
  ring_tail := 0;
  inval_waiting := false;
  undefine inval_by_context;
  inval_active := false;
  sync_step := SYNC_NONE;
  flip_reported := false;
  record_reserved := false;
  record_visible := false;
  undefine record_tx;
  handler := HANDLER_IDLE;
  undefine handler_tx;

  mode := m;
  stream_on := false;

  device := DEVICE_IDLE;
  device_sent_first := false;
  prq_buffer_valid := false;
  undefine prq_buffer_last;
  undefine prq_central_last;
  prq_reserved := false;
  prq_record := RECORD_NONE;
  undefine prq_record_last;
  undefine prq_record_stale;
  undefine responses;
  response_count := 0;
  ring_enabled := r != RING_OFF;
  ring_write_error := false;
  if r = RING_FULL then
    ring_slot := SLOT_OTHER;
  else
    ring_slot := SLOT_FREE;
  end;
  prgr_full := false;

  inval_executed := false;
  covering_sync_done := false;
  disabling_sync_done := false;
  for l : last_t do
    page_request_open[l] := false;
  end;
end;

ruleset q : boolean; stream : boolean do
startstate "page P cached, page Q mapped or not, invalidation stream or not"
begin
  initialise(q, (stream ? MODE_STREAM : MODE_TRANSLATION), RING_OFF);
end;
end;

ruleset r : ring_setup_t do
startstate "page requests enabled, page Q unmapped, ring free, full or off"
begin
  initialise(false, MODE_PAGE_REQUEST, r);
end;
end;

startstate "device under reset with two page responses buffered, PRGR in the ring"
begin
  initialise(false, MODE_DEVICE_RESET, RING_FREE);
  device := DEVICE_RESET;
  response_push(CODE_SUCCESS);
  response_push(CODE_SUCCESS);
  ring_append(CMD_PRGR, false, 0);
end;

-- software

ruleset t : translation_t do
  rule "software remaps page P"
    software = SW_START & mode != MODE_STREAM & (t = NEW_RW | (t = NEW_RO & mode = MODE_TRANSLATION))
  ==>
  begin
    pte_p := t;
    software := SW_REMAPPED;
    for i : tx_t do
      if tx[i].phase != TX_IDLE & tx[i].phase != TX_DONE then
        if pte_denies(tx[i].page, tx[i].access) then tx[i].may_fault := true; end;
      end;
    end;
  end;
end;

rule "software switches the device context to new tables"
  software = SW_START & mode = MODE_TRANSLATION
==>
begin
  context_memory := CONTEXT_NEW;
  software := SW_SWITCHED;
end;

rule "software clears PRE in the device context"
  software = SW_START & mode = MODE_PAGE_REQUEST
==>
begin
  context_memory := CONTEXT_OLD;
  software := SW_PRE_CLEARED;
end;

-- an address invalidation of page P, or one of the whole context
-- a PRGR behind a second SYNC can never run early, so page-request runs write one SYNC
ruleset c : boolean do
  rule "software writes INVAL and SYNC"
    software = SW_REMAPPED | ((software = SW_SWITCHED | software = SW_PRE_CLEARED) & c)
  ==>
  begin
    ring_append(CMD_INVAL, c, 0);
    ring_append(CMD_SYNC, false, 0);
    if SECOND_SYNC & mode = MODE_TRANSLATION then ring_append(CMD_SYNC, false, 0); end;
    software := SW_COMMANDS_WRITTEN;
  end;
end;

rule "fault handler reads the record"
  record_visible & handler = HANDLER_IDLE
==>
begin
  handler := HANDLER_RESUME;
  handler_tx := record_tx;
  record_visible := false;
  record_reserved := false;
  undefine record_tx;
end;

rule "fault handler writes RESUME to the register"
  handler = HANDLER_RESUME & !RING_RESUME_ONLY & router_count < ROUTER_DEPTH
==>
begin
  router_push(ITEM_RESUME, handler_tx);
  handler := HANDLER_IDLE;
  undefine handler_tx;
end;

rule "fault handler writes RESUME to the ring"
  handler = HANDLER_RESUME & RING_RESUME_ONLY & ring_tail < RING_DEPTH
==>
begin
  ring_append(CMD_RESUME, false, handler_tx);
  handler := HANDLER_IDLE;
  undefine handler_tx;
end;

-- the page-request handler maps page Q and answers the group of a last request
rule "page-request handler reads the record"
  ring_slot != SLOT_FREE
==>
begin
  if ring_slot = SLOT_LAST1 then
    q_mapped := true;
    ring_append(CMD_PRGR, false, 0);
  end;
  ring_slot := SLOT_FREE;
end;

rule "software disables the page-request ring"
  mode = MODE_PAGE_REQUEST & ring_enabled
==>
begin
  ring_enabled := false;
  if prq_record = RECORD_QUEUED then
    answer_automatically(prq_record_last, CODE_FAILURE);
    prq_record := RECORD_NONE;
    undefine prq_record_last;
    undefine prq_record_stale;
  end;
end;

rule "invalidation stream starts"
  mode = MODE_STREAM & !stream_on & !inval_waiting
==>
begin
  stream_on := true;
  inval_waiting := true;
  inval_by_context := true;
end;

-- upstream master

ruleset p : page_t; a : access_t; id : axi_id_t; d : boolean do
  rule "transaction arrives"
    exists i : tx_t do tx[i].phase = TX_IDLE end
    & (d -> (a = ACCESS_WRITE & tx[0].phase != TX_IDLE & tx[0].access = ACCESS_READ))
    & (mode = MODE_STREAM -> a = ACCESS_READ)
    & mode != MODE_DEVICE_RESET
    & (mode = MODE_PAGE_REQUEST
       -> (tx[0].phase = TX_IDLE
           -> (p = PAGE_Q & a = ACCESS_READ & id = 0 & !d))
          & (tx[0].phase != TX_IDLE
           -> (p = PAGE_P & a = ACCESS_WRITE & id = 1 & d)))
  ==>
  var i : tx_t;
  begin
    if tx[0].phase = TX_IDLE then i := 0; else i := 1; end;
    tx[i].page := p;
    tx[i].access := a;
    tx[i].axi_id := id;
    tx[i].dependent := d;
    tx[i].may_fault := pte_denies(p, a);
    tx[i].responses := 0;
    undefine tx[i].bound_epoch;
    undefine tx[i].leader;
    undefine tx[i].held;
    undefine tx[i].held_epoch;
    lookup(i);
  end;
end;

-- port lookup, binding and downstream

ruleset i : tx_t do
  rule "transaction looked up again"
    tx[i].phase = TX_LOOKUP
  ==>
  begin
    lookup(i);
  end;

  rule "downstream response"
    tx[i].phase = TX_ISSUED & earlier_all_answered(i) & write_data_ready(i)
  ==>
  begin
    outstanding[tx[i].bound_epoch] := outstanding[tx[i].bound_epoch] - 1;
    tx[i].responses := tx[i].responses + 1;
    assert tx[i].responses = 1 "second response to one transaction";
    tx[i].phase := TX_DONE;
    undefine tx[i].held;
    undefine tx[i].bound_epoch;
    undefine tx[i].page;
    undefine tx[i].axi_id;
    undefine tx[i].may_fault;
    undefine tx[i].dependent;
    advance_heads();
  end;

  -- after the hint the device keeps the read and asks for its page
  rule "local error response with the page-request hint"
    tx[i].phase = TX_HINTED & earlier_all_answered(i)
  ==>
  begin
    tx[i].responses := tx[i].responses + 1;
    assert tx[i].responses = 1 "second response to one transaction";
    assert device = DEVICE_IDLE "hint while the device waits for a page response";
    tx[i].phase := TX_PAGE_WAIT;
    device := DEVICE_ASKING;
    advance_heads();
  end;

  rule "local error response"
    tx[i].phase = TX_FAULTED & earlier_all_answered(i) & write_data_ready(i)
  ==>
  begin
    tx[i].responses := tx[i].responses + 1;
    assert tx[i].responses = 1 "second response to one transaction";
    tx[i].phase := TX_DONE;
    undefine tx[i].page;
    undefine tx[i].axi_id;
    undefine tx[i].may_fault;
    undefine tx[i].dependent;
    advance_heads();
  end;
end;

rule "port reports the previous epoch drained"
  flip_report_pending & outstanding[1 - epoch] = 0
==>
begin
  if sync_step != SYNC_REPORT | flip_reported then
    error "flip report that no SYNC waits for";
  end;
  flip_reported := true;
  flip_report_pending := false;
end;

-- device page requests

-- a group is one request with last=1, or one with last=0 followed by it
ruleset l : last_t do
  rule "device sends a page request"
    device = DEVICE_ASKING & !prq_buffer_valid & (l = 0 -> !device_sent_first)
  ==>
  begin
    assert !page_request_open[l] "page request sent while the last of its kind is open";
    page_request_open[l] := true;
    prq_buffer_valid := true;
    prq_buffer_last := l;
    if l = 1 then
      device := DEVICE_WAITING;
      device_sent_first := false;
    else
      device_sent_first := true;
    end;
  end;
end;

-- success retries the read, and any other code ends the copy with an error
rule "device takes a page response"
  response_count > 0 & device != DEVICE_RESET
==>
var c : response_code_t;
begin
  c := responses[0];
  for k : response_index_t do
    if k + 1 < response_count then responses[k] := responses[k + 1]; end;
  end;
  undefine responses[response_count - 1];
  response_count := response_count - 1;

  if device != DEVICE_WAITING | tx[0].phase != TX_PAGE_WAIT then
    error "page response that the device does not wait for";
  end;
  device := DEVICE_IDLE;
  if c = CODE_SUCCESS then
    tx[0].responses := 0;
    tx[0].may_fault := pte_denies(tx[0].page, tx[0].access);
    lookup(0);
  else
    tx[0].phase := TX_DONE;
    undefine tx[0].page;
    undefine tx[0].axi_id;
    undefine tx[0].may_fault;
    undefine tx[0].dependent;
    advance_heads();
  end;
end;

-- page-request unit

-- the request takes the unit's credit and reserves an entry of the response buffer for its automatic answer
rule "page request taken into the central path"
  prq_buffer_valid & request[PRQ].location = AT_NONE & !prq_reserved & response_room()
==>
begin
  request[PRQ].location := AT_ARBITER;
  request[PRQ].stale := false;
  prq_central_last := prq_buffer_last;
  prq_reserved := true;
  prq_buffer_valid := false;
  undefine prq_buffer_last;
end;

rule "record write issued"
  prq_record = RECORD_QUEUED
==>
begin
  prq_record := RECORD_ISSUED;
end;

-- the tail moves only on OKAY while the ring is enabled and has no write error
ruleset okay : boolean do
  rule "record write acknowledged"
    prq_record = RECORD_ISSUED
  ==>
  begin
    if !okay then
      ring_write_error := true;
      answer_automatically(prq_record_last, CODE_FAILURE);
    elsif !ring_enabled | ring_write_error then
      answer_automatically(prq_record_last, CODE_FAILURE);
    else
      assert !disabling_sync_done "record of a device after the SYNC that disabled its page requests";
      assert ring_slot = SLOT_FREE "record written over one that software has not read";
      ring_slot := (prq_record_last = 1 ? SLOT_LAST1 : SLOT_LAST0);
      prq_reserved := false;
      page_request_ends(prq_record_last);
    end;
    prq_record := RECORD_NONE;
    undefine prq_record_last;
    undefine prq_record_stale;
  end;
end;

-- port response stream

rule "port takes the router head"
  router_count > 0
==>
var item : item_t;
var i : tx_t;
var r : request_t;
begin
  item := router[0];
  for k : router_index_t do
    if k + 1 < router_count then router[k] := router[k + 1]; end;
  end;
  undefine router[router_count - 1];
  router_count := router_count - 1;

  switch item.kind
  case ITEM_RESPONSE:
    i := item.tx;
    if tx[i].phase != TX_MISS | request[i].location != AT_ROUTER then
      error "response that no transaction waits for";
    end;
    r := request[i];
    clear_request(i);
    if r.answer = ANSWER_TRANSLATION then
      if !r.stale then micro_tlb[r.translation] := true; end;
      if permits(r.translation, tx[i].access) then
        hold(i, r.translation);
      else
        error "translation answer that does not permit its own access";
      end;
    else
      deliver_fault(i, r.answer);
    end;
    if r.answer = ANSWER_TRANSLATION then
      answer_waiters(i, r.answer, r.translation);
    else
      answer_waiters(i, r.answer, Q_RW);
    end;

  case ITEM_PAGE_REQUEST:
    r := request[PRQ];
    if r.location != AT_ROUTER then error "page-request outcome without a page request"; end;
    clear_request(PRQ);
    if !pre_of(r.context) then
      answer_automatically(prq_central_last, CODE_INVALID);
    elsif !ring_enabled | ring_write_error then
      answer_automatically(prq_central_last, CODE_FAILURE);
    elsif ring_slot != SLOT_FREE | prq_record != RECORD_NONE then
      answer_automatically(prq_central_last, CODE_SUCCESS);
    else
      prq_record := RECORD_QUEUED;
      prq_record_last := prq_central_last;
      prq_record_stale := r.stale;
    end;
    undefine prq_central_last;

  case ITEM_INVAL, ITEM_INVAL_CONTEXT:
    if prq_record != RECORD_NONE then prq_record_stale := true; end;
    micro_tlb[OLD_RW] := false;
    micro_tlb[NEW_RW] := false;
    micro_tlb[NEW_RO] := false;
    if item.kind = ITEM_INVAL_CONTEXT then micro_tlb[Q_RW] := false; end;

  case ITEM_FLIP:
    if flip_report_pending then error "flip marker while the previous flip is unreported"; end;
    epoch := 1 - epoch;
    flip_report_pending := true;
    if !FLIP_KEEPS_HELD then
      for j : tx_t do
        if tx[j].phase = TX_HELD then
          tx[j].phase := TX_LOOKUP;
          undefine tx[j].held;
          undefine tx[j].held_epoch;
        end;
      end;
    end;

  case ITEM_RESUME:
    i := item.tx;
    if tx[i].phase != TX_STALLED then error "RESUME for a transaction that is not stalled"; end;
    tx[i].phase := TX_FAULTED;
  end;
end;

-- context stage

-- after a command a waiting replay goes first, so that commands cannot hold back a directory walk's answers
rule "command operation enters the context stage"
  inval_waiting & !context_stage.valid & (COMMANDS_FIRST | !replay_turn | !replay_waiting())
==>
begin
  for i : requester_t do
    switch request[i].location
    case AT_PARKED, AT_ATTACHED, AT_REPLAY, AT_REPLAY_WALK, AT_TLB, AT_WALK_QUEUE, AT_WALK, AT_WALK_RESPONSE:
      request[i].stale := true;
    else
    end;
  end;
  if directory_walk_active then directory_walk_killed := true; end;
  if inval_by_context then
    context_valid := false;
    undefine context_cached;
  end;
  context_stage.valid := true;
  context_stage.op := OP_INVAL;
  context_stage.by_context := inval_by_context;
  undefine context_stage.tx;
  context_stage.direct := false;
  replay_turn := true;
  if !stream_on then
    inval_waiting := false;
    undefine inval_by_context;
  end;
end;

ruleset i : requester_t do
  rule "parked request replays"
    (request[i].location = AT_REPLAY | request[i].location = AT_REPLAY_WALK)
    & !context_stage.valid & (!inval_waiting | (replay_turn & !COMMANDS_FIRST))
  ==>
  begin
    context_stage.valid := true;
    context_stage.op := OP_REQUEST;
    undefine context_stage.by_context;
    context_stage.tx := i;
    context_stage.direct := request[i].location = AT_REPLAY_WALK;
    if request[i].location = AT_REPLAY_WALK then
      request[i].context := directory_walk_context;
    else
      request[i].stale := false;
    end;
    request[i].location := AT_CONTEXT;
    replay_turn := false;
    if !exists j : requester_t do request[j].location = AT_REPLAY_WALK end then
      undefine directory_walk_context;
    end;
  end;

  rule "arbiter grants a request"
    request[i].location = AT_ARBITER & !inval_waiting & !context_stage.valid & !replay_waiting()
  ==>
  begin
    request[i].location := AT_CONTEXT;
    context_stage.valid := true;
    context_stage.op := OP_REQUEST;
    undefine context_stage.by_context;
    context_stage.tx := i;
    context_stage.direct := false;
  end;
end;

rule "context stage passes an operation on"
  context_stage.valid & !tlb_stage.valid
  & (context_stage.op = OP_INVAL | context_stage.direct | context_valid)
==>
begin
  if context_stage.op = OP_REQUEST & !context_stage.direct then
    request[context_stage.tx].context := context_cached;
  end;
  if context_stage.op = OP_REQUEST then
    request[context_stage.tx].location := AT_TLB;
  end;
  tlb_stage := context_stage;
  undefine context_stage;
  context_stage.valid := false;
end;

-- a miss behind an invalidation waits for the next walk, whose context was read after it
rule "context miss parks the request"
  context_stage.valid & context_stage.op = OP_REQUEST & !context_stage.direct & !context_valid
==>
var i : requester_t;
begin
  i := context_stage.tx;
  if directory_walk_active & !directory_walk_killed then
    request[i].location := AT_ATTACHED;
  else
    request[i].location := AT_PARKED;
  end;
  undefine context_stage;
  context_stage.valid := false;
end;

-- the walker's outputs hold until every waiter of the last walk has replayed
rule "directory walk starts"
  !directory_walk_active & !replay_waiting()
  & exists i : requester_t do request[i].location = AT_PARKED end
==>
begin
  directory_walk_active := true;
  directory_walk_read := false;
  directory_walk_killed := false;
  for i : requester_t do
    if request[i].location = AT_PARKED then request[i].location := AT_ATTACHED; end;
  end;
end;

rule "directory walk reads the device context"
  directory_walk_active & !directory_walk_read
==>
begin
  directory_walk_read := true;
  directory_walk_context := context_memory;
end;

-- under the stream an invalidation passes every walk
rule "directory walk completes"
  directory_walk_active & directory_walk_read & (mode != MODE_STREAM | directory_walk_killed)
==>
var direct : boolean;
begin
  if !directory_walk_killed then
    context_valid := true;
    context_cached := directory_walk_context;
  end;
  direct := false;
  for i : requester_t do
    if request[i].location = AT_ATTACHED then
      if REPLAY_LOOKS_UP then
        request[i].location := AT_REPLAY;
      else
        request[i].location := AT_REPLAY_WALK;
        direct := true;
      end;
    elsif request[i].location = AT_PARKED then
      request[i].location := AT_REPLAY;
    end;
  end;
  directory_walk_active := false;
  undefine directory_walk_read;
  undefine directory_walk_killed;
  if !direct then undefine directory_walk_context; end;
end;

-- main-TLB stage

ruleset t : translation_t do
  rule "main-TLB hit"
    tlb_stage.valid & tlb_stage.op = OP_REQUEST & tlb_stage.tx != PRQ & router_count < ROUTER_DEPTH
    & main_tlb[t] & page_of(t) = tx[tlb_stage.tx].page & permits(t, tx[tlb_stage.tx].access)
  ==>
  var i : tx_t;
  begin
    i := tlb_stage.tx;
    request[i].location := AT_ROUTER;
    request[i].answer := ANSWER_TRANSLATION;
    request[i].translation := t;
    router_push(ITEM_RESPONSE, i);
    undefine tlb_stage;
    tlb_stage.valid := false;
  end;
end;

-- a hit that does not permit the access is walked again, because the entry may predate a table edit that added the permission
rule "main-TLB miss"
  tlb_stage.valid & tlb_stage.op = OP_REQUEST & tlb_stage.tx != PRQ
  & !exists t : translation_t do
       main_tlb[t] & page_of(t) = tx[tlb_stage.tx].page & permits(t, tx[tlb_stage.tx].access)
     end
==>
begin
  request[tlb_stage.tx].location := AT_WALK_QUEUE;
  undefine tlb_stage;
  tlb_stage.valid := false;
end;

-- a page request is resolved at the context stage and passes unchanged
rule "page request passes the main-TLB stage"
  tlb_stage.valid & tlb_stage.op = OP_REQUEST & tlb_stage.tx = PRQ & router_count < ROUTER_DEPTH
==>
begin
  request[PRQ].location := AT_ROUTER;
  router_push(ITEM_PAGE_REQUEST, 0);
  undefine tlb_stage;
  tlb_stage.valid := false;
end;

-- the stream's markers pass one at a time, which only shortens the router queue
rule "invalidation passes the main-TLB stage"
  tlb_stage.valid & tlb_stage.op = OP_INVAL & router_count < ROUTER_DEPTH
  & !(stream_on & exists k : router_index_t do k < router_count & router[k].kind = ITEM_INVAL_CONTEXT end)
==>
begin
  main_tlb[OLD_RW] := false;
  main_tlb[NEW_RW] := false;
  main_tlb[NEW_RO] := false;
  for t : translation_t do fill_pending[t] := false; end;
  if tlb_stage.by_context then
    main_tlb[Q_RW] := false;
    router_push(ITEM_INVAL_CONTEXT, 0);
  else
    router_push(ITEM_INVAL, 0);
  end;
  inval_active := false;
  inval_executed := true;
  undefine tlb_stage;
  tlb_stage.valid := false;
end;

ruleset t : translation_t do
  rule "main-TLB fill written"
    fill_pending[t]
  ==>
  begin
    main_tlb[t] := true;
    fill_pending[t] := false;
  end;
end;

-- walker

function joins_walk(s : slot_t; i : tx_t) : boolean;
begin
  if !walk[s].active then return false; end;
  return walk[s].context = request[i].context & walk[s].page = tx[i].page & slot_stale(s) = request[i].stale
         & (MERGE_BY_PAGE | walk[s].access = tx[i].access);
end;

ruleset i : tx_t do
  rule "walker takes a request"
    request[i].location = AT_WALK_QUEUE
    & exists s : slot_t do joins_walk(s, i) | !walk[s].active end
  ==>
  var chosen : slot_t;
  var found : boolean;
  begin
    found := false;
    for s : slot_t do
      if !found & joins_walk(s, i) then
        chosen := s;
        found := true;
      end;
    end;
    for s : slot_t do
      if !found & !walk[s].active then
        chosen := s;
        found := true;
        walk[s].active := true;
        walk[s].context := request[i].context;
        walk[s].page := tx[i].page;
        walk[s].access := tx[i].access;
        walk[s].read_done := false;
      end;
    end;
    request[i].location := AT_WALK;
    request[i].slot := chosen;
  end;
end;

ruleset s : slot_t do
  rule "walk reads the leaf PTE"
    walk[s].active & !walk[s].read_done
  ==>
  var table_entry : translation_t;
  begin
    assert !(covering_sync_done & walk[s].context = CONTEXT_OLD & context_memory = CONTEXT_NEW)
      "walk of tables that a completed SYNC retired";
    walk[s].read_done := true;
    if walk[s].page = PAGE_Q then
      table_entry := Q_RW;
    elsif walk[s].context = CONTEXT_NEW then
      table_entry := NEW_RW;
    else
      table_entry := pte_p;
    end;
    if (walk[s].page = PAGE_Q & !q_mapped) | !permits(table_entry, walk[s].access) then
      walk[s].answer := ANSWER_TERMINATE;
    else
      walk[s].answer := ANSWER_TRANSLATION;
      walk[s].translation := table_entry;
    end;
  end;

  rule "walk completes"
    walk[s].active & walk[s].read_done
  ==>
  var stale : boolean;
  begin
    stale := slot_stale(s);
    for i : tx_t do
      if request[i].location = AT_WALK then
        if request[i].slot = s then
          assert request[i].stale = stale "stale and fresh requests on one walk";
          request[i].location := AT_WALK_RESPONSE;
          undefine request[i].slot;
          request[i].answer := walk[s].answer;
          if walk[s].answer = ANSWER_TRANSLATION then
            request[i].translation := walk[s].translation;
          else
            undefine request[i].translation;
            if pre_of(walk[s].context) then
              request[i].answer := ANSWER_HINT;
            elsif STALL_MODE & !record_reserved then
              record_reserved := true;
              record_tx := i;
              request[i].answer := ANSWER_STALL;
            end;
          end;
        end;
      end;
    end;
    if walk[s].answer = ANSWER_TRANSLATION & !stale then
      fill_pending[walk[s].translation] := true;
    end;
    undefine walk[s];
    walk[s].active := false;
  end;
end;

ruleset i : tx_t do
  rule "router accepts a walker response"
    request[i].location = AT_WALK_RESPONSE & router_count < ROUTER_DEPTH
  ==>
  begin
    request[i].location := AT_ROUTER;
    router_push(ITEM_RESPONSE, i);
  end;
end;

-- the record becomes visible only after the router has taken the stall response, so that a RESUME cannot overtake it
rule "fault record written"
  record_reserved & !record_visible & handler = HANDLER_IDLE
  & (RECORD_BEFORE_RESPONSE | request[record_tx].location != AT_WALK_RESPONSE)
==>
begin
  record_visible := true;
end;

-- command queue

rule "command queue executes INVAL"
  ring_head < ring_tail & sync_step = SYNC_NONE & ring[ring_head].kind = CMD_INVAL
  & !inval_waiting & !inval_active
==>
begin
  inval_waiting := true;
  inval_by_context := ring[ring_head].by_context;
  inval_active := true;
  undefine ring[ring_head];
  ring_head := ring_head + 1;
end;

rule "command queue executes RESUME"
  ring_head < ring_tail & sync_step = SYNC_NONE & ring[ring_head].kind = CMD_RESUME
==>
begin
  if !ring[ring_head].done_early then
    router_push(ITEM_RESUME, ring[ring_head].tx);
  end;
  undefine ring[ring_head];
  ring_head := ring_head + 1;
end;

rule "command queue executes PRGR"
  ring_head < ring_tail & sync_step = SYNC_NONE & ring[ring_head].kind = CMD_PRGR
  & (!PRGR_WAITS_FULL | ring[ring_head].done_early | response_room())
==>
begin
  if !ring[ring_head].done_early then prgr_execute(); end;
  undefine ring[ring_head];
  ring_head := ring_head + 1;
end;

rule "command queue starts SYNC"
  ring_head < ring_tail & sync_step = SYNC_NONE & ring[ring_head].kind = CMD_SYNC
==>
begin
  sync_step := SYNC_INVALS;
end;

-- step 2 must not look before the markers have left the router, because the page-request unit marks its held requests stale only then
rule "SYNC: invalidations finished"
  sync_step = SYNC_INVALS & !inval_waiting & !inval_active
  & (EARLY_STALE_CHECK
     | !exists k : router_index_t do
          k < router_count & (router[k].kind = ITEM_INVAL | router[k].kind = ITEM_INVAL_CONTEXT)
        end)
==>
begin
  sync_step := SYNC_STALE;
end;

rule "SYNC: no stale request"
  sync_step = SYNC_STALE & !stale_in_central_path() & (SYNC_IGNORES_PRQ | !prq_stale())
==>
begin
  sync_step := SYNC_FLIP;
end;

rule "SYNC: flip marker sent"
  sync_step = SYNC_FLIP
==>
begin
  router_push(ITEM_FLIP, 0);
  sync_step := SYNC_REPORT;
end;

rule "SYNC: port reported"
  sync_step = SYNC_REPORT & flip_reported
==>
begin
  flip_reported := false;
  sync_step := SYNC_COMPLETE;
end;

rule "SYNC completes"
  sync_step = SYNC_COMPLETE
==>
begin
  if inval_executed & context_memory = CONTEXT_OLD & mode = MODE_PAGE_REQUEST then
    disabling_sync_done := true;
  elsif inval_executed then
    assert !frame_old_in_flight() "SYNC completed with an old-frame transaction in flight";
    covering_sync_done := true;
  end;
  undefine ring[ring_head];
  ring_head := ring_head + 1;
  sync_step := SYNC_NONE;
end;

ruleset k : 1..LOOKAHEAD do
  rule "RESUME executed early while a SYNC waits"
    sync_step != SYNC_NONE & ring_head + k < ring_tail
    & ring[ring_head + k].kind = CMD_RESUME & !ring[ring_head + k].done_early
  ==>
  begin
    ring[ring_head + k].done_early := true;
    router_push(ITEM_RESUME, ring[ring_head + k].tx);
  end;
end;

-- the flip marker has reached the port, so every invalidation marker ahead of it has too
function flips_delivered() : boolean;
begin
  return (sync_step = SYNC_REPORT & (flip_report_pending | flip_reported)) | sync_step = SYNC_COMPLETE;
end;

function sync_between(k : ring_count_t) : boolean;
begin
  for j : 1..LOOKAHEAD do
    if j < k & ring[ring_head + j].kind = CMD_SYNC then return true; end;
  end;
  return false;
end;

ruleset k : 1..LOOKAHEAD do
  rule "PRGR executed early while a SYNC waits"
    !NO_EARLY_PRGR & flips_delivered() & ring_head + k < ring_tail
    & ring[ring_head + k].kind = CMD_PRGR & !ring[ring_head + k].done_early & !sync_between(k)
    & (!PRGR_WAITS_FULL | response_room())
  ==>
  begin
    ring[ring_head + k].done_early := true;
    prgr_execute();
  end;
end;

rule "everything finished"
  finished()
==>
begin
end;

-- properties

invariant "no old translation survives a completed SYNC"
  covering_sync_done -> (!micro_tlb[OLD_RW] & !main_tlb[OLD_RW] & !fill_pending[OLD_RW]);

invariant "epoch counts match bound transactions"
  forall e : epoch_t do
    outstanding[e] = (tx[0].phase = TX_ISSUED & tx[0].bound_epoch = e ? 1 : 0)
                   + (tx[1].phase = TX_ISSUED & tx[1].bound_epoch = e ? 1 : 0)
  end;

liveness "all work completes"
  mode = MODE_STREAM | finished();

liveness "context misses complete"
  !context_miss_pending();

-- ============================================================================
-- canary_queue.m
-- Model command queue and canary stop, message level
-- ============================================================================

const
  CONTEXTS   : 2;
  EPOCHS     : 4;
  TAGS       : 3;
  QUEUE      : 2;
  NO_BANK    : 2;
  VECTORS    : 2;
  BEATS      : 2;
  CNY_LIVE   : 2;

type
  bank_t      : 0..1;
  bank_opt_t  : 0..2;
  epoch_t     : 0..EPOCHS - 1;
  tag_t       : scalarset(TAGS);
  slot_t      : 0..CONTEXTS - 1;
  count_t     : 0..CONTEXTS;
  vector_t    : 0..VECTORS - 1;
  cursor_t    : 0..VECTORS;
  beat_t      : 0..BEATS;
  queued_t    : 0..QUEUE;
  position_t  : 0..QUEUE - 1;
  kind_t      : enum { LOAD, CANARY, COMMIT, ROLLBACK };
  result_t    : enum { DONE, FAILED, REFUSED, SUPERSEDED, STOPPED };
  tag_state_t : enum { FREE, BUSY };
  owner_t     : enum { MESSAGE, VECTOR };

  command_t : record
    kind  : kind_t;
    bank  : bank_t;
    force : boolean;
    tag   : tag_t;
  end;

  bank_state_t : record
    clean   : boolean;
    canary  : boolean;
    holders : count_t;
  end;

  job_t : record
    busy : boolean;
    kind : kind_t;
    bank : bank_t;
    tag  : tag_t;
  end;

  -- Canary run: next vector to start, the vector still landing, the
  -- first mismatch, the next vector index expected back (a ghost), and
  -- whether an urgent command stopped it with its result known or not.
  canary_t : record
    cursor  : cursor_t;
    open    : boolean;
    landed  : beat_t;
    failed  : boolean;
    checked : cursor_t;
    stopped : boolean;
    kept    : boolean;
  end;

  -- Every switch here is at the next message. Targets are covered by the
  -- bank models.
  switch_t : record
    armed  : boolean;
    bank   : bank_t;
    forced : boolean;
    tag    : tag_t;
  end;

  context_t : record
    owner   : owner_t;
    bank    : bank_opt_t;
    epoch   : epoch_t;
    vector  : vector_t;
    ended   : boolean;
    aborted : boolean;
  end;

var
  banks     : array [bank_t] of bank_state_t;
  active    : bank_opt_t;
  previous  : bank_opt_t;
  epoch     : epoch_t;
  job       : job_t;
  canary    : canary_t;
  pending   : switch_t;
  queue     : array [position_t] of command_t;
  queued    : queued_t;
  urgent    : queued_t;
  tags      : array [tag_t] of tag_state_t;
  contexts  : array [slot_t] of context_t;
  live      : count_t;
  last_msg  : context_t;
  frame     : boolean;
  feed_idle : boolean;
  sustained : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function loading(bank : bank_opt_t) : boolean;
begin
  return bank != NO_BANK & job.busy & job.kind = LOAD & job.bank = bank;
end;

function canary_running() : boolean;
begin
  return job.busy & job.kind = CANARY;
end;

function is_urgent(command : command_t) : boolean;
begin
  return command.kind = ROLLBACK | (command.kind = COMMIT & command.force);
end;

function urgent_queued() : queued_t;
var count : queued_t;
begin
  count := 0;
  for i : position_t do
    if i < queued & is_urgent(queue[i]) then
      count := count + 1;
    end;
  end;
  return count;
end;

function held(bank : bank_t) : count_t;
var count : count_t;
begin
  count := 0;
  for i : slot_t do
    if i < live & contexts[i].owner = MESSAGE & contexts[i].bank = bank then
      count := count + 1;
    end;
  end;
  return count;
end;

function vectors_live() : count_t;
var count : count_t;
begin
  count := 0;
  for i : slot_t do
    if i < live & contexts[i].owner = VECTOR then
      count := count + 1;
    end;
  end;
  return count;
end;

-- Status into csr
procedure send_status(tag : tag_t; result : result_t);
begin
  if tags[tag] != BUSY then
    error "status for a command that is not in progress";
  end;
  tags[tag] := FREE;
end;

procedure clear_job();
begin
  undefine job;
  job.busy := false;
  undefine canary;
end;

procedure clear_pending();
begin
  undefine pending;
  pending.armed := false;
end;

procedure arm(bank : bank_t; forced : boolean; tag : tag_t);
begin
  if pending.armed then
    send_status(pending.tag, SUPERSEDED);
  end;
  undefine pending;
  pending.armed  := true;
  pending.bank   := bank;
  pending.forced := forced;
  pending.tag    := tag;
end;

procedure take_switch();
begin
  assert banks[pending.bank].clean "switch to a bank that did not load clean";
  assert !loading(pending.bank) "switch to a bank under load";
  assert banks[pending.bank].canary | pending.forced "switch to a bank without a passed canary";
  if active != NO_BANK then
    previous := active;
  end;
  active := pending.bank;
  epoch  := (epoch + 1) % EPOCHS;
  send_status(pending.tag, DONE);
  clear_pending();
end;

-- The vector still landing ends with the abort flag and runs again later.
procedure abandon_vector();
begin
  for i : slot_t do
    if i < live & contexts[i].owner = VECTOR & !contexts[i].ended then
      contexts[i].ended   := true;
      contexts[i].aborted := true;
    end;
  end;
  canary.open := false;
  undefine canary.landed;
end;

-- A vector past its last landing runs to its end, and nothing is counted
-- after the stop.
procedure stop_canary();
begin
  canary.stopped := true;
  canary.kept    := canary.failed | canary.checked = VECTORS;
  if canary.open & canary.landed < BEATS then
    abandon_vector();
  end;
end;

-- ----------------------------------------------------------------------------
-- Command dispatch in mdl
-- ----------------------------------------------------------------------------

procedure dispatch(command : command_t);
var bank : bank_t;
begin
  if command.kind != ROLLBACK then
    bank := command.bank;
  end;

  switch command.kind
  case LOAD:
    if pending.armed | active = bank | banks[bank].holders > 0 then
      send_status(command.tag, REFUSED);
    else
      banks[bank].clean  := false;
      banks[bank].canary := false;
      if previous = bank then
        previous := NO_BANK;
      end;
      job.busy := true;
      job.kind := LOAD;
      job.bank := bank;
      job.tag  := command.tag;
    end;

  case CANARY:
    if pending.armed | !banks[bank].clean | active = bank then
      send_status(command.tag, REFUSED);
    elsif urgent > 0 then
      banks[bank].canary := false;
      send_status(command.tag, STOPPED);
    else
      banks[bank].canary := false;
      job.busy := true;
      job.kind := CANARY;
      job.bank := bank;
      job.tag  := command.tag;
      canary.cursor  := 0;
      canary.open    := false;
      canary.failed  := false;
      canary.checked := 0;
      canary.stopped := false;
      undefine canary.kept;
    end;

  case COMMIT:
    if !banks[bank].clean | (!banks[bank].canary & !command.force) | active = bank then
      send_status(command.tag, REFUSED);
    else
      arm(bank, command.force, command.tag);
    end;

  -- A refused rollback leaves an armed switch in place.
  case ROLLBACK:
    if previous = NO_BANK then
      send_status(command.tag, REFUSED);
    else
      arm(previous, true, command.tag);
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

function free_tag_exists() : boolean;
begin
  return exists t : tag_t do tags[t] = FREE endexists;
end;

function can_push() : boolean;
begin
  return queued < QUEUE & free_tag_exists();
end;

-- csr counts an urgent command from its doorbell, and the count stops a
-- running canary at once.
procedure push(kind : kind_t; bank : bank_t; force : boolean);
var chosen  : tag_t;
    command : command_t;
begin
  for t : tag_t do
    if tags[t] = FREE then
      chosen := t;
    end;
  end;
  tags[chosen] := BUSY;
  undefine command;
  command.kind := kind;
  command.tag  := chosen;
  if kind != ROLLBACK then
    command.bank := bank;
  end;
  if kind = COMMIT then
    command.force := force;
  end;
  queue[queued] := command;
  queued := queued + 1;
  if is_urgent(command) then
    urgent := urgent + 1;
    if canary_running() & !canary.stopped then
      stop_canary();
    end;
  end;
end;

ruleset bank : bank_t do
  rule "host mdl_load"
    can_push()
  ==>
  begin
    push(LOAD, bank, false);
  end;

  rule "host mdl_canary"
    can_push()
  ==>
  begin
    push(CANARY, bank, false);
  end;
end;

ruleset bank : bank_t; force : boolean do
  rule "host mdl_commit next"
    can_push()
  ==>
  begin
    push(COMMIT, bank, force);
  end;
end;

rule "host mdl_rollback"
  can_push()
==>
begin
  push(ROLLBACK, 0, false);
end;

-- ----------------------------------------------------------------------------
-- mdl commands
-- ----------------------------------------------------------------------------

rule "mdl dispatch"
  queued > 0 & !job.busy
==>
var command : command_t;
begin
  command := queue[0];
  for i : position_t do
    if i + 1 < QUEUE then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[QUEUE - 1];
  queued := queued - 1;
  if is_urgent(command) then
    urgent := urgent - 1;
  end;
  dispatch(command);
end;

ruleset clean : boolean do
  rule "mdl load end"
    job.busy & job.kind = LOAD
  ==>
  begin
    banks[job.bank].clean := clean;
    if clean then
      send_status(job.tag, DONE);
    else
      send_status(job.tag, FAILED);
    end;
    clear_job();
  end;
end;

-- ----------------------------------------------------------------------------
-- Canary vectors
-- ----------------------------------------------------------------------------

rule "canary alloc"
  canary_running() & !sustained & !frame & !canary.open & !canary.failed & !canary.stopped
  & canary.cursor < VECTORS & live < CONTEXTS & vectors_live() < CNY_LIVE
==>
begin
  undefine contexts[live];
  contexts[live].owner   := VECTOR;
  contexts[live].bank    := job.bank;
  contexts[live].vector  := canary.cursor;
  contexts[live].ended   := false;
  contexts[live].aborted := false;
  live := live + 1;
  canary.open   := true;
  canary.landed := 0;
end;

rule "canary land"
  canary_running() & canary.open & canary.landed < BEATS
==>
begin
  assert !frame "canary landing during a frame";
  canary.landed := canary.landed + 1;
end;

rule "canary end"
  canary_running() & canary.open & canary.landed = BEATS
==>
begin
  for i : slot_t do
    if i < live & contexts[i].owner = VECTOR & !contexts[i].ended then
      contexts[i].ended := true;
    end;
  end;
  canary.open := false;
  undefine canary.landed;
  canary.cursor := canary.cursor + 1;
end;

-- The status waits for every vector context, so no load can follow a vector
-- that still holds the bank.
rule "canary status"
  canary_running() & !canary.open & vectors_live() = 0
  & (canary.failed | canary.cursor = VECTORS | canary.stopped)
==>
begin
  if canary.stopped & !canary.kept then
    send_status(job.tag, STOPPED);
  elsif canary.failed then
    send_status(job.tag, FAILED);
  else
    assert canary.checked = VECTORS "canary passed without every vector";
    banks[job.bank].canary := true;
    send_status(job.tag, DONE);
  end;
  clear_job();
end;

-- ----------------------------------------------------------------------------
-- Frames and messages
-- ----------------------------------------------------------------------------

rule "frame start"
  !feed_idle & !frame
==>
begin
  frame := true;
  if canary_running() & canary.open then
    abandon_vector();
  end;
end;

rule "frame end"
  frame
==>
begin
  frame := false;
end;

rule "msg start"
  frame & !feed_idle & live < CONTEXTS
==>
begin
  assert !(canary_running() & canary.open) "message starts beside a landing vector";
  if pending.armed then
    take_switch();
  end;

  -- Epoch order against the message before
  if epoch = last_msg.epoch then
    assert active = last_msg.bank "bank changed within an epoch";
  else
    assert epoch = (last_msg.epoch + 1) % EPOCHS "epoch skipped";
    assert active != last_msg.bank "new epoch on the same bank";
  end;

  undefine contexts[live];
  contexts[live].owner := MESSAGE;
  contexts[live].bank  := active;
  contexts[live].epoch := epoch;
  if active != NO_BANK then
    banks[active].holders := banks[active].holders + 1;
  end;
  live     := live + 1;
  last_msg := contexts[live - 1];
end;

procedure shift_contexts();
begin
  for i : slot_t do
    if i < CONTEXTS - 1 then
      contexts[i] := contexts[i + 1];
    end;
  end;
  undefine contexts[CONTEXTS - 1];
  live := live - 1;
end;

rule "msg release"
  live > 0 & contexts[0].owner = MESSAGE
==>
var bank : bank_opt_t;
begin
  bank := contexts[0].bank;
  if bank != NO_BANK then
    if banks[bank].holders = 0 then
      error "release of a bank with no holder";
    end;
    banks[bank].holders := banks[bank].holders - 1;
  end;
  shift_contexts();
end;

-- Scores come back in context order, so vectors that ran to their end come
-- back in index order.
ruleset match : boolean do
  rule "vector release"
    live > 0 & contexts[0].owner = VECTOR & contexts[0].ended
    & (!contexts[0].aborted | match)
  ==>
  begin
    assert canary_running() "vector score after the canary status";
    if !contexts[0].aborted & !canary.stopped then
      assert contexts[0].vector = canary.checked "vector score out of order or twice";
      canary.checked := canary.checked + 1;
      if !match then
        canary.failed := true;
      end;
    end;
    shift_contexts();
  end;
end;

-- The feed can stop for good, so no command may wait on a message start.
rule "feed stops"
  !feed_idle & !sustained
==>
begin
  feed_idle := true;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

-- Sustained traffic never leaves rx idle long enough to start a vector,
-- and never stops.
ruleset traffic : boolean do
startstate
begin
  sustained := traffic;
  for b : bank_t do
    banks[b].clean   := false;
    banks[b].canary  := false;
    banks[b].holders := 0;
  end;
  active   := NO_BANK;
  previous := NO_BANK;
  epoch    := 0;
  clear_job();
  clear_pending();
  undefine queue;
  queued := 0;
  urgent := 0;
  for t : tag_t do
    tags[t] := FREE;
  end;
  undefine contexts;
  live     := 0;
  undefine last_msg;
  last_msg.owner := MESSAGE;
  last_msg.bank  := NO_BANK;
  last_msg.epoch := 0;
  frame     := false;
  feed_idle := false;
end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "ownership"
  forall b : bank_t do
    loading(b) -> (active != b & banks[b].holders = 0
                   & !(pending.armed & pending.bank = b)
                   & forall i : slot_t do i < live -> contexts[i].bank != b endforall)
  endforall;

invariant "data"
  forall i : slot_t do
    (i < live & contexts[i].bank != NO_BANK) -> banks[contexts[i].bank].clean
  endforall
  & (active != NO_BANK -> banks[active].clean);

invariant "holders"
  forall b : bank_t do banks[b].holders = held(b) endforall;

invariant "epochs in message order"
  forall i : slot_t do
    (i + 1 < live & contexts[i].owner = MESSAGE & contexts[i + 1].owner = MESSAGE) ->
      (contexts[i + 1].epoch = contexts[i].epoch
       | contexts[i + 1].epoch = (contexts[i].epoch + 1) % EPOCHS)
  endforall;

invariant "one status per command"
  forall t : tag_t do
    tags[t] = BUSY ->
      ((exists i : position_t do i < queued & queue[i].tag = t endexists)
       | (job.busy & job.tag = t) | (pending.armed & pending.tag = t))
  endforall;

invariant "urgent count"
  urgent = urgent_queued();

invariant "no canary runs with an urgent command queued"
  (canary_running() & urgent > 0) -> canary.stopped;

invariant "stopped canary starts nothing"
  (canary_running() & canary.stopped) -> !(canary.open & canary.landed < BEATS);

invariant "previous bank intact"
  previous != NO_BANK -> (previous != active & banks[previous].clean & !loading(previous));

invariant "canary bank idle"
  canary_running() -> (banks[job.bank].clean & active != job.bank & !pending.armed
                       & !banks[job.bank].canary);

invariant "canary flag"
  forall b : bank_t do banks[b].canary -> banks[b].clean endforall;

invariant "vectors only of the canary"
  forall i : slot_t do
    (i < live & contexts[i].owner = VECTOR) -> (canary_running() & contexts[i].bank = job.bank)
  endforall;

invariant "no vector lands in a frame"
  frame -> !(canary_running() & canary.open);

liveness "commands drain once traffic stops"
  sustained | (queued = 0 & !job.busy);

liveness "urgent commands reach mdl"
  urgent = 0;

-- ============================================================================
-- bank_messages.m    Profile bank protocol, message level
-- ============================================================================

const
  CONTEXTS   : 3;
  SEQUENCES  : 4;
  HALF_RANGE : 2;
  MAX_STEP   : 2;
  EPOCHS     : 4;
  TAGS       : 2;
  NO_BANK    : 2;

type
  bank_t      : 0..1;
  bank_opt_t  : 0..2;
  seq_t       : 0..SEQUENCES - 1;
  step_t      : 1..MAX_STEP;
  epoch_t     : 0..EPOCHS - 1;
  tag_t       : 0..TAGS - 1;
  slot_t      : 0..CONTEXTS - 1;
  count_t     : 0..CONTEXTS;
  kind_t      : enum { LOAD, CANARY, COMMIT, ROLLBACK };
  result_t    : enum { DONE, FAILED, REFUSED, SUPERSEDED };
  tag_state_t : enum { FREE, BUSY };

  command_t : record
    kind   : kind_t;
    bank   : bank_t;
    next   : boolean;
    target : seq_t;
    force  : boolean;
    tag    : tag_t;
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

  switch_t : record
    armed  : boolean;
    bank   : bank_t;
    next   : boolean;
    target : seq_t;
    tag    : tag_t;
  end;

  context_t : record
    bank  : bank_opt_t;
    epoch : epoch_t;
  end;

var
  banks     : array [bank_t] of bank_state_t;
  active    : bank_opt_t;
  previous  : bank_opt_t;
  epoch     : epoch_t;
  job       : job_t;
  pending   : switch_t;
  waiting   : boolean;
  queued    : command_t;
  tags      : array [tag_t] of tag_state_t;
  contexts  : array [slot_t] of context_t;
  live      : count_t;
  last_seq  : seq_t;
  last_msg  : context_t;
  feed_idle : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function reached(seq : seq_t; target : seq_t) : boolean;
begin
  return (seq + SEQUENCES - target) % SEQUENCES < HALF_RANGE;
end;

function loading(bank : bank_opt_t) : boolean;
begin
  return bank != NO_BANK & job.busy & job.kind = LOAD & job.bank = bank;
end;

function held(bank : bank_t) : count_t;
var count : count_t;
begin
  count := 0;
  for i : slot_t do
    if i < live & contexts[i].bank = bank then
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
end;

procedure clear_pending();
begin
  undefine pending;
  pending.armed := false;
end;

procedure arm(bank : bank_t; next : boolean; target : seq_t; tag : tag_t);
begin
  if pending.armed then
    send_status(pending.tag, SUPERSEDED);
  end;
  undefine pending;
  pending.armed := true;
  pending.bank  := bank;
  pending.next  := next;
  if !next then
    pending.target := target;
  end;
  pending.tag := tag;
end;

procedure take_switch();
begin
  assert banks[pending.bank].clean "switch to a bank that did not load clean";
  assert !loading(pending.bank) "switch to a bank under load";
  if active != NO_BANK then
    previous := active;
  end;
  active := pending.bank;
  epoch  := (epoch + 1) % EPOCHS;
  send_status(pending.tag, DONE);
  clear_pending();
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
    else
      job.busy := true;
      job.kind := CANARY;
      job.bank := bank;
      job.tag  := command.tag;
    end;

  case COMMIT:
    if !banks[bank].clean | (!banks[bank].canary & !command.force) | active = bank then
      send_status(command.tag, REFUSED);
    else
      arm(bank, command.next, command.target, command.tag);
    end;

  case ROLLBACK:
    if previous = NO_BANK then
      send_status(command.tag, REFUSED);
    else
      arm(previous, true, 0, command.tag);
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

procedure push(kind : kind_t; bank : bank_t; next : boolean; target : seq_t; force : boolean);
var chosen : tag_t;
begin
  for t : tag_t do
    if tags[t] = FREE then
      chosen := t;
    end;
  end;
  tags[chosen] := BUSY;
  undefine queued;
  queued.kind := kind;
  queued.tag  := chosen;
  if kind != ROLLBACK then
    queued.bank := bank;
  end;
  if kind = COMMIT then
    queued.next  := next;
    queued.force := force;
    if !next then
      queued.target := target;
    end;
  end;
  waiting := true;
end;

ruleset bank : bank_t do
  rule "host mdl_load"
    !waiting & free_tag_exists()
  ==>
  begin
    push(LOAD, bank, false, 0, false);
  end;

  rule "host mdl_canary"
    !waiting & free_tag_exists()
  ==>
  begin
    push(CANARY, bank, false, 0, false);
  end;
end;

ruleset bank : bank_t; target : seq_t; force : boolean do
  rule "host mdl_commit at_seq"
    !waiting & free_tag_exists()
  ==>
  begin
    push(COMMIT, bank, false, target, force);
  end;
end;

ruleset bank : bank_t; force : boolean do
  rule "host mdl_commit next"
    !waiting & free_tag_exists()
  ==>
  begin
    push(COMMIT, bank, true, 0, force);
  end;
end;

rule "host mdl_rollback"
  !waiting & free_tag_exists()
==>
begin
  push(ROLLBACK, 0, false, 0, false);
end;

-- ----------------------------------------------------------------------------
-- mdl commands
-- ----------------------------------------------------------------------------

rule "mdl dispatch"
  waiting & !job.busy
==>
begin
  dispatch(queued);
  undefine queued;
  waiting := false;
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

ruleset pass : boolean do
  rule "mdl canary end"
    job.busy & job.kind = CANARY
  ==>
  begin
    banks[job.bank].canary := pass;
    if pass then
      send_status(job.tag, DONE);
    else
      send_status(job.tag, FAILED);
    end;
    clear_job();
  end;
end;

-- ----------------------------------------------------------------------------
-- Messages
-- ----------------------------------------------------------------------------

ruleset step : step_t do
  rule "msg start"
    !feed_idle & live < CONTEXTS
  ==>
  var seq : seq_t;
  begin
    seq := (last_seq + step) % SEQUENCES;
    if pending.armed & (pending.next | reached(seq, pending.target)) then
      take_switch();
    end;

    -- Epoch order against the message before
    if epoch = last_msg.epoch then
      assert active = last_msg.bank "bank changed within an epoch";
    else
      assert epoch = (last_msg.epoch + 1) % EPOCHS "epoch skipped";
      assert active != last_msg.bank "new epoch on the same bank";
    end;

    contexts[live].bank  := active;
    contexts[live].epoch := epoch;
    if active != NO_BANK then
      banks[active].holders := banks[active].holders + 1;
    end;
    live     := live + 1;
    last_seq := seq;
    last_msg := contexts[live - 1];
  end;
end;

rule "msg release"
  live > 0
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

  for i : slot_t do
    if i < CONTEXTS - 1 then
      contexts[i] := contexts[i + 1];
    end;
  end;
  undefine contexts[CONTEXTS - 1];
  live := live - 1;
end;

-- The feed can stop for good, so no command may wait on a message start.
rule "feed stops"
  !feed_idle
==>
begin
  feed_idle := true;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate
begin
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
  waiting := false;
  undefine queued;
  for t : tag_t do
    tags[t] := FREE;
  end;
  undefine contexts;
  live     := 0;
  last_seq := 0;
  last_msg.bank  := NO_BANK;
  last_msg.epoch := 0;
  feed_idle := false;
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
    (i + 1 < live) ->
      (contexts[i + 1].epoch = contexts[i].epoch
       | contexts[i + 1].epoch = (contexts[i].epoch + 1) % EPOCHS)
  endforall;

invariant "one status per command"
  forall t : tag_t do
    tags[t] = BUSY ->
      ((waiting & queued.tag = t) | (job.busy & job.tag = t) | (pending.armed & pending.tag = t))
  endforall;

invariant "previous bank intact"
  previous != NO_BANK -> (previous != active & banks[previous].clean & !loading(previous));

liveness "commands drain"
  !waiting & !job.busy;

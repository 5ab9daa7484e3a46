-- ============================================================================
-- bank_pipeline.m
-- Profile bank protocol, cycle level
-- ============================================================================

const
  CONTEXTS   : 2;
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

  staged_t : record
    valid  : boolean;
    bank   : bank_opt_t;
    swap   : boolean;
    tag    : tag_t;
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
  staged    : staged_t;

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

procedure clear_staged();
begin
  undefine staged;
  staged.valid := false;
end;

-- Start update, one cycle after the start
procedure write_staged();
begin
  if staged.swap then
    assert banks[staged.bank].clean "switch to a bank that did not load clean";
    assert !loading(staged.bank) "switch to a bank under load";
    if active != NO_BANK then
      previous := active;
    end;
    active := staged.bank;
    epoch  := (epoch + 1) % EPOCHS;
    send_status(staged.tag, DONE);
    clear_pending();
  end;
  if staged.bank != NO_BANK then
    banks[staged.bank].holders := banks[staged.bank].holders + 1;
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
-- Clock cycle
-- ----------------------------------------------------------------------------

ruleset start : boolean; step : step_t; release : boolean;
        issue : boolean; finish : boolean; outcome : boolean do
  -- A command waits in a start cycle and in the cycle after it, because its
  -- checks read the registered bank state that the staged update still owes.
  rule "cycle"
    (start -> (!feed_idle & live < CONTEXTS))
    & (!start -> step = 1)
    & (release -> live > 0)
    & (issue -> (waiting & !job.busy & !start & !staged.valid))
    & (finish -> job.busy)
    & (!finish -> !outcome)
    & (start | release | issue | finish | staged.valid)
  ==>
  var seq        : seq_t;
      swap       : boolean;
      view       : bank_opt_t;
      view_epoch : epoch_t;
      armed      : boolean;
      bank       : bank_opt_t;
      update     : staged_t;
      freed      : bank_opt_t;
  begin
    -- Start stage
    -- Forward a staged switch, or a start in the next cycle switches again.
    undefine update;
    update.valid := false;
    if start then
      seq := (last_seq + step) % SEQUENCES;
      if staged.valid & staged.swap then
        view       := staged.bank;
        view_epoch := (epoch + 1) % EPOCHS;
        armed      := false;
      else
        view       := active;
        view_epoch := epoch;
        armed      := pending.armed;
      end;
      swap := armed & (pending.next | reached(seq, pending.target));
      if swap then
        bank       := pending.bank;
        view_epoch := (view_epoch + 1) % EPOCHS;
      else
        bank := view;
      end;
      if bank != NO_BANK then
        assert banks[bank].clean & !loading(bank) "message takes a bank that is not clean";
      end;

      if view_epoch = last_msg.epoch then
        assert bank = last_msg.bank "bank changed within an epoch";
      else
        assert view_epoch = (last_msg.epoch + 1) % EPOCHS "epoch skipped";
        assert bank != last_msg.bank "new epoch on the same bank";
      end;

      update.valid  := true;
      update.bank   := bank;
      update.swap   := swap;
      if swap then
        update.tag := pending.tag;
      end;
      last_seq       := seq;
      last_msg.bank  := bank;
      last_msg.epoch := view_epoch;
    end;

    -- Command stage
    if issue then
      dispatch(queued);
      undefine queued;
      waiting := false;
    end;

    -- Staged update and release
    -- Both can change one holders count in a cycle, so apply the sum.
    if staged.valid then
      write_staged();
    end;
    if release then
      freed := contexts[0].bank;
      if freed != NO_BANK then
        if banks[freed].holders = 0 then
          error "release of a bank with no holder";
        end;
        banks[freed].holders := banks[freed].holders - 1;
      end;
      for i : slot_t do
        if i < CONTEXTS - 1 then
          contexts[i] := contexts[i + 1];
        end;
      end;
      undefine contexts[CONTEXTS - 1];
      live := live - 1;
    end;

    -- Load or canary end
    if finish then
      if job.kind = LOAD then
        banks[job.bank].clean := outcome;
      else
        banks[job.bank].canary := outcome;
      end;
      if outcome then
        send_status(job.tag, DONE);
      else
        send_status(job.tag, FAILED);
      end;
      clear_job();
    end;

    -- Context allocation
    if start then
      contexts[live].bank  := last_msg.bank;
      contexts[live].epoch := last_msg.epoch;
      live := live + 1;
    end;
    staged := update;
  end;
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
  clear_staged();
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

function staged_holds(bank : bank_t) : boolean;
begin
  return staged.valid & staged.bank = bank;
end;

invariant "ownership"
  forall b : bank_t do
    loading(b) -> (active != b & banks[b].holders = 0 & !staged_holds(b)
                   & !(pending.armed & pending.bank = b)
                   & forall i : slot_t do i < live -> contexts[i].bank != b endforall)
  endforall;

invariant "data"
  forall i : slot_t do
    (i < live & contexts[i].bank != NO_BANK) -> banks[contexts[i].bank].clean
  endforall
  & (active != NO_BANK -> banks[active].clean);

invariant "holders"
  forall b : bank_t do
    banks[b].holders + (staged_holds(b) ? 1 : 0) = held(b)
  endforall;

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

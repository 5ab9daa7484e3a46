-- ============================================================================
-- canary_pipeline.m
-- Canary injection against frame starts, cycle level
-- ============================================================================

const
  VECTORS    : 2;
  BEATS      : 2;
  CNY_LIVE   : 2;
  SLOTS      : 2;
  IDLE_HOLD  : 4;
  FIRST_MSG  : 4;
  LAND_DELAY : 2;
  READ_BEATS : 2;

type
  vector_t : 0..VECTORS - 1;
  cursor_t : 0..VECTORS;
  beat_t   : 0..BEATS;
  live_t   : 0..CNY_LIVE;
  slot_t   : 0..SLOTS;
  flight_t : 0..SLOTS;
  rbeat_t  : 0..READ_BEATS;
  idle_t   : 0..IDLE_HOLD;
  since_t  : 0..FIRST_MSG;
  run_t    : 0..1;
  stage_t  : enum { IDLE, ANNOUNCE, ENDING, DRAIN, FINISHED };
  result_t : enum { PASSED, FAILED, STOPPED };

  -- vector context in fsb, in context order
  context_t : record
    vector  : vector_t;
    ended   : boolean;
    aborted : boolean;
  end;

var
  -- receive side
  frame      : boolean;
  since      : since_t;
  messaged   : boolean;
  feed_idle  : boolean;
  sustained  : boolean;

  -- mdl canary engine
  idle_count : idle_t;
  stage      : stage_t;
  beat       : beat_t;
  landed     : beat_t;
  land_pipe  : array [1..LAND_DELAY] of boolean;
  cursor     : cursor_t;
  buffered   : slot_t;
  issued     : cursor_t;
  failed     : boolean;
  stopped    : boolean;
  kept       : boolean;
  result     : result_t;

  -- csr urgent count, as a flag
  urgent     : boolean;

  -- read channel, in order, with the run that issued each read (a ghost)
  flight     : flight_t;
  owners     : array [0..SLOTS - 1] of run_t;
  left       : rbeat_t;
  run        : run_t;

  -- fsb, and the ghost of the next vector index expected back
  contexts   : array [0..CNY_LIVE - 1] of context_t;
  live       : live_t;
  checked    : cursor_t;

function quiet() : boolean;
begin
  return idle_count = IDLE_HOLD;
end;

procedure pop_context();
begin
  if live = 2 then
    contexts[0] := contexts[1];
  end;
  undefine contexts[live - 1];
  live := live - 1;
end;

procedure pop_read();
begin
  if flight = 2 then
    owners[0] := owners[1];
  end;
  undefine owners[flight - 1];
  flight := flight - 1;
  if flight > 0 then
    left := READ_BEATS;
  else
    undefine left;
  end;
end;

-- ----------------------------------------------------------------------------
-- Clock cycle
-- ----------------------------------------------------------------------------

-- start and stop drive rx_busy, alloc_ready and ann_ready are fsb's answers,
-- done is a vector context's release, issue a vector read accepted on AR,
-- rbeat a read beat returning, message the first message start of the
-- current frame, and urgent_in an urgent doorbell whose stop cycle this is.
ruleset start : boolean; stop : boolean; alloc_ready : boolean; ann_ready : boolean;
        done : boolean; match : boolean; issue : boolean; rbeat : boolean;
        message : boolean; urgent_in : boolean do
  rule "cycle"
    (start -> (!frame & !feed_idle))
    & (stop -> frame)
    & (done -> (live > 0 & contexts[0].ended))
    & (!done -> match)
    & (done & contexts[0].aborted -> match)
    & (issue -> (stage != FINISHED & !stopped & !failed & issued < VECTORS
                 & buffered + flight < SLOTS))
    & (rbeat -> flight > 0)
    & (message -> (frame & !stop & since = FIRST_MSG & !messaged))
    & (urgent_in -> !urgent)
  ==>
  var rx_busy     : boolean;
      alloc_valid : boolean;
      alloc_fire  : boolean;
      ann_fire    : boolean;
      end_fire    : boolean;
      index       : vector_t;
  begin
    rx_busy := frame | start | sustained;

    -- First message of a frame
    -- The frame's first message start is at least FIRST_MSG cycles after
    -- its start character, behind the preamble and the headers.
    if message then
      assert stage = IDLE | stage = FINISHED "message starts before the vector's abort event";
      assert !land_pipe[1] & !land_pipe[2] "message starts beside a vector landing";
      messaged := true;
    end;

    -- Landing, two cycles after the announce
    if land_pipe[LAND_DELAY] then
      assert stage = ANNOUNCE | stage = ENDING | stage = DRAIN "landing without an open vector";
      assert !messaged | !frame "vector lands after the frame's first message";
      landed := landed + 1;
    end;

    -- Requests, all from registers
    alloc_valid := stage = IDLE & buffered > 0 & quiet() & live < CNY_LIVE & !failed
                   & !stopped & cursor < VECTORS;
    alloc_fire  := alloc_valid & alloc_ready;
    ann_fire    := stage = ANNOUNCE & quiet() & !stopped & ann_ready;
    end_fire    := (stage = ENDING | stage = DRAIN) & !land_pipe[1] & !land_pipe[2];

    if alloc_fire | ann_fire then
      assert !frame "vector request accepted a cycle after a frame start";
    end;

    -- Vector context end
    if end_fire then
      assert landed = beat "end count differs from the landings";
      assert live > 0 & !contexts[live - 1].ended "end without an open context";
      contexts[live - 1].ended   := true;
      contexts[live - 1].aborted := stage = DRAIN;
      if stage = ENDING then
        cursor   := cursor + 1;
        buffered := buffered - 1;
      end;
      undefine beat;
      undefine landed;
      stage := IDLE;
    end;

    -- Score back from fsb
    -- Comparisons after the stop cycle are not counted.
    if done then
      if !contexts[0].aborted & !stopped then
        index := contexts[0].vector;
        assert index = checked "vector score out of order or twice";
        checked := checked + 1;
        if !match then
          failed := true;
        end;
      end;
      pop_context();
    end;

    -- Read beats in order, a stopped canary dropping its own
    if rbeat then
      left := left - 1;
      if left = 0 then
        if !stopped then
          assert owners[0] = run "vector read data of another command";
          buffered := buffered + 1;
        end;
        pop_read();
      end;
    end;
    if issue then
      owners[flight] := run;
      if flight = 0 then
        left := READ_BEATS;
      end;
      flight := flight + 1;
      issued := issued + 1;
    end;

    -- Announce pipeline
    land_pipe[2] := land_pipe[1];
    land_pipe[1] := ann_fire;

    -- Stage update
    if alloc_fire then
      contexts[live].vector  := cursor;
      contexts[live].ended   := false;
      contexts[live].aborted := false;
      live   := live + 1;
      stage  := ANNOUNCE;
      beat   := 0;
      landed := 0;
    elsif stage = ANNOUNCE then
      if !quiet() then
        stage := DRAIN;
      elsif ann_fire then
        beat := beat + 1;
        if beat = BEATS then
          stage := ENDING;
        end;
      end;
    end;

    -- Stop cycle
    -- A vector that has not taken its last landing slot by now is
    -- abandoned, and the result stands only if it is already known.
    if urgent_in then
      urgent := true;
      if stage != FINISHED & !stopped then
        stopped := true;
        kept    := failed | checked = VECTORS;
        if stage = ANNOUNCE then
          stage := DRAIN;
        end;
      end;
    end;

    -- Status once every vector context is back and the read has ended
    if stage = IDLE & live = 0 & flight = 0 & (failed | cursor = VECTORS | stopped) then
      if stopped & !kept then
        result := STOPPED;
      elsif failed then
        result := FAILED;
      else
        assert checked = VECTORS "canary passed without every vector";
        result := PASSED;
      end;
      stage := FINISHED;
    end;

    -- Receive state
    if rx_busy then
      idle_count := 0;
    elsif idle_count < IDLE_HOLD then
      idle_count := idle_count + 1;
    end;
    if start then
      since    := 0;
      messaged := false;
    elsif frame & since < FIRST_MSG then
      since := since + 1;
    end;
    frame := (frame & !stop) | start;
    if !frame then
      since    := 0;
      messaged := false;
    end;
  end;
end;

-- mdl takes the urgent command once the canary has written its status.
rule "mdl takes urgent"
  urgent & stage = FINISHED
==>
begin
  urgent := false;
end;

-- Next reading command. A canary that meets a queued urgent command ends
-- at once.
rule "next canary"
  stage = FINISHED
==>
begin
  undefine result;
  undefine kept;
  run      := 1 - run;
  cursor   := 0;
  buffered := 0;
  issued   := 0;
  failed   := false;
  checked  := 0;
  if urgent then
    stopped := true;
    kept    := false;
    result  := STOPPED;
  else
    stopped := false;
    stage   := IDLE;
  end;
end;

rule "feed stops"
  !feed_idle & !sustained
==>
begin
  feed_idle := true;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

-- Sustained traffic keeps rx busy, so no vector ever starts.
ruleset traffic : boolean do
startstate
begin
  sustained  := traffic;
  frame      := false;
  since      := 0;
  messaged   := false;
  feed_idle  := false;
  idle_count := 0;
  stage      := IDLE;
  undefine beat;
  undefine landed;
  land_pipe[1] := false;
  land_pipe[2] := false;
  cursor     := 0;
  buffered   := 0;
  issued     := 0;
  failed     := false;
  stopped    := false;
  undefine kept;
  undefine result;
  urgent     := false;
  flight     := 0;
  undefine owners;
  undefine left;
  run        := 0;
  undefine contexts;
  live       := 0;
  checked    := 0;
end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "pass only with every vector"
  (stage = FINISHED & result = PASSED) -> (checked = VECTORS & !failed);

invariant "stopped result only when not known"
  (stage = FINISHED & result = STOPPED) -> (checked < VECTORS & !failed);

invariant "one open vector"
  (stage = ANNOUNCE | stage = ENDING | stage = DRAIN)
    -> (live > 0 & !contexts[live - 1].ended);

invariant "no vector starts after the stop"
  stopped -> !(stage = ANNOUNCE);

invariant "reads of the current run only"
  forall i : 0..SLOTS - 1 do i < flight -> owners[i] = run endforall;

invariant "no read after the status"
  stage = FINISHED -> (flight = 0 & live = 0);

liveness "canary ends once traffic stops"
  sustained | stage = FINISHED;

liveness "stopped canary ends under traffic"
  !stopped | stage = FINISHED;

liveness "urgent command reaches mdl"
  !urgent;

-- =============================================================================
-- gy_session_pipe.m : session context read-modify-write pipeline
-- =============================================================================

-- ---- Sizes ------------------------------------------------------------------

const
  SESSIONS           : 2;
  SOURCES            : 4;     -- receive port 0, receive port 1, commit, sweep
  COUNT_MOD          : 4;

  -- Forwarding from the write-back register to stage 2 (an event two cycles
  -- behind one of its own session). With false only back-to-back events are
  -- forwarded and the model is expected to fail with a lost update.
  FORWARD_WRITE_BACK : true;

-- ---- Types ------------------------------------------------------------------

type
  session_t : 0 .. SESSIONS - 1;
  source_t  : 0 .. SOURCES - 1;
  count_t   : 0 .. COUNT_MOD - 1;
  arrival_t : 0 .. SESSIONS;              -- SESSIONS stands for no event
  grant_t   : 0 .. SOURCES;               -- SOURCES stands for no grant

  held_t : record
    valid   : boolean;
    session : session_t;
  end;

  -- tag is the number of earlier events of the session, modulo COUNT_MOD
  stage_t : record
    valid   : boolean;
    session : session_t;
    tag     : count_t;
    data    : count_t;                    -- RAM data in stage 2, result in 3
  end;

  write_back_t : record
    valid   : boolean;
    session : session_t;
    data    : count_t;
  end;

-- ---- State ------------------------------------------------------------------

var
  held       : array [source_t] of held_t;
  stage1     : stage_t;
  stage2     : stage_t;
  stage3     : stage_t;
  write_back : write_back_t;
  context    : array [session_t] of count_t;

  -- ghost counts of the events granted and retired per session
  granted    : array [session_t] of count_t;
  retired    : array [session_t] of count_t;

-- ---- Arbiter ----------------------------------------------------------------

-- Fixed priority in source order. The pipeline never stalls, so the only
-- wait is in an input register while a higher source is granted.
function Grant() : grant_t;
begin
  for k : source_t do
    if held[k].valid then
      return k;
    end;
  end;
  return SOURCES;
end;

-- A source presents an event only while its input register is free.
function MayArrive(k : source_t; a : arrival_t) : boolean;
begin
  return a = SESSIONS | !held[k].valid | Grant() = k;
end;

function InFlight(s : session_t) : boolean;
begin
  return (stage1.valid & stage1.session = s)
       | (stage2.valid & stage2.session = s)
       | (stage3.valid & stage3.session = s);
end;

-- ---- Clock ------------------------------------------------------------------
-- One rule is one clock cycle. Stage 1 presents the read address, stage 2
-- has the RAM data and computes, and stage 3 is written at the end of its
-- cycle. A read of the word written in the same cycle returns the old word,
-- so stage 2 forwards from stage 3 and from the write-back register.


ruleset a0 : arrival_t; a1 : arrival_t; a2 : arrival_t; a3 : arrival_t do
  rule "clock"
    MayArrive(0, a0) & MayArrive(1, a1) & MayArrive(2, a2) & MayArrive(3, a3)
  ==>
  var old_context    : array [session_t] of count_t;
      old_stage3     : stage_t;
      old_write_back : write_back_t;
      operand        : count_t;
      g              : grant_t;
  begin
    old_context    := context;
    old_stage3     := stage3;
    old_write_back := write_back;
    g              := Grant();

    -- stage 3 write
    if stage3.valid then
      assert stage3.tag = retired[stage3.session]
        "events of one session retire out of order";
      context[stage3.session] := stage3.data;
      retired[stage3.session] := (retired[stage3.session] + 1) % COUNT_MOD;
      write_back.valid   := true;
      write_back.session := stage3.session;
      write_back.data    := stage3.data;
    else
      write_back.valid := false;
      undefine write_back.session;
      undefine write_back.data;
    end;

    -- stage 2 forward and compute
    if stage2.valid then
      operand := stage2.data;
      if old_stage3.valid & old_stage3.session = stage2.session then
        cover "forward from stage 3" true;
        operand := old_stage3.data;
      elsif FORWARD_WRITE_BACK & old_write_back.valid
            & old_write_back.session = stage2.session then
        cover "forward from the write-back register" true;
        operand := old_write_back.data;
      end;
      assert operand = stage2.tag "context update lost or applied twice";
      stage3         := stage2;
      stage3.data    := (operand + 1) % COUNT_MOD;
    else
      stage3.valid := false;
      undefine stage3.session;
      undefine stage3.tag;
      undefine stage3.data;
    end;

    -- stage 1 read, old data on a write to the same session
    if stage1.valid then
      stage2      := stage1;
      stage2.data := old_context[stage1.session];
    else
      stage2.valid := false;
      undefine stage2.session;
      undefine stage2.tag;
      undefine stage2.data;
    end;

    -- grant
    if g < SOURCES then
      stage1.valid   := true;
      stage1.session := held[g].session;
      stage1.tag     := granted[held[g].session];
      granted[held[g].session] := (granted[held[g].session] + 1) % COUNT_MOD;
      held[g].valid  := false;
      undefine held[g].session;
    else
      stage1.valid := false;
      undefine stage1.session;
      undefine stage1.tag;
    end;
    undefine stage1.data;

    -- arrivals
    if a0 < SESSIONS then held[0].valid := true; held[0].session := a0; end;
    if a1 < SESSIONS then held[1].valid := true; held[1].session := a1; end;
    if a2 < SESSIONS then held[2].valid := true; held[2].session := a2; end;
    if a3 < SESSIONS then held[3].valid := true; held[3].session := a3; end;

    cover "all four sources wait" forall k : source_t do held[k].valid end;
  end;
endruleset;

-- ---- Start ------------------------------------------------------------------

startstate "reset"
begin
  for k : source_t do
    held[k].valid := false;
    undefine held[k].session;
  end;
  stage1.valid := false;
  undefine stage1.session;
  undefine stage1.tag;
  undefine stage1.data;
  stage2 := stage1;
  stage3 := stage1;
  write_back.valid := false;
  undefine write_back.session;
  undefine write_back.data;
  for s : session_t do
    context[s] := 0;
    granted[s] := 0;
    retired[s] := 0;
  end;
end;

-- ---- Properties -------------------------------------------------------------

invariant "context RAM equals the retired count"
  forall s : session_t do context[s] = retired[s] end;

invariant "context RAM equals the granted count when the session is idle"
  forall s : session_t do !InFlight(s) -> context[s] = granted[s] end;

liveness "every event retires"
  !stage1.valid & !stage2.valid & !stage3.valid
  & forall k : source_t do !held[k].valid end;

-- Load replay protocol between engine and LSU

-- A load is named by its thread and its position among the thread's loads
-- in flight, oldest first. Positions move down at retire, which keeps the
-- order of sequence numbers without their wrap, so states differ only in
-- what the loads do and not in where the ring pointers stand.

const
  THREADS: 2;
  WINDOW: 2;
  MQ_ENTRIES: 3;
  RENAME_GAP: 3;

type
  thread_t: 0..THREADS-1;
  pos_t: 0..WINDOW-1;
  count_t: 0..WINDOW;
  gap_t: 0..RENAME_GAP;
  stage_t: 2..5;
  lsu_stage_t: 2..4;

  -- Flush boundary position plus one, zero for no flush
  flush_t: 0..WINDOW;
  pick_t: 0..THREADS*WINDOW;

  load_state_t: enum { IDLE, QUEUED, ISSUED, MISSED, REFILLED, DONE };
  source_t: enum { NO_SOURCE, NOT_READY, SPECULATIVE, VALID };
  status_t: enum { HIT, MISS, CONFLICT };
  miss_t: enum { NO_MISS, MISS_FRESH, MISS_WAIT };

  load_t: record
    state: load_state_t;
    source: source_t;
    producer: pos_t;
    woken: boolean;
  end;

  tag_t: record
    valid: boolean;
    thread: thread_t;
    pos: pos_t;
    killed: boolean;
  end;

  status_msg_t: record
    valid: boolean;
    thread: thread_t;
    pos: pos_t;
    kind: status_t;
  end;

var
  -- Engine
  load: array[thread_t] of array[pos_t] of load_t;
  count: array[thread_t] of count_t;
  gap: array[thread_t] of gap_t;
  rotate: thread_t;
  issue: tag_t;
  track: array[stage_t] of tag_t;
  status_q: status_msg_t;
  late: tag_t;

  -- LSU
  lsu_pipe: array[lsu_stage_t] of tag_t;
  lsu_miss: array[thread_t] of array[pos_t] of miss_t;

  -- Environment
  drain: boolean;

function kills(f: flush_t; p: pos_t): boolean;
begin
  return f > 0 & p >= f - 1;
end;

function flush_of(f0: flush_t; f1: flush_t; t: thread_t): flush_t;
begin
  if t = 0 then return f0; end;
  return f1;
end;

function pick_thread(p: pick_t): thread_t;
begin
  return (p - 1) / WINDOW;
end;

function pick_pos(p: pick_t): pos_t;
begin
  return (p - 1) % WINDOW;
end;

procedure clear_tag(var x: tag_t);
begin
  x.valid := false;
  undefine x.thread;
  undefine x.pos;
  undefine x.killed;
end;

procedure kill_tag(var x: tag_t);
begin
  x.killed := true;
  undefine x.pos;
end;

procedure free_load(var x: load_t);
begin
  x.state := IDLE;
  undefine x.source;
  undefine x.producer;
  undefine x.woken;
end;

function depends_on(t: thread_t; d: pos_t; p: pos_t): boolean;
begin
  return load[t][d].state != IDLE & load[t][d].source != NO_SOURCE
       & load[t][d].producer = p;
end;

function mq_used(): 0..THREADS*WINDOW;
var n: 0..THREADS*WINDOW;
begin
  n := 0;
  for t: thread_t do
    for p: pos_t do
      if load[t][p].state = QUEUED | load[t][p].state = ISSUED then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Load selectable in this cycle, given the producer cancelled in it
function selectable(t: thread_t; p: pos_t; cancel: boolean; ct: thread_t; cp: pos_t): boolean;
begin
  if load[t][p].state != QUEUED then return false; end;
  if load[t][p].source = NOT_READY then return false; end;
  if load[t][p].source = SPECULATIVE & cancel & ct = t & load[t][p].producer = cp then
    return false;
  end;
  return true;
end;

-- Oldest selectable load of each thread, rotating between threads
function select(cancel: boolean; ct: thread_t; cp: pos_t): pick_t;
var t: thread_t;
begin
  for n: 0..THREADS-1 do
    t := (rotate + n) % THREADS;
    for p: pos_t do
      if p < count[t] then
        if selectable(t, p, cancel, ct, cp) then
          return t * WINDOW + p + 1;
        end;
      end;
    end;
  end;
  return 0;
end;

-- The LSU refills a missed load from S+5 on, unless this cycle's flush
-- kills it
function refill_ok(f0: flush_t; f1: flush_t; refill: pick_t): boolean;
var t: thread_t;
    p: pos_t;
begin
  if refill = 0 then return true; end;
  t := pick_thread(refill);
  p := pick_pos(refill);
  return lsu_miss[t][p] != NO_MISS & !kills(flush_of(f0, f1, t), p);
end;

-- Move a live tag down one position when its thread retires a load
procedure retire_tag(var x: tag_t; t: thread_t);
begin
  if x.valid then
    if x.thread = t & !x.killed then
      assert x.pos > 0 "retired load still in a pipeline";
      x.pos := x.pos - 1;
    end;
  end;
end;

-- Retire the oldest load of a thread
procedure retire(t: thread_t);
begin
  for d: pos_t do
    if depends_on(t, d, 0) then
      assert load[t][d].source = VALID "retired load leaves a dependent waiting";
      load[t][d].source := NO_SOURCE;
      undefine load[t][d].producer;
    end;
  end;
  for p: pos_t do
    if p < WINDOW - 1 then
      load[t][p] := load[t][p + 1];
      lsu_miss[t][p] := lsu_miss[t][p + 1];
      if load[t][p].state != IDLE & load[t][p].source != NO_SOURCE then
        load[t][p].producer := load[t][p].producer - 1;
      end;
    end;
  end;
  free_load(load[t][WINDOW - 1]);
  lsu_miss[t][WINDOW - 1] := NO_MISS;
  count[t] := count[t] - 1;

  retire_tag(issue, t);
  for k: stage_t do
    retire_tag(track[k], t);
  end;
  for k: lsu_stage_t do
    retire_tag(lsu_pipe[k], t);
  end;
  retire_tag(late, t);
  if status_q.valid then
    if status_q.thread = t & !isundefined(status_q.pos) then
      assert status_q.pos > 0 "retired load still has a status";
      status_q.pos := status_q.pos - 1;
    end;
  end;
end;

startstate
begin
  for t: thread_t do
    for p: pos_t do
      free_load(load[t][p]);
      lsu_miss[t][p] := NO_MISS;
    end;
    count[t] := 0;
    gap[t] := 0;
  end;
  rotate := 0;
  clear_tag(issue);
  for k: stage_t do
    clear_tag(track[k]);
  end;
  status_q.valid := false;
  undefine status_q.thread;
  undefine status_q.pos;
  undefine status_q.kind;
  clear_tag(late);
  for k: lsu_stage_t do
    clear_tag(lsu_pipe[k]);
  end;
  drain := false;
end;

-- Dispatch one load at the end of a cycle, optionally on an older load
ruleset t: thread_t; dep: 0..WINDOW do
rule "dispatch"
  !drain & count[t] < WINDOW & gap[t] = 0 & mq_used() < MQ_ENTRIES
  & (dep = 0 | dep - 1 < count[t])
==>
var p: pos_t;
    q: pos_t;
begin
  p := count[t];
  load[t][p].state := QUEUED;
  load[t][p].woken := false;
  if dep = 0 then
    load[t][p].source := NO_SOURCE;
  else
    q := dep - 1;
    load[t][p].producer := q;

    -- Read the producer after this cycle's wakeups and cancels
    if load[t][q].state = DONE then
      load[t][p].source := VALID;
    elsif load[t][q].state = ISSUED & load[t][q].woken then
      load[t][p].source := SPECULATIVE;
    else
      load[t][p].source := NOT_READY;
    end;
  end;
  count[t] := count[t] + 1;
end;
end;

rule "start draining"
  !drain
==>
begin
  drain := true;
end;

rule "resume after drain"
  drain & forall t: thread_t do count[t] = 0 end
==>
begin
  drain := false;
end;

-- One clock cycle
ruleset f0: flush_t; f1: flush_t; kind: status_t; refill: pick_t do
rule "clock"
  (f0 = 0 | f0 - 1 < count[0]) & (f1 = 0 | f1 - 1 < count[1])
  & (!drain | (f0 = 0 & f1 = 0))
  & (lsu_pipe[4].valid | kind = HIT)
  & refill_ok(f0, f1, refill)
==>
var flush: array[thread_t] of flush_t;
    cancel: boolean;
    ct: thread_t;
    cp: pos_t;
    kill_now: boolean;
    pick: pick_t;
    received: tag_t;
    t: thread_t;
    p: pos_t;
    next_pipe: array[lsu_stage_t] of tag_t;
    next_track: array[stage_t] of tag_t;
    next_late: tag_t;
    next_issue: tag_t;
begin
  flush[0] := f0;
  flush[1] := f1;

  -- Check the status against the load the engine sent in S+1
  assert status_q.valid = track[5].valid "status without a load, or load without status";
  cancel := false;
  ct := 0;
  cp := 0;
  if track[5].valid then
    t := track[5].thread;
    if !track[5].killed then
      assert status_q.thread = t & !isundefined(status_q.pos) & status_q.pos = track[5].pos
        "status names another load";
      cancel := !kills(flush[t], track[5].pos) & status_q.kind != HIT;
      if cancel then
        ct := t;
        cp := track[5].pos;
      end;
    end;
  end;

  -- Select from the state at the start of the cycle
  pick := select(cancel, ct, cp);

  -- Apply the status of the load in S+5 unless the load is killed
  if track[5].valid then
    t := track[5].thread;
    cover "status of a killed load" track[5].killed;
    cover "status of a load killed in S+5" !track[5].killed & kills(flush[t], track[5].pos);
    cover "conflict applied" !track[5].killed & !kills(flush[t], track[5].pos) & status_q.kind = CONFLICT;
    if !track[5].killed then
      p := track[5].pos;
      if !kills(flush[t], p) then
        assert load[t][p].state = ISSUED "status for a load that is not in flight";
        assert load[t][p].woken "status for a load that did not wake its dependents";
        load[t][p].woken := false;
        if status_q.kind = HIT then
          load[t][p].state := DONE;
          for d: pos_t do
            if depends_on(t, d, p) & load[t][d].source = SPECULATIVE then
              load[t][d].source := VALID;
            end;
          end;
        else
          if status_q.kind = MISS then
            load[t][p].state := MISSED;
          else
            load[t][p].state := QUEUED;
          end;
          for d: pos_t do
            if depends_on(t, d, p) & load[t][d].source = SPECULATIVE then
              load[t][d].source := NOT_READY;
              if load[t][d].state = ISSUED then
                load[t][d].state := QUEUED;
              end;
            end;
          end;
        end;
      end;
    end;
  end;

  -- Present the issue register on the LD port, dropping cancelled and
  -- flushed loads
  clear_tag(received);
  if issue.valid then
    t := issue.thread;
    p := issue.pos;
    if cancel & ct = t & depends_on(t, p, cp) & load[t][p].state = QUEUED then
      cover "dependent load dropped on the port" true;
    elsif kills(flush[t], p) then
      cover "load on the port killed in the same cycle" true;
    else
      assert load[t][p].state = ISSUED "port carries a load that is not in flight";
      assert load[t][p].source = NO_SOURCE | load[t][p].source = VALID
        "LSU receives a load whose address is not final";
      received.valid := true;
      received.thread := t;
      received.pos := p;
      received.killed := false;
    end;
  end;

  -- Check that the LSU never holds one load twice
  if received.valid & !received.killed then
    for k: lsu_stage_t do
      if lsu_pipe[k].valid & k < 4 then
        if !lsu_pipe[k].killed then
          assert !(lsu_pipe[k].thread = received.thread & lsu_pipe[k].pos = received.pos)
            "LSU receives a load it already holds";
        end;
      end;
    end;
    assert lsu_miss[received.thread][received.pos] = NO_MISS
      "LSU receives a load with a refill outstanding";
  end;

  -- Wake dependents speculatively in S+3
  if track[3].valid & !track[3].killed then
    t := track[3].thread;
    p := track[3].pos;
    assert load[t][p].state = ISSUED "S+3 wakeup for a load that is not in flight";
    load[t][p].woken := true;
    for d: pos_t do
      if depends_on(t, d, p) & load[t][d].source = NOT_READY then
        load[t][d].source := SPECULATIVE;
      end;
    end;
  end;

  -- Wake dependents of a refilled load one cycle after its completion
  if late.valid & !late.killed then
    t := late.thread;
    p := late.pos;
    assert load[t][p].state = REFILLED "late wakeup for a load that was not refilled";
    load[t][p].state := DONE;
    for d: pos_t do
      if depends_on(t, d, p) & load[t][d].source = NOT_READY then
        load[t][d].source := VALID;
      end;
    end;
  end;

  -- Take the refill completion
  clear_tag(next_late);
  if refill > 0 then
    t := pick_thread(refill);
    p := pick_pos(refill);
    assert load[t][p].state = MISSED "refill for a load that did not miss";
    cover "refill in S+5" lsu_miss[t][p] = MISS_FRESH;
    lsu_miss[t][p] := NO_MISS;
    load[t][p].state := REFILLED;
    next_late.valid := true;
    next_late.thread := t;
    next_late.pos := p;
    next_late.killed := false;
  end;

  -- Age the LSU miss entries and drop the flushed ones
  for tt: thread_t do
    for pp: pos_t do
      if lsu_miss[tt][pp] = MISS_FRESH then
        lsu_miss[tt][pp] := MISS_WAIT;
      end;
      if lsu_miss[tt][pp] != NO_MISS & kills(flush[tt], pp) then
        lsu_miss[tt][pp] := NO_MISS;
      end;
    end;
  end;

  -- Present the LSU status of the load in S+4, killed or not
  if lsu_pipe[4].valid then
    t := lsu_pipe[4].thread;
    status_q.valid := true;
    status_q.thread := t;
    status_q.kind := kind;
    if lsu_pipe[4].killed then
      undefine status_q.pos;
    else
      p := lsu_pipe[4].pos;
      status_q.pos := p;
      if kind = MISS & !kills(flush[t], p) then
        assert lsu_miss[t][p] = NO_MISS "LSU miss entry already in use";
        lsu_miss[t][p] := MISS_FRESH;
      end;
    end;
  else
    status_q.valid := false;
    undefine status_q.thread;
    undefine status_q.pos;
    undefine status_q.kind;
  end;

  -- Shift the LSU and engine pipelines, marking flushed loads
  next_pipe[2] := received;
  next_pipe[3] := lsu_pipe[2];
  next_pipe[4] := lsu_pipe[3];
  for k: lsu_stage_t do
    if next_pipe[k].valid then
      if !next_pipe[k].killed then
        if kills(flush[next_pipe[k].thread], next_pipe[k].pos) then
          kill_tag(next_pipe[k]);
        end;
      end;
    end;
  end;
  lsu_pipe := next_pipe;

  next_track[2] := received;
  next_track[3] := track[2];
  next_track[4] := track[3];
  next_track[5] := track[4];
  for k: stage_t do
    if next_track[k].valid then
      if !next_track[k].killed then
        if kills(flush[next_track[k].thread], next_track[k].pos) then
          kill_tag(next_track[k]);
        end;
      end;
    end;
  end;
  track := next_track;

  if next_late.valid then
    if kills(flush[next_late.thread], next_late.pos) then
      clear_tag(next_late);
    end;
  end;
  late := next_late;

  -- Write the issue register unless this cycle's flush kills the load
  clear_tag(next_issue);
  if pick > 0 then
    t := pick_thread(pick);
    p := pick_pos(pick);
    load[t][p].state := ISSUED;
    rotate := (t + 1) % THREADS;
    if !kills(flush[t], p) then
      next_issue.valid := true;
      next_issue.thread := t;
      next_issue.pos := p;
      next_issue.killed := false;
    end;
  end;
  issue := next_issue;

  -- Flush the loads and hold rename of the thread
  cover "both threads flushed in one cycle" f0 > 0 & f1 > 0;
  cover "flush kills a missed load" exists tt: thread_t do exists pp: pos_t do
    load[tt][pp].state = MISSED & kills(flush[tt], pp) end end;
  for tt: thread_t do
    if flush[tt] > 0 then
      for pp: pos_t do
        if kills(flush[tt], pp) then
          free_load(load[tt][pp]);
        end;
      end;
      count[tt] := flush[tt] - 1;
      gap[tt] := RENAME_GAP;
    elsif gap[tt] > 0 then
      gap[tt] := gap[tt] - 1;
    end;
  end;

  -- Retire completed loads from the head
  for tt: thread_t do
    for n: 1..WINDOW do
      if count[tt] > 0 then
        if load[tt][0].state = DONE then
          retire(tt);
        end;
      end;
    end;
  end;
end;
end;

-- Loads are held only in positions below the count
invariant "loads only in the live window"
  forall t: thread_t do
    forall p: pos_t do
      (load[t][p].state != IDLE) = (p < count[t])
    end
  end;

-- A missed load has exactly one refill outstanding in the LSU
invariant "missed load has its LSU miss entry"
  forall t: thread_t do
    forall p: pos_t do
      (load[t][p].state = MISSED) = (lsu_miss[t][p] = MISS_WAIT)
      & (lsu_miss[t][p] = MISS_FRESH -> load[t][p].state = ISSUED)
    end
  end;

-- Engine and LSU agree on the loads in flight
invariant "engine and LSU track the same loads"
  forall k: lsu_stage_t do
    lsu_pipe[k].valid = track[k].valid
    & (lsu_pipe[k].valid -> lsu_pipe[k].thread = track[k].thread
                            & lsu_pipe[k].killed = track[k].killed)
    & (lsu_pipe[k].valid & !lsu_pipe[k].killed -> lsu_pipe[k].pos = track[k].pos)
  end;

-- Without flushes, every load completes
liveness "drains without flushes"
  drain & forall t: thread_t do count[t] = 0 end;

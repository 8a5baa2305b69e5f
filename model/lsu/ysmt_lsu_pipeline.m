-- LSU load and store pipelines, cycle by cycle

-- One thread runs a program of up to three loads, stores and fences on
-- one word, with two load-queue and two store-queue entries. Another thread's
-- drain writes, evictions, external writes and fills come as one
-- environment event per cycle. Each rule is one clock: it reads the
-- registers at the start of the cycle and writes them at its end.

const
  OPS: 3;
  LQ_SIZE: 2;
  SQ_SIZE: 2;
  REMOTE_WRITES: 1;
  DISTURBANCES: 1;
  MISPREDICTS: 1;
  REFETCH_LIMIT: 8;
  LAST_VERSION: 7;

  -- Program choices per position: none, load, store, partial store, fence
  CHOICES: 5;
  PROGRAMS: 125;

  -- Environment events
  NOTHING: 0;
  REMOTE_WRITE: 1;
  EVICT: 2;
  EXTERNAL_WRITE: 3;
  FILL: 4;
  READ_BUSY: 5;
  READ_CONFLICT: 6;
  WRITE_BUSY: 7;
  EVENTS: 8;

type
  op_t: 0..OPS-1;
  slot_t: 0..OPS;
  program_t: 0..PROGRAMS-1;
  choice_t: 0..CHOICES-1;
  event_t: 0..EVENTS-1;
  version_t: 0..LAST_VERSION;

  kind_t: enum { NONE, LOAD, STORE, PARTIAL, FENCE };

  -- Load: WAIT, PIPE (M or W), PARKED, DONE (performed), COMMIT.
  -- Store: WAIT, PIPE (M), DONE (searched), COMMIT, SENT, DRAIN_PARKED,
  -- PERF, RELEASED. Fence: DONE, COMMIT, PERF (passed), RELEASED.
  phase_t: enum { IDLE, WAIT, PIPE, PARKED, DONE, COMMIT, SENT, DRAIN_PARKED,
                  PERF, RELEASED };
  answer_t: enum { HIT, FORWARD, MISS, BUSY, CONFLICT, FENCE_WAIT,
                   CAREFUL_WAIT, OVERLAP_WAIT };
  write_answer_t: enum { DONE_ANSWER, MISS_ANSWER, BUSY_ANSWER };
  careful_t: enum { NORMAL, ARMED, ENDING };

  op_state_t: record
    phase: phase_t;
    answer: answer_t;
    woken: boolean;
    changed: boolean;
    refetch: boolean;
    from_entry: boolean;
    waits_for: op_t;
    source: op_t;
    stale: boolean;
    version: version_t;
  end;

  stage_t: record
    valid: boolean;
    op: op_t;
  end;

  write_t: record
    valid: boolean;
    first: op_t;
    last: op_t;
    answer: write_answer_t;
    woken: boolean;
  end;

var
  program: array[op_t] of kind_t;

  op: array[op_t] of op_state_t;
  dispatched: slot_t;
  committed: slot_t;
  careful: careful_t;
  recorded: op_t;
  first_after: op_t;

  -- Pipeline registers
  load_m: stage_t;
  load_w: stage_t;
  store_m: stage_t;
  write_w: write_t;

  -- Cache and environment
  present: boolean;
  fill_owed: boolean;
  any_fill_owed: boolean;
  version: version_t;
  remote_writes: 0..REMOTE_WRITES;
  disturbances: 0..DISTURBANCES;
  mispredicts: 0..MISPREDICTS;
  refetches: 0..REFETCH_LIMIT;

  -- Toggled once the program has finished, which is not a deadlock
  rest: boolean;

  -- Ghost: the thread's own stores in memory, newest version read, and the
  -- micro-op dispatched again after its own refetch flush
  in_memory: array[op_t] of boolean;
  protected: array[op_t] of boolean;
  last_version: version_t;

function decode(p: program_t; i: op_t): choice_t;
var q: program_t;
begin
  q := p;
  for j: op_t do
    if j < i then q := q / CHOICES; end;
  end;
  return q % CHOICES;
end;

function valid_program(p: program_t): boolean;
var c: choice_t;
begin
  if decode(p, 0) = 0 then return false; end;
  for i: op_t do
    c := decode(p, i);
    if c = 0 & i < OPS - 1 then
      if decode(p, i + 1) != 0 then return false; end;
    end;
    if c = 4 then
      if i = 0 | i = OPS - 1 then return false; end;
      if decode(p, i + 1) = 0 | decode(p, i + 1) = 4 then return false; end;
    end;
  end;
  return true;
end;

function is_load(i: op_t): boolean;
begin
  return program[i] = LOAD;
end;

function is_store(i: op_t): boolean;
begin
  return program[i] = STORE | program[i] = PARTIAL;
end;

procedure clear_op(var x: op_state_t);
begin
  x.phase := IDLE;
  undefine x.answer;
  undefine x.woken;
  undefine x.changed;
  undefine x.refetch;
  undefine x.from_entry;
  undefine x.waits_for;
  undefine x.source;
  undefine x.stale;
  undefine x.version;
end;

procedure clear_stage(var x: stage_t);
begin
  x.valid := false;
  undefine x.op;
end;

-- Load with its reading mark (registered at the end of M) or performed
function reading(j: op_t): boolean;
begin
  if !is_load(j) then return false; end;
  if op[j].phase = DONE then return true; end;
  if op[j].phase = PIPE & load_w.valid then
    if load_w.op = j then
      return op[j].answer = HIT | op[j].answer = FORWARD | op[j].answer = MISS
           | op[j].answer = BUSY | op[j].answer = CONFLICT;
    end;
  end;
  return false;
end;

-- A store's address is written at the end of its A cycle
function address_known(j: op_t): boolean;
begin
  return op[j].phase != IDLE & op[j].phase != WAIT;
end;

function store_performed(j: op_t): boolean;
begin
  return op[j].phase = PERF | op[j].phase = RELEASED;
end;

function fence_blocks(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & program[j] = FENCE & !store_performed(j) then return true; end;
  end;
  return false;
end;

function careful_blocks(i: op_t): boolean;
begin
  if careful = NORMAL then return false; end;
  for j: op_t do
    if j < i then
      if is_store(j) & !address_known(j) then return true; end;
      if is_load(j) & op[j].phase != DONE & op[j].phase != COMMIT then return true; end;
    end;
  end;
  return false;
end;

function parked_ready(i: op_t): boolean;
begin
  if op[i].phase != PARKED then return false; end;
  switch op[i].answer
  case MISS, BUSY, OVERLAP_WAIT, CONFLICT:
    return op[i].woken;
  case FENCE_WAIT:
    return !fence_blocks(i);
  case CAREFUL_WAIT:
    return !careful_blocks(i);
  else
    return true;
  end;
end;

function oldest_ready_parked(): slot_t;
begin
  for j: op_t do
    if is_load(j) & parked_ready(j) then return j; end;
  end;
  return OPS;
end;

-- Store with its address written and not yet performed
function forward_source(j: op_t): boolean;
begin
  return is_store(j) & address_known(j) & !store_performed(j);
end;

function load_entries(): 0..OPS;
var n: 0..OPS;
begin
  n := 0;
  for j: op_t do
    if is_load(j) & op[j].phase != IDLE & op[j].phase != COMMIT then n := n + 1; end;
  end;
  return n;
end;

function store_entries(): 0..OPS;
var n: 0..OPS;
begin
  n := 0;
  for j: op_t do
    if (is_store(j) | program[j] = FENCE)
       & op[j].phase != IDLE & op[j].phase != RELEASED then
      n := n + 1;
    end;
  end;
  return n;
end;

function finished(): boolean;
begin
  for j: op_t do
    if is_load(j) & op[j].phase != COMMIT then return false; end;
    if (is_store(j) | program[j] = FENCE) & op[j].phase != RELEASED then return false; end;
  end;
  return true;
end;

function first_access_from(b: op_t): slot_t;
begin
  for j: op_t do
    if j >= b & (is_load(j) | is_store(j)) then return j; end;
  end;
  return OPS;
end;

-- Oldest committed store the drain may send, and the end of its merge
function drain_first(): slot_t;
begin
  if write_w.valid then return OPS; end;
  for j: op_t do
    if program[j] = FENCE & !store_performed(j) then return OPS; end;
    if is_store(j) then
      if op[j].phase = SENT | op[j].phase = DRAIN_PARKED then return OPS; end;
      if op[j].phase = COMMIT then return j; end;
    end;
  end;
  return OPS;
end;

function drain_last(f: op_t): op_t;
var e: op_t;
    open: boolean;
begin
  e := f;
  open := true;
  for j: op_t do
    if j > f & open then
      if is_store(j) & op[j].phase = COMMIT then e := j; else open := false; end;
    end;
  end;
  return e;
end;

ruleset p: program_t do
startstate "program"
var c: choice_t;
begin
  for i: op_t do
    c := decode(p, i);
    if !valid_program(p) then c := 0; end;
    switch c
    case 0: program[i] := NONE;
    case 1: program[i] := LOAD;
    case 2: program[i] := STORE;
    case 3: program[i] := PARTIAL;
    case 4: program[i] := FENCE;
    end;
    clear_op(op[i]);
    in_memory[i] := false;
    protected[i] := false;
  end;
  if !valid_program(p) then program[0] := LOAD; end;
  dispatched := 0;
  committed := 0;
  careful := NORMAL;
  undefine recorded;
  undefine first_after;
  clear_stage(load_m);
  clear_stage(load_w);
  clear_stage(store_m);
  write_w.valid := false;
  undefine write_w.first;
  undefine write_w.last;
  undefine write_w.answer;
  undefine write_w.woken;
  present := false;
  fill_owed := false;
  any_fill_owed := false;
  version := 0;
  remote_writes := 0;
  disturbances := 0;
  mispredicts := 0;
  refetches := 0;
  last_version := 0;
  rest := false;
end;
end;

procedure record_refetch(i: op_t);
begin
  assert !protected[i] "refetched micro-op refetched again after its flush";
  assert refetches < REFETCH_LIMIT "refetch repeats without progress";
  refetches := refetches + 1;
  if careful = ARMED then
    if i < recorded then recorded := i; end;
  else
    careful := ARMED;
    recorded := i;
    undefine first_after;
  end;
end;

-- End careful mode when the first access after the refetch flush performs
procedure performed(i: op_t);
begin
  if careful = ENDING then
    if first_after = i then
      careful := NORMAL;
      undefine recorded;
      undefine first_after;
    end;
  end;
end;

procedure flush(b: op_t);
var f: slot_t;
begin
  assert b >= committed "flush kills a committed micro-op";
  for j: op_t do
    if j >= b then clear_op(op[j]); end;
  end;
  dispatched := b;
  f := first_access_from(b);
  if careful = ARMED & b <= recorded | careful = ENDING & b <= first_after then
    if f = OPS then
      careful := NORMAL;
      undefine recorded;
      undefine first_after;
    else
      careful := ENDING;
      first_after := f;
    end;
  end;
end;

-- Pass fences and release store-queue entries in program order
procedure settle();
var older_done: boolean;
    older_released: boolean;
begin
  older_done := true;
  older_released := true;
  for j: op_t do
    if is_store(j) | program[j] = FENCE then
      if program[j] = FENCE & op[j].phase = COMMIT & older_done then
        op[j].phase := PERF;
      end;
      if op[j].phase = PERF & older_released then
        op[j].phase := RELEASED;
      end;
      older_done := older_done & store_performed(j);
      older_released := older_released & op[j].phase = RELEASED;
    end;
  end;
end;

function head_ready(): boolean;
begin
  if committed >= dispatched then return false; end;
  return op[committed].phase = DONE;
end;

function event_allowed(ev: event_t): boolean;
begin
  switch ev
  case NOTHING: return true;
  case REMOTE_WRITE: return remote_writes < REMOTE_WRITES;
  case EVICT: return present & disturbances < DISTURBANCES;
  case EXTERNAL_WRITE: return disturbances < DISTURBANCES;
  case FILL: return !present | any_fill_owed;
  case READ_BUSY, READ_CONFLICT: return load_m.valid & disturbances < DISTURBANCES;
  case WRITE_BUSY: return drain_first() < OPS & disturbances < DISTURBANCES;
  else return false;
  end;
end;

-- Mispredict of a younger micro-op, between two cycles
ruleset b: op_t do
rule "mispredict flush"
  mispredicts < MISPREDICTS & b >= committed & b < dispatched
==>
begin
  mispredicts := mispredicts + 1;
  refetches := 0;
  flush(b);
  for j: op_t do
    if j >= b then protected[j] := false; end;
  end;
  if load_m.valid then
    if load_m.op >= b then clear_stage(load_m); end;
  end;
  if load_w.valid then
    if load_w.op >= b then clear_stage(load_w); end;
  end;
  if store_m.valid then
    if store_m.op >= b then clear_stage(store_m); end;
  end;
end;
end;

-- One clock cycle
ruleset ld: slot_t; st: slot_t; ev: event_t do
rule "clock"
  (ld = OPS | is_load(ld) & op[ld].phase = WAIT)
  & (st = OPS | is_store(st) & op[st].phase = WAIT)
  & event_allowed(ev)
==>
var fill_now: boolean;
    commit: boolean;
    marks: array[op_t] of boolean;
    performs: array[op_t] of boolean;
    w_op: slot_t;
    m_op: slot_t;
    m_answer: answer_t;
    m_source: slot_t;
    m_refetch: boolean;
    m_stale: boolean;
    m_waits: slot_t;
    s_op: slot_t;
    s_stale: boolean;
    d_first: slot_t;
    d_last: op_t;
    d_answer: write_answer_t;
    pick: slot_t;
    kill_from: slot_t;
    h: op_t;
    next_load_m: stage_t;
    next_load_w: stage_t;
    next_store_m: stage_t;
begin
  fill_now := ev = FILL;

  -- The core commits a completed head, or empties the thread at a refetch
  commit := head_ready();
  kill_from := OPS;
  if commit then
    if program[committed] != FENCE & op[committed].refetch then
      kill_from := committed;
    end;
  end;

  -- Loads marked changed by this cycle's snoop: the registered marks and
  -- the load in M, whose read in this cycle returns the old data
  for j: op_t do
    marks[j] := (ev = REMOTE_WRITE | ev = EVICT | ev = EXTERNAL_WRITE)
              & (reading(j) | load_m.valid & load_m.op = j);
  end;

  -- Stores the write answered this cycle performs
  for j: op_t do
    performs[j] := false;
  end;
  if write_w.valid then
    if write_w.answer = DONE_ANSWER then
      for j: op_t do
        if j >= write_w.first & j <= write_w.last then performs[j] := true; end;
      end;
    end;
  end;

  -- Load M: decide from the registers at the start of the cycle
  m_op := OPS;
  if load_m.valid then
    m_op := load_m.op;
    m_source := OPS;
    for j: op_t do
      if j < m_op & forward_source(j) then m_source := j; end;
    end;
    m_refetch := false;
    m_stale := false;
    m_waits := OPS;
    if fence_blocks(m_op) then
      m_answer := FENCE_WAIT;
    elsif careful_blocks(m_op) then
      m_answer := CAREFUL_WAIT;
    elsif m_source < OPS & program[m_source] = PARTIAL then
      m_answer := OVERLAP_WAIT;
      m_waits := m_source;
    elsif m_source < OPS then
      m_answer := FORWARD;
    elsif ev = READ_BUSY then
      m_answer := BUSY;
    elsif ev = READ_CONFLICT then
      m_answer := CONFLICT;
    elsif present then
      m_answer := HIT;
    else
      m_answer := MISS;
    end;

    -- Ghost: an older store whose bytes the load did not take
    if m_answer = HIT | m_answer = FORWARD then
      for j: op_t do
        if j < m_op & is_store(j) & !in_memory[j] & (m_source = OPS | j > m_source) then
          m_stale := true;
        end;
      end;

      -- Load-queue search: younger loads on the line marked changed
      for j: op_t do
        if j > m_op & reading(j) then
          if op[j].changed then m_refetch := true; end;
        end;
      end;
    end;
  end;

  -- Store M: search younger loads that read without this store's bytes
  s_op := OPS;
  s_stale := false;
  if store_m.valid then
    s_op := store_m.op;
    for j: op_t do
      if j > s_op & reading(j) then
        if isundefined(op[j].source) then
          s_stale := true;
        elsif op[j].source < s_op then
          s_stale := true;
        end;
      end;
    end;
  end;

  -- Drain request from the registered queue state
  d_first := drain_first();
  if d_first < OPS then
    d_last := drain_last(d_first);
    if ev = WRITE_BUSY then
      d_answer := BUSY_ANSWER;
    elsif present then
      d_answer := DONE_ANSWER;
    else
      d_answer := MISS_ANSWER;
    end;
  end;

  -- Pick of a parked load for a cycle without a new load
  pick := OPS;
  if ld = OPS then pick := oldest_ready_parked(); end;

  -- Load W: status, completion or park
  w_op := OPS;
  if load_w.valid then
    w_op := load_w.op;
    switch op[w_op].answer
    case HIT, FORWARD:
      op[w_op].phase := DONE;
      undefine op[w_op].woken;
      undefine op[w_op].waits_for;
      undefine op[w_op].from_entry;
      if w_op < kill_from then
        if op[w_op].refetch then record_refetch(w_op); end;
        performed(w_op);
      end;
    case CONFLICT:
      if op[w_op].from_entry then
        op[w_op].phase := PARKED;
        op[w_op].woken := true;
        undefine op[w_op].changed;
      else
        clear_op(op[w_op]);
        op[w_op].phase := WAIT;
      end;
    else
      op[w_op].phase := PARKED;
      undefine op[w_op].changed;
      undefine op[w_op].refetch;
      if (op[w_op].answer = MISS | op[w_op].answer = BUSY) & fill_now then
        op[w_op].woken := true;
      end;
      if op[w_op].answer = OVERLAP_WAIT then
        if performs[op[w_op].waits_for] then op[w_op].woken := true; end;
      end;
      if op[w_op].answer = FENCE_WAIT | op[w_op].answer = CAREFUL_WAIT then
        undefine op[w_op].woken;
      end;
    end;
  end;

  -- Load M: register the outcome for W
  if m_op < OPS then
    op[m_op].answer := m_answer;
    op[m_op].woken := false;
    op[m_op].changed := false;
    op[m_op].refetch := m_refetch;
    op[m_op].stale := m_stale;
    if m_answer = HIT then
      op[m_op].version := version;
    else
      undefine op[m_op].version;
    end;
    if m_answer = FORWARD then
      op[m_op].source := m_source;
    else
      undefine op[m_op].source;
    end;
    if m_answer = OVERLAP_WAIT then
      op[m_op].waits_for := m_waits;
      if performs[m_waits] then op[m_op].woken := true; end;
    else
      undefine op[m_op].waits_for;
    end;
    if (m_answer = MISS | m_answer = BUSY) & fill_now then
      op[m_op].woken := true;
    end;
    if m_answer = MISS then fill_owed := true; end;
    if m_answer = BUSY then any_fill_owed := true; disturbances := disturbances + 1; end;
    if m_answer = CONFLICT then disturbances := disturbances + 1; end;
    if m_answer != HIT & m_answer != FORWARD then
      undefine op[m_op].refetch;
      undefine op[m_op].stale;
    end;
  end;

  -- Store M: the store completes, with refetch when the search hit
  if s_op < OPS then
    op[s_op].phase := DONE;
    op[s_op].refetch := s_stale;
    if s_op < kill_from then
      if s_stale then record_refetch(s_op); end;
      performed(s_op);
    end;
  end;

  -- Drain answer for last cycle's write
  if write_w.valid then
    for j: op_t do
      if j >= write_w.first & j <= write_w.last then
        assert op[j].phase = SENT "write answer for a store not sent";
        switch write_w.answer
        case DONE_ANSWER:
          op[j].phase := PERF;
            else
          if fill_now | write_w.woken then
            op[j].phase := COMMIT;
          else
            op[j].phase := DRAIN_PARKED;
            op[j].answer := write_w.answer = MISS_ANSWER ? MISS : BUSY;
          end;
        end;
      end;
    end;
    for j: op_t do
      if op[j].phase = PARKED & op[j].answer = OVERLAP_WAIT then
        if performs[op[j].waits_for] then op[j].woken := true; end;
      end;
    end;
  end;

  -- Drain request; a write answered done is in memory from the next cycle
  write_w.valid := false;
  undefine write_w.first;
  undefine write_w.last;
  undefine write_w.answer;
  undefine write_w.woken;
  if d_first < OPS then
    write_w.valid := true;
    write_w.first := d_first;
    write_w.last := d_last;
    write_w.answer := d_answer;
    if d_answer != DONE_ANSWER then write_w.woken := fill_now; end;
    for j: op_t do
      if j >= d_first & j <= d_last then
        op[j].phase := SENT;
        if d_answer = DONE_ANSWER then in_memory[j] := true; end;
      end;
    end;
    switch d_answer
    case DONE_ANSWER: version := version + 1;
    case MISS_ANSWER: fill_owed := true;
    case BUSY_ANSWER: any_fill_owed := true; disturbances := disturbances + 1;
    end;
  end;

  -- Environment event
  switch ev
  case REMOTE_WRITE:
    remote_writes := remote_writes + 1;
    version := version + 1;
  case EVICT:
    disturbances := disturbances + 1;
    present := false;
  case EXTERNAL_WRITE:
    disturbances := disturbances + 1;
    present := false;
    version := version + 1;
  case FILL:
    present := true;
    fill_owed := false;
    any_fill_owed := false;
    for j: op_t do
      if op[j].phase = PARKED & (op[j].answer = MISS | op[j].answer = BUSY) then
        op[j].woken := true;
      end;
      if op[j].phase = DRAIN_PARKED then
        op[j].phase := COMMIT;
        undefine op[j].answer;
      end;
    end;
  end;
  for j: op_t do
    if marks[j] & (op[j].phase = DONE | op[j].phase = PIPE) then
      op[j].changed := true;
    end;
  end;

  -- Commit, unless the head is refetched
  if commit then
    h := committed;
    if kill_from > h then
      if is_load(h) then
        assert !op[h].stale "store search missed a load that read a stale value";
        if isundefined(op[h].source) then
          assert op[h].version >= last_version "changed mark missed";
          last_version := op[h].version;
        end;
      end;
      op[h].phase := COMMIT;
      protected[h] := false;
      undefine op[h].refetch;
      undefine op[h].changed;
      undefine op[h].stale;
      undefine op[h].version;
      undefine op[h].source;
      undefine op[h].answer;
      committed := committed + 1;
    end;
  end;

  -- Next pipeline registers: a new load or the pick enters A
  clear_stage(next_load_w);
  if m_op < OPS then
    next_load_w.valid := true;
    next_load_w.op := m_op;
  end;
  clear_stage(next_load_m);
  if ld < OPS then
    op[ld].phase := PIPE;
    op[ld].from_entry := false;
    next_load_m.valid := true;
    next_load_m.op := ld;
  elsif pick < OPS then
    op[pick].phase := PIPE;
    op[pick].from_entry := true;
    undefine op[pick].answer;
    undefine op[pick].woken;
    undefine op[pick].waits_for;
    next_load_m.valid := true;
    next_load_m.op := pick;
  end;
  clear_stage(next_store_m);
  if st < OPS then
    op[st].phase := PIPE;
    next_store_m.valid := true;
    next_store_m.op := st;
  end;

  -- Flush: killed micro-ops leave the queues and the pipelines
  if kill_from < OPS then
    flush(kill_from);
    for j: op_t do
      protected[j] := j = kill_from;
    end;
    if next_load_m.valid then
      if next_load_m.op >= kill_from then clear_stage(next_load_m); end;
    end;
    if next_load_w.valid then
      if next_load_w.op >= kill_from then clear_stage(next_load_w); end;
    end;
    if next_store_m.valid then
      if next_store_m.op >= kill_from then clear_stage(next_store_m); end;
    end;
  end;
  load_m := next_load_m;
  load_w := next_load_w;
  store_m := next_store_m;

  settle();

  -- Dispatch one micro-op when an entry is free
  if kill_from = OPS & dispatched < OPS then
    if program[dispatched] != NONE then
      if program[dispatched] = FENCE then
        if store_entries() < SQ_SIZE then
          op[dispatched].phase := DONE;
          dispatched := dispatched + 1;
        end;
      elsif is_load(dispatched) then
        if load_entries() < LQ_SIZE then
          op[dispatched].phase := WAIT;
          dispatched := dispatched + 1;
        end;
      elsif store_entries() < SQ_SIZE then
        op[dispatched].phase := WAIT;
        dispatched := dispatched + 1;
      end;
    end;
  end;

end;
end;

rule "finished"
  finished()
==>
begin
  rest := !rest;
end;

invariant "no lost wakeup"
  forall j: op_t do
    (op[j].phase = PARKED & op[j].answer = MISS & !op[j].woken -> fill_owed)
    & (op[j].phase = PARKED & op[j].answer = BUSY & !op[j].woken -> any_fill_owed)
    & (op[j].phase = PARKED & op[j].answer = OVERLAP_WAIT & !op[j].woken
       -> !store_performed(op[j].waits_for))
    & (op[j].phase = DRAIN_PARKED & op[j].answer = MISS -> fill_owed)
    & (op[j].phase = DRAIN_PARKED & op[j].answer = BUSY -> any_fill_owed)
  end;

invariant "no entry or credit lost"
  load_entries() <= LQ_SIZE & store_entries() <= SQ_SIZE
  & (finished() -> load_entries() = 0 & store_entries() = 0);

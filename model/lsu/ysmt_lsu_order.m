-- LSU ordering protocol

-- Two threads run programs of one or two loads and stores on two words,
-- with a fence between them or not, beside an external writer. A micro-op is named by its thread and
-- its position in the program, and a flush at position b kills b and every
-- later position, which the core then dispatches again as new micro-ops.
-- Every access covers a whole word.

const
  THREADS: 2;
  OPS: 3;
  WORDS: 2;
  LQ_SIZE: 2;
  SQ_SIZE: 2;
  EXTERNAL_WRITES: 1;
  REFETCH_LIMIT: 4;

  -- Write names: 0 is the initial value, then one per store, then external
  FIRST_EXTERNAL: THREADS * OPS + 1;
  LAST_WRITE: THREADS * OPS + EXTERNAL_WRITES;
  LAST_TIME: THREADS * OPS + EXTERNAL_WRITES;

  -- Program choices per position: none, load or store of a word, fence
  CHOICES: 6;
  PROGRAMS: 216;

type
  thread_t: 0..THREADS-1;
  op_t: 0..OPS-1;
  word_t: 0..WORDS-1;
  write_t: 0..LAST_WRITE;
  time_t: 0..LAST_TIME;
  program_t: 0..PROGRAMS-1;
  choice_t: 0..CHOICES-1;

  kind_t: enum { NONE, LOAD, STORE, FENCE };

  -- Micro-op phases. A load goes WAIT, READING, DONE, COMMIT with PARKED
  -- between executions. A store goes WAIT, DONE (address known), COMMIT,
  -- SENT, PERF, RELEASED with DRAIN_PARKED after a miss answer. A
  -- fence goes DONE, COMMIT, PERF (passed), RELEASED.
  phase_t: enum { IDLE, WAIT, PARKED, READING, DONE, COMMIT, SENT,
                  DRAIN_PARKED, PERF, RELEASED };

  -- Outcome of a load's M cycle, kept as its park reason
  answer_t: enum { HIT, FORWARD, MISS, FENCE_WAIT, CAREFUL_WAIT };
  write_answer_t: enum { DONE_ANSWER, MISS_ANSWER };
  careful_t: enum { NORMAL, ARMED, ENDING };

  op_desc_t: record
    kind: kind_t;
    word: word_t;
  end;

  op_state_t: record
    phase: phase_t;
    answer: answer_t;
    write_answer: write_answer_t;
    woken: boolean;
    changed: boolean;
    refetch: boolean;
    value: write_t;
    ordered: boolean;
    source: op_t;
  end;

var
  -- Programs, fixed at the start
  program: array[thread_t] of array[op_t] of op_desc_t;
  one_line: boolean;

  -- Core and LSU
  op: array[thread_t] of array[op_t] of op_state_t;
  dispatched: array[thread_t] of 0..OPS;
  committed: array[thread_t] of 0..OPS;
  careful: array[thread_t] of careful_t;
  recorded: array[thread_t] of op_t;
  first_after: array[thread_t] of op_t;

  -- Cache and memory
  present: array[word_t] of boolean;
  fill_owed: array[word_t] of boolean;
  memory: array[word_t] of write_t;

  -- Environment budgets
  external_writes: 0..EXTERNAL_WRITES;
  refetches: array[thread_t] of 0..REFETCH_LIMIT;

  -- Ghost order of performed writes
  now: time_t;
  performed_at: array[write_t] of time_t;

function line(w: word_t): word_t;
begin
  if one_line then return 0; end;
  return w;
end;

function kind(t: thread_t; i: op_t): kind_t;
begin
  return program[t][i].kind;
end;

function word(t: thread_t; i: op_t): word_t;
begin
  return program[t][i].word;
end;

function store_name(t: thread_t; i: op_t): write_t;
begin
  return 1 + t * OPS + i;
end;

function decode(p: program_t; i: op_t): choice_t;
begin
  if i = 0 then return p % CHOICES; end;
  if i = 1 then return (p / CHOICES) % CHOICES; end;
  return p / (CHOICES * CHOICES);
end;

-- Programs are canonical: no gap, fences only between two accesses, and
-- at most two accesses
function valid_program(p: program_t): boolean;
var c: choice_t;
begin
  if decode(p, 0) = 0 then return false; end;
  if decode(p, 2) != 0 & decode(p, 1) != 5 then return false; end;
  for i: op_t do
    c := decode(p, i);
    if c = 0 & i < OPS - 1 then
      if decode(p, i + 1) != 0 then return false; end;
    end;
    if c = 5 then
      if i = 0 | i = OPS - 1 then return false; end;
      if decode(p, i + 1) = 0 | decode(p, i + 1) = 5 then return false; end;
    end;
  end;
  return true;
end;

-- The same program with the two words swapped
function swap_words(p: program_t): program_t;
var c: choice_t;
    q: program_t;
    m: program_t;
begin
  q := 0;
  m := 1;
  for i: op_t do
    c := decode(p, i);
    if c >= 1 & c <= 4 then
      if c % 2 = 1 then c := c + 1; else c := c - 1; end;
    end;
    q := q + c * m;
    if i < OPS - 1 then m := m * CHOICES; end;
  end;
  return q;
end;

function uses_both_words(p0: program_t; p1: program_t): boolean;
var seen: array[word_t] of boolean;
    c: choice_t;
begin
  for w: word_t do seen[w] := false; end;
  for i: op_t do
    c := decode(p0, i);
    if c >= 1 & c <= 4 then seen[(c - 1) % 2] := true; end;
    c := decode(p1, i);
    if c >= 1 & c <= 4 then seen[(c - 1) % 2] := true; end;
  end;
  return seen[0] & seen[1];
end;

-- One representative per swap of threads and of words
function canonical(p0: program_t; p1: program_t): boolean;
begin
  if !valid_program(p0) | !valid_program(p1) then return false; end;
  if p1 < p0 then return false; end;
  if swap_words(p0) < p0 then return false; end;
  if swap_words(p0) = p0 & swap_words(p1) < p1 then return false; end;
  if swap_words(p1) < p0 then return false; end;
  if swap_words(p1) = p0 & swap_words(p0) < p1 then return false; end;
  return true;
end;

procedure clear_op(var x: op_state_t);
begin
  x.phase := IDLE;
  undefine x.answer;
  undefine x.write_answer;
  undefine x.woken;
  undefine x.changed;
  undefine x.refetch;
  undefine x.value;
  undefine x.ordered;
  undefine x.source;
end;

-- A load that has read a value and can still return it
function reading(t: thread_t; j: op_t): boolean;
begin
  if kind(t, j) != LOAD then return false; end;
  if op[t][j].phase = DONE then return true; end;
  return op[t][j].phase = READING
       & (op[t][j].answer = HIT | op[t][j].answer = FORWARD
          | op[t][j].answer = MISS);
end;

function load_performed(t: thread_t; j: op_t): boolean;
begin
  return op[t][j].phase = DONE | op[t][j].phase = COMMIT;
end;

function address_known(t: thread_t; j: op_t): boolean;
begin
  return op[t][j].phase != IDLE & op[t][j].phase != WAIT;
end;

-- Store with its address written and not yet performed
function forward_source(t: thread_t; j: op_t): boolean;
begin
  return kind(t, j) = STORE
       & (op[t][j].phase = DONE | op[t][j].phase = COMMIT
          | op[t][j].phase = SENT | op[t][j].phase = DRAIN_PARKED);
end;

function store_queue_done(t: thread_t; j: op_t): boolean;
begin
  return op[t][j].phase = PERF | op[t][j].phase = RELEASED;
end;

function fence_blocks(t: thread_t; i: op_t): boolean;
begin
  for j: op_t do
    if j < i & kind(t, j) = FENCE & !store_queue_done(t, j) then
      return true;
    end;
  end;
  return false;
end;

function careful_blocks(t: thread_t; i: op_t): boolean;
begin
  if careful[t] = NORMAL then return false; end;
  for j: op_t do
    if j < i then
      if kind(t, j) = STORE & !address_known(t, j) then return true; end;
      if kind(t, j) = LOAD & !load_performed(t, j) then return true; end;
    end;
  end;
  return false;
end;

function parked_ready(t: thread_t; i: op_t): boolean;
var a: answer_t;
begin
  a := op[t][i].answer;
  if a = MISS then return op[t][i].woken; end;
  if a = FENCE_WAIT then return !fence_blocks(t, i); end;
  if a = CAREFUL_WAIT then return !careful_blocks(t, i); end;
  return true;
end;

-- Younger load of the thread on the line marked changed, performed or
-- still between its M and W
function changed_younger(t: thread_t; i: op_t): boolean;
begin
  for j: op_t do
    if j > i & reading(t, j) then
      if line(word(t, j)) = line(word(t, i)) & op[t][j].changed then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Mark loads on a line changed, all threads or all but one
procedure mark_line(l: word_t; all: boolean; writer: thread_t);
begin
  for t: thread_t do
    if all | t != writer then
      for j: op_t do
        if reading(t, j) then
          if line(word(t, j)) = l then
            op[t][j].changed := true;
          end;
        end;
      end;
    end;
  end;
end;

procedure record_refetch(t: thread_t; i: op_t);
begin
  assert refetches[t] < REFETCH_LIMIT "refetch repeats without progress";
  refetches[t] := refetches[t] + 1;
  if careful[t] = ARMED then
    if i < recorded[t] then recorded[t] := i; end;
  else
    careful[t] := ARMED;
    recorded[t] := i;
    undefine first_after[t];
  end;
end;

-- End careful mode when the first access after the refetch flush performs
procedure performed(t: thread_t; i: op_t);
begin
  if careful[t] = ENDING then
    if first_after[t] = i then
      careful[t] := NORMAL;
      undefine recorded[t];
      undefine first_after[t];
    end;
  end;
end;

function first_access_from(t: thread_t; b: op_t): 0..OPS;
begin
  for j: op_t do
    if j >= b & (kind(t, j) = LOAD | kind(t, j) = STORE) then return j; end;
  end;
  return OPS;
end;

procedure flush(t: thread_t; b: op_t);
var f: 0..OPS;
begin
  assert b >= committed[t] "flush kills a committed micro-op";
  for j: op_t do
    if j >= b then clear_op(op[t][j]); end;
  end;
  dispatched[t] := b;
  f := first_access_from(t, b);
  if careful[t] = ARMED & b <= recorded[t]
     | careful[t] = ENDING & b <= first_after[t] then
    if f = OPS then
      careful[t] := NORMAL;
      undefine recorded[t];
      undefine first_after[t];
    else
      careful[t] := ENDING;
      first_after[t] := f;
    end;
  end;
end;

-- Pass fences and release store-queue entries in program order
procedure settle(t: thread_t);
var older_done: boolean;
    older_released: boolean;
begin
  older_done := true;
  older_released := true;
  for j: op_t do
    if kind(t, j) = STORE | kind(t, j) = FENCE then
      if kind(t, j) = FENCE & op[t][j].phase = COMMIT & older_done then
        op[t][j].phase := PERF;
      end;
      if op[t][j].phase = PERF & older_released then
        op[t][j].phase := RELEASED;
      end;
      older_done := older_done & store_queue_done(t, j);
      older_released := older_released & op[t][j].phase = RELEASED;
    end;
  end;
end;

function load_entries(t: thread_t): 0..OPS;
var n: 0..OPS;
begin
  n := 0;
  for j: op_t do
    if kind(t, j) = LOAD & op[t][j].phase != IDLE & op[t][j].phase != COMMIT then
      n := n + 1;
    end;
  end;
  return n;
end;

function store_entries(t: thread_t): 0..OPS;
var n: 0..OPS;
begin
  n := 0;
  for j: op_t do
    if (kind(t, j) = STORE | kind(t, j) = FENCE)
       & op[t][j].phase != IDLE & op[t][j].phase != RELEASED then
      n := n + 1;
    end;
  end;
  return n;
end;

function thread_finished(t: thread_t): boolean;
begin
  for j: op_t do
    if kind(t, j) = LOAD & op[t][j].phase != COMMIT then return false; end;
    if (kind(t, j) = STORE | kind(t, j) = FENCE) & op[t][j].phase != RELEASED then
      return false;
    end;
  end;
  return true;
end;

function all_finished(): boolean;
begin
  return forall t: thread_t do thread_finished(t) end;
end;

-- The core dispatches, commits and empties a thread as early as it can,
-- because a later commit or dispatch only delays what the rules already
-- allow to happen at any time
procedure advance(t: thread_t);
var i: op_t;
    moved: boolean;
begin
  moved := true;
  while moved do
    moved := false;
    settle(t);
    if committed[t] < dispatched[t] then
      i := committed[t];
      if op[t][i].phase = DONE then
        moved := true;
        if kind(t, i) != FENCE & op[t][i].refetch then
          flush(t, i);
        else
          op[t][i].phase := COMMIT;
          undefine op[t][i].refetch;
          undefine op[t][i].changed;
          undefine op[t][i].answer;
          committed[t] := committed[t] + 1;
        end;
      end;
    end;
    if dispatched[t] < OPS then
      i := dispatched[t];
      if kind(t, i) = LOAD then
        if load_entries(t) < LQ_SIZE then
          op[t][i].phase := WAIT;
          dispatched[t] := dispatched[t] + 1;
          moved := true;
        end;
      elsif kind(t, i) != NONE then
        if store_entries(t) < SQ_SIZE then
          if kind(t, i) = FENCE then op[t][i].phase := DONE; else op[t][i].phase := WAIT; end;
          dispatched[t] := dispatched[t] + 1;
          moved := true;
        end;
      end;
    end;
  end;
end;

procedure advance_all();
begin
  for t: thread_t do advance(t); end;
end;

-- Oldest committed store of the thread that the drain may send
function drain_ready(t: thread_t; i: op_t): boolean;
begin
  if kind(t, i) != STORE | op[t][i].phase != COMMIT then return false; end;
  for j: op_t do
    if j < i then
      if kind(t, j) = FENCE & !store_queue_done(t, j) then return false; end;
      if kind(t, j) = STORE & word(t, j) = word(t, i)
         & (op[t][j].phase = COMMIT | op[t][j].phase = SENT
            | op[t][j].phase = DRAIN_PARKED) then
        return false;
      end;
    end;
  end;
  return true;
end;

function oldest_ready(t: thread_t; i: op_t): boolean;
begin
  if !drain_ready(t, i) then return false; end;
  for j: op_t do
    if j < i & drain_ready(t, j) then return false; end;
  end;
  return true;
end;

-- Last store merged into a write that starts at i
function merge_end(t: thread_t; i: op_t): op_t;
var e: op_t;
    open: boolean;
begin
  e := i;
  open := true;
  for j: op_t do
    if j > i & open then
      if kind(t, j) = STORE & op[t][j].phase = COMMIT & word(t, j) = word(t, i) then
        e := j;
      else
        open := false;
      end;
    end;
  end;
  return e;
end;

-- Wake loads and drain entries waiting for a fill of this line
procedure fill_wakes(l: word_t);
begin
  for t: thread_t do
    for j: op_t do
      if op[t][j].phase = PARKED | op[t][j].phase = READING
         | op[t][j].phase = SENT | op[t][j].phase = DRAIN_PARKED then
        if kind(t, j) = LOAD then
          if op[t][j].answer = MISS & line(word(t, j)) = l then
            op[t][j].woken := true;
          end;
        else
          if op[t][j].write_answer = MISS_ANSWER & line(word(t, j)) = l then
            op[t][j].woken := true;
            if op[t][j].phase = DRAIN_PARKED then
              op[t][j].phase := COMMIT;
              undefine op[t][j].write_answer;
              undefine op[t][j].woken;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Time of an access on the axis of performed writes
function position(v: write_t): time_t;
begin
  if v = 0 then return 0; end;
  return performed_at[v];
end;

-- A read from the cache is in order when every older store of the thread
-- to the word has performed, and every access before an older fence has
-- performed or read
function read_in_order(t: thread_t; i: op_t): boolean;
begin
  for j: op_t do
    if j < i & kind(t, j) = STORE & word(t, j) = word(t, i) then
      if isundefined(performed_at[store_name(t, j)]) then return false; end;
    end;
    for f: op_t do
      if j < f & f < i & kind(t, f) = FENCE then
        if kind(t, j) = STORE & isundefined(performed_at[store_name(t, j)]) then return false; end;
        if kind(t, j) = LOAD & !load_performed(t, j) then return false; end;
      end;
    end;
  end;
  return true;
end;

-- A write after a fence follows every access before it
function write_in_order(t: thread_t; i: op_t): boolean;
begin
  for j: op_t do
    for f: op_t do
      if j < f & f < i & kind(t, f) = FENCE then
        if kind(t, j) = STORE & isundefined(performed_at[store_name(t, j)]) then return false; end;
        if kind(t, j) = LOAD & op[t][j].phase != COMMIT then return false; end;
      end;
    end;
  end;
  return true;
end;

-- RVWMO rules for the committed execution of a thread
function execution_ok(t: thread_t): boolean;
begin
  for i: op_t do
    for j: op_t do
      if j < i & kind(t, j) != NONE & kind(t, i) != NONE then

        -- Same word: coherence order agrees with program order
        if kind(t, j) != FENCE & kind(t, i) != FENCE & word(t, j) = word(t, i) then
          if kind(t, j) = LOAD & kind(t, i) = LOAD then
            if position(op[t][j].value) > position(op[t][i].value) then return false; end;
          end;
          if kind(t, j) = LOAD & kind(t, i) = STORE then
            if position(op[t][j].value) >= performed_at[store_name(t, i)] then return false; end;
          end;
          if kind(t, j) = STORE & kind(t, i) = STORE then
            if performed_at[store_name(t, j)] >= performed_at[store_name(t, i)] then return false; end;
          end;
          if kind(t, j) = STORE & kind(t, i) = LOAD & !isundefined(op[t][i].source) then
            if op[t][i].source < j then return false; end;
          end;
        end;

        -- Across a fence: real-time order on the write axis
        if kind(t, j) != FENCE & kind(t, i) != FENCE then
          for f: op_t do
            if j < f & f < i & kind(t, f) = FENCE then
              if kind(t, j) = STORE & kind(t, i) = STORE then
                if performed_at[store_name(t, j)] >= performed_at[store_name(t, i)] then return false; end;
              end;
            end;
          end;
        end;
      end;
    end;

    -- A forwarded value comes from an older store of the thread, and a
    -- value read from the cache was read in order
    if kind(t, i) = LOAD then
      if isundefined(op[t][i].source) then
        if !op[t][i].ordered then return false; end;
      elsif op[t][i].value != store_name(t, op[t][i].source) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Choose both programs and the line layout
ruleset p0: program_t; p1: program_t; same_line: boolean do
startstate "programs"
var c: choice_t;
    layout: boolean;
begin
  layout := same_line;
  for i: op_t do
    c := decode(p0, i);
    program[0][i].kind := NONE;
    program[0][i].word := 0;
    if c >= 1 & c <= 2 then program[0][i].kind := LOAD; program[0][i].word := c - 1; end;
    if c >= 3 & c <= 4 then program[0][i].kind := STORE; program[0][i].word := c - 3; end;
    if c = 5 then program[0][i].kind := FENCE; end;
    c := decode(p1, i);
    program[1][i].kind := NONE;
    program[1][i].word := 0;
    if c >= 1 & c <= 2 then program[1][i].kind := LOAD; program[1][i].word := c - 1; end;
    if c >= 3 & c <= 4 then program[1][i].kind := STORE; program[1][i].word := c - 3; end;
    if c = 5 then program[1][i].kind := FENCE; end;
  end;

  -- Keep one representative of each symmetric choice
  if !canonical(p0, p1) | (layout & !uses_both_words(p0, p1)) then
    for t: thread_t do
      for i: op_t do
        program[t][i].kind := NONE;
        program[t][i].word := 0;
      end;
    end;
    program[0][0].kind := LOAD;
    program[1][0].kind := STORE;
    layout := false;
  end;
  one_line := layout;

  for t: thread_t do
    for i: op_t do clear_op(op[t][i]); end;
    dispatched[t] := 0;
    committed[t] := 0;
    careful[t] := NORMAL;
    undefine recorded[t];
    undefine first_after[t];
    refetches[t] := 0;
  end;
  for w: word_t do
    present[w] := false;
    fill_owed[w] := false;
    memory[w] := 0;
  end;
  external_writes := 0;
  now := 0;
  for v: write_t do undefine performed_at[v]; end;
  performed_at[0] := 0;
  advance_all();
end;
end;

-- Load M: park, forward or read the cache, and search younger loads
ruleset t: thread_t; i: op_t do
rule "load M"
  kind(t, i) = LOAD
  & (op[t][i].phase = WAIT | op[t][i].phase = PARKED & parked_ready(t, i))
==>
var s: 0..OPS;
    l: word_t;
begin
  l := line(word(t, i));
  op[t][i].phase := READING;
  op[t][i].woken := false;
  op[t][i].changed := false;
  undefine op[t][i].value;
  undefine op[t][i].ordered;
  undefine op[t][i].source;
  undefine op[t][i].refetch;

  -- Youngest older store of the thread with its address and not performed
  s := OPS;
  for j: op_t do
    if j < i & forward_source(t, j) & word(t, j) = word(t, i) then s := j; end;
  end;

  if fence_blocks(t, i) then
    op[t][i].answer := FENCE_WAIT;
  elsif careful_blocks(t, i) then
    op[t][i].answer := CAREFUL_WAIT;
  elsif s < OPS then
    op[t][i].answer := FORWARD;
    op[t][i].source := s;
    op[t][i].value := store_name(t, s);
  elsif present[l] then
    op[t][i].answer := HIT;
    op[t][i].value := memory[word(t, i)];
    op[t][i].ordered := read_in_order(t, i);
  else
    op[t][i].answer := MISS;
    fill_owed[l] := true;
  end;

  if op[t][i].answer = HIT | op[t][i].answer = FORWARD then
    op[t][i].refetch := changed_younger(t, i);
  end;
end;
end;

-- Load W: status and completion, or park
ruleset t: thread_t; i: op_t do
rule "load W"
  kind(t, i) = LOAD & op[t][i].phase = READING
==>
begin
  switch op[t][i].answer
  case HIT, FORWARD:
    op[t][i].phase := DONE;
    undefine op[t][i].woken;
    if op[t][i].refetch then record_refetch(t, i); end;
    performed(t, i);
  else
    op[t][i].phase := PARKED;
    undefine op[t][i].changed;
    if op[t][i].answer = FENCE_WAIT | op[t][i].answer = CAREFUL_WAIT then
      undefine op[t][i].woken;
    end;
  end;
  advance_all();
end;
end;

-- Store A and M: write the address and search younger loads
ruleset t: thread_t; i: op_t do
rule "store execute"
  kind(t, i) = STORE & op[t][i].phase = WAIT
==>
var stale: boolean;
begin
  stale := false;
  for j: op_t do
    if j > i & reading(t, j) & word(t, j) = word(t, i) then
      if isundefined(op[t][j].source) then
        stale := true;
      elsif op[t][j].source < i then
        stale := true;
      end;
    end;
  end;
  op[t][i].phase := DONE;
  op[t][i].refetch := stale;
  if stale then record_refetch(t, i); end;
  performed(t, i);
  advance_all();
end;
end;

-- Drain write request, with the answer the cache will give
ruleset t: thread_t; i: op_t; a: write_answer_t do
rule "drain write"
  oldest_ready(t, i)
  & (a = DONE_ANSWER -> present[line(word(t, i))])
  & (a = MISS_ANSWER -> !present[line(word(t, i))])
==>
var e: op_t;
    w: word_t;
begin
  e := merge_end(t, i);
  w := word(t, i);
  mark_line(line(w), false, t);
  for j: op_t do
    if j >= i & j <= e then
      op[t][j].phase := SENT;
      op[t][j].write_answer := a;
      op[t][j].woken := false;
      if a = DONE_ANSWER then
        assert write_in_order(t, j) "write passes a fence";
        now := now + 1;
        performed_at[store_name(t, j)] := now;
      end;
    end;
  end;
  if a = DONE_ANSWER then
    memory[w] := store_name(t, e);
  else
    fill_owed[line(w)] := true;
  end;
end;
end;

-- Drain write response for every store of the write
ruleset t: thread_t; i: op_t do
rule "drain answer"
  kind(t, i) = STORE & op[t][i].phase = SENT
  & !exists j: op_t do j < i & kind(t, j) = STORE & op[t][j].phase = SENT
                        & word(t, j) = word(t, i) end
==>
var a: write_answer_t;
begin
  a := op[t][i].write_answer;
  for j: op_t do
    if j >= i & kind(t, j) = STORE & op[t][j].phase = SENT & word(t, j) = word(t, i) then
      assert op[t][j].write_answer = a "one write gets two answers";
      if a = DONE_ANSWER then
        op[t][j].phase := PERF;
        undefine op[t][j].write_answer;
        undefine op[t][j].woken;
      else
        if op[t][j].woken then
          op[t][j].phase := COMMIT;
          undefine op[t][j].write_answer;
          undefine op[t][j].woken;
        else
          op[t][j].phase := DRAIN_PARKED;
        end;
      end;
    end;
  end;
  settle(t);
  advance_all();
end;
end;

-- Fill of an absent line
ruleset l: word_t do
rule "fill"
  !present[l] & (one_line -> l = 0)
==>
begin
  present[l] := true;
  fill_owed[l] := false;
  fill_wakes(l);
end;
end;

-- External write of a word, invalidating its line when present
ruleset w: word_t do
rule "external write"
  external_writes < EXTERNAL_WRITES
==>
var v: write_t;
begin
  v := FIRST_EXTERNAL + external_writes;
  external_writes := external_writes + 1;
  if present[line(w)] then
    present[line(w)] := false;
    mark_line(line(w), true, 0);
  end;
  now := now + 1;
  performed_at[v] := now;
  memory[w] := v;
end;
end;

rule "finished"
  all_finished()
==>
begin
end;

-- Every park has its wake coming
invariant "no lost wakeup"
  forall t: thread_t do
    forall i: op_t do
      (op[t][i].phase = PARKED & op[t][i].answer = MISS & !op[t][i].woken
         -> fill_owed[line(word(t, i))])
      & (op[t][i].phase = DRAIN_PARKED & op[t][i].write_answer = MISS_ANSWER
         -> fill_owed[line(word(t, i))])
    end
  end;

invariant "no entry or credit lost"
  forall t: thread_t do
    load_entries(t) <= LQ_SIZE & store_entries(t) <= SQ_SIZE
    & (thread_finished(t) -> load_entries(t) = 0 & store_entries(t) = 0)
  end;

invariant "committed execution keeps RVWMO"
  all_finished() -> forall t: thread_t do execution_ok(t) end;

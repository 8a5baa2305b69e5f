-- Wakeup, select and replay pipeline

-- Every micro-op in flight holds one slot, and its destination register is
-- named by that slot, so a register is freed and reused exactly when its
-- slot is. Slots are a scalarset, so states that differ only in slot
-- names are explored once.

const
  THREADS: 2;
  SLOTS: 3;
  BITS: 3;
  STALL_LIMIT: 6;

type
  thread_t: 0..THREADS-1;
  slot_t: scalarset(SLOTS);
  bit_t: 0..BITS-1;
  operand_t: 0..1;
  load_stage_t: 1..5;
  mul_stage_t: 1..2;

  class_t: enum { LD, ALU, MUL };
  state_t: enum { FREE, WAIT, HELD, EXEC, MISSED };
  status_t: enum { HIT, MISS, CONFLICT };
  action_t: enum { NO_ACTION, CLEAR_BIT, CANCEL_BIT };

  poison_t: array[bit_t] of boolean;

  source_t: record
    used: boolean;
    producer: slot_t;
    ready: boolean;
    poison: poison_t;
  end;

  uop_t: record
    state: state_t;
    thread: thread_t;
    class: class_t;
    source: array[operand_t] of source_t;
  end;

  busy_t: record
    ready: boolean;
    poison: poison_t;
  end;

  -- Issue register or delayed wakeup
  tag_t: record
    valid: boolean;
    slot: slot_t;
    poison: poison_t;
  end;

  uop_array_t: array[slot_t] of uop_t;
  busy_array_t: array[slot_t] of busy_t;
  flag_array_t: array[slot_t] of boolean;

  -- Inputs of one cycle
  choice_t: record
    flush: array[thread_t] of boolean;
    boundary: array[thread_t] of slot_t;
    kind: status_t;
    refill: boolean;
    refill_slot: slot_t;
  end;

var
  uop: uop_array_t;
  older: array[slot_t] of array[slot_t] of boolean;
  busy: busy_array_t;
  load_stage: array[load_stage_t] of tag_t;
  mul_stage: array[mul_stage_t] of tag_t;
  late: tag_t;
  cycle: bit_t;
  priority: thread_t;
  throttled: array[thread_t] of boolean;
  drain: boolean;
  stall: 0..STALL_LIMIT;

-- Poison vectors

function no_poison(p: poison_t): boolean;
begin
  return forall b: bit_t do !p[b] end;
end;

procedure clear_poison(var p: poison_t);
begin
  for b: bit_t do
    p[b] := false;
  end;
end;

function poison_of(s: slot_t): poison_t;
var p: poison_t;
begin
  for b: bit_t do
    p[b] := uop[s].source[0].poison[b] | uop[s].source[1].poison[b];
  end;
  return p;
end;

function carries(s: slot_t; b: bit_t): boolean;
begin
  return uop[s].source[0].poison[b] | uop[s].source[1].poison[b];
end;

-- Bit of the load whose wakeup was n cycles ago. The load in S+5 took
-- bit_back(2), the one in S+4 bit_back(1).
function bit_back(n: 0..2): bit_t;
begin
  return (cycle + BITS - n) % BITS;
end;

-- Slots

function live(s: slot_t): boolean;
begin
  return uop[s].state != FREE;
end;

-- Producer p is an ancestor of s through register dependences
function in_cone(s: slot_t; p: slot_t; depth: 0..SLOTS): boolean;
begin
  if depth = 0 then return false; end;
  for i: operand_t do
    if uop[s].source[i].used then
      if uop[s].source[i].producer = p then
        return true;
      end;
      if in_cone(uop[s].source[i].producer, p, depth - 1) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A flush of thread T from boundary B kills B and every younger slot of T
function kills(ch: choice_t; s: slot_t): boolean;
var t: thread_t;
begin
  if !live(s) then return false; end;
  t := uop[s].thread;
  if !ch.flush[t] then return false; end;
  return ch.boundary[t] = s | older[ch.boundary[t]][s];
end;

function tag_names(x: tag_t; s: slot_t): boolean;
begin
  if !x.valid then return false; end;
  return x.slot = s;
end;

-- Choices of one cycle. While draining, there is no flush, every status is
-- a hit and a missed load is refilled at once.
function choice_ok(ch: choice_t): boolean;
var s: slot_t;
begin
  if drain then
    if ch.flush[0] | ch.flush[1] | ch.kind != HIT then return false; end;
    if ch.refill != exists x: slot_t do live(x) & uop[x].state = MISSED & !tag_names(late, x) end then
      return false;
    end;
  end;
  for t: thread_t do
    if ch.flush[t] then
      if !live(ch.boundary[t]) then return false; end;
      if uop[ch.boundary[t]].thread != t then return false; end;
    end;
  end;
  if ch.kind != HIT then
    if !load_stage[5].valid then return false; end;
    if kills(ch, load_stage[5].slot) then return false; end;
  end;
  if ch.refill then
    s := ch.refill_slot;
    if !live(s) then return false; end;
    if uop[s].class != LD | kills(ch, s) then return false; end;
    if late.valid then
      if late.slot = s then return false; end;
    end;

    -- A load can be refilled from the cycle its miss is applied in
    if uop[s].state != MISSED then
      if !(ch.kind = MISS & load_stage[5].valid) then return false; end;
      if load_stage[5].slot != s then return false; end;
    end;
  end;
  return true;
end;

procedure clear_tag(var x: tag_t);
begin
  x.valid := false;
  undefine x.slot;
  undefine x.poison;
end;

procedure set_tag(var x: tag_t; s: slot_t; p: poison_t);
begin
  x.valid := true;
  x.slot := s;
  x.poison := p;
end;

-- Entry selectable on the port of its class in this cycle
function port_candidate(s: slot_t; c: class_t; action: action_t; bit: bit_t): boolean;
var p: poison_t;
begin
  if uop[s].state != WAIT | uop[s].class != c then return false; end;
  if !(uop[s].source[0].ready & uop[s].source[1].ready) then return false; end;
  p := poison_of(s);

  -- Mask the cone of the load cancelled in this cycle
  if action = CANCEL_BIT & p[bit] then return false; end;

  -- Mask speculative entries of a throttled thread
  if throttled[uop[s].thread] & !no_poison(p) then return false; end;
  return true;
end;

procedure free_slot(var u: uop_t; var b: busy_t);
begin
  u.state := FREE;
  undefine u.thread;
  undefine u.class;
  undefine u.source;
  undefine b;
end;

startstate
begin
  for s: slot_t do
    free_slot(uop[s], busy[s]);
    for x: slot_t do
      older[s][x] := false;
    end;
  end;
  for k: load_stage_t do
    clear_tag(load_stage[k]);
  end;
  for k: mul_stage_t do
    clear_tag(mul_stage[k]);
  end;
  clear_tag(late);
  cycle := 0;
  priority := 0;
  for t: thread_t do
    throttled[t] := false;
  end;
  drain := false;
  stall := 0;
end;

-- Dispatch into a free slot at the end of a cycle, reading the busy table
-- after this cycle's wakeups and cancels
procedure dispatch(t: thread_t; c: class_t; sources: 0..2; p: slot_t; q: slot_t);
var n: slot_t;
    found: boolean;
    x: slot_t;
begin
  found := false;
  for s: slot_t do
    if !found & !live(s) then
      n := s;
      found := true;
    end;
  end;
  for i: operand_t do
    clear_poison(uop[n].source[i].poison);
    if i >= sources then
      uop[n].source[i].used := false;
      undefine uop[n].source[i].producer;
      uop[n].source[i].ready := true;
    else
      if i = 0 then
        x := p;
      else
        x := q;
      end;
      uop[n].source[i].used := true;
      uop[n].source[i].producer := x;
      uop[n].source[i].ready := busy[x].ready;
      uop[n].source[i].poison := busy[x].poison;
    end;
  end;
  for s: slot_t do
    older[s][n] := live(s) & uop[s].thread = t;
    older[n][s] := false;
  end;
  uop[n].state := WAIT;
  uop[n].thread := t;
  uop[n].class := c;
  busy[n].ready := false;
  clear_poison(busy[n].poison);
end;

function can_dispatch(): boolean;
begin
  return !drain & exists s: slot_t do !live(s) end;
end;

function producer_ok(t: thread_t; p: slot_t): boolean;
begin
  return live(p) & uop[p].thread = t;
end;

ruleset t: thread_t; c: class_t do
rule "dispatch without sources"
  can_dispatch()
==>
var none: slot_t;
begin
  undefine none;
  dispatch(t, c, 0, none, none);
end;
end;

ruleset t: thread_t; c: class_t; p: slot_t do
rule "dispatch with one source"
  can_dispatch() & producer_ok(t, p)
==>
var none: slot_t;
begin
  undefine none;
  dispatch(t, c, 1, p, none);
end;
end;

ruleset t: thread_t; p: slot_t; q: slot_t do
rule "dispatch ALU with two sources"
  can_dispatch() & producer_ok(t, p) & producer_ok(t, q)
==>
begin
  dispatch(t, ALU, 2, p, q);
end;
end;

-- The replay throttle of thread 1 turns on or off between cycles
rule "toggle throttle"
  !drain
==>
begin
  throttled[1] := !throttled[1];
end;

rule "start draining"
  !drain
==>
begin
  drain := true;
end;

-- One clock cycle
procedure clock(ch: choice_t);
var
  killed: flag_array_t;
  final: flag_array_t;
  fired: flag_array_t;
  bus: array[slot_t] of poison_t;
  action: action_t;
  bit: bit_t;
  status_slot: slot_t;
  winner: array[class_t] of tag_t;
  p: poison_t;
  nu: uop_array_t;
  nb: busy_array_t;
  next_load: array[load_stage_t] of tag_t;
  next_mul: array[mul_stage_t] of tag_t;
  next_late: tag_t;
  t: thread_t;
  s: slot_t;
begin
  -- Decide the flushes of this cycle
  for x: slot_t do
    killed[x] := kills(ch, x);
    final[x] := false;
    fired[x] := false;
    clear_poison(bus[x]);
  end;

  -- Decide the status action of the load in S+5, ignoring a killed load
  action := NO_ACTION;
  bit := bit_back(2);
  if load_stage[5].valid then
    status_slot := load_stage[5].slot;
    if !killed[status_slot] then
      if ch.kind = HIT then
        action := CLEAR_BIT;
      else
        action := CANCEL_BIT;
      end;
    end;
  end;

  -- Select per port from the registered state, oldest first in a thread
  for c: class_t do
    clear_tag(winner[c]);
    for n: 0..THREADS-1 do
      t := (priority + n) % THREADS;
      if !winner[c].valid then
        for x: slot_t do
          if port_candidate(x, c, action, bit) then
            if uop[x].thread = t then
              if !exists y: slot_t do
                   older[y][x] & port_candidate(y, c, action, bit)
                 end then
                set_tag(winner[c], x, poison_of(x));
              end;
            end;
          end;
        end;
      end;
    end;
    if winner[c].valid then
      s := winner[c].slot;
      cover "hit in S+5 meets a select carrying its bit" action = CLEAR_BIT & winner[c].poison[bit];
      cover "select carries two bits" winner[c].poison[bit_back(1)] & winner[c].poison[bit_back(2)];
      assert !(exists k: load_stage_t do tag_names(load_stage[k], s) end)
             & !(exists k: mul_stage_t do tag_names(mul_stage[k], s) end)
             & !tag_names(late, s)
        "micro-op selected while its previous issue is still in flight";
      assert !throttled[uop[s].thread] | no_poison(winner[c].poison)
        "throttled thread issues on a speculative operand";
      assert action != CANCEL_BIT | !winner[c].poison[bit]
        "micro-op of a cancelled cone selected in S+5";
    end;
  end;

  -- Drive the wakeup buses of this cycle
  if winner[ALU].valid then
    s := winner[ALU].slot;
    fired[s] := true;
    bus[s] := winner[ALU].poison;
  end;
  if mul_stage[2].valid then
    s := mul_stage[2].slot;
    assert no_poison(mul_stage[2].poison) "delayed wakeup carries a poison bit";
    fired[s] := true;
    bus[s] := mul_stage[2].poison;
  end;
  if late.valid then
    fired[late.slot] := true;
  end;
  if load_stage[3].valid then
    s := load_stage[3].slot;

    -- The bit taken in this cycle must have no carrier left
    assert forall x: slot_t do
             live(x) -> !busy[x].poison[cycle]
                        & (forall i: operand_t do !uop[x].source[i].poison[cycle] end)
           end
           & (forall k: load_stage_t do load_stage[k].valid -> !load_stage[k].poison[cycle] end)
           & (forall k: mul_stage_t do mul_stage[k].valid -> !mul_stage[k].poison[cycle] end)
      "poison bit reused while live";
    fired[s] := true;
    bus[s][cycle] := true;
  end;

  -- Apply the wakeups to the busy table and the queue sources
  nu := uop;
  nb := busy;
  for x: slot_t do
    if fired[x] then
      assert live(x) "wakeup from a freed register";
      assert !busy[x].ready "register woken twice without a cancel";
      nb[x].ready := true;
      nb[x].poison := bus[x];
      for y: slot_t do
        if live(y) then
          for i: operand_t do
            if uop[y].source[i].used then
              if uop[y].source[i].producer = x then
                nu[y].source[i].ready := true;
                nu[y].source[i].poison := bus[x];
              end;
            end;
          end;
        end;
      end;
    end;
  end;

  -- Advance the issue registers and delayed wakeups
  for k: load_stage_t do
    clear_tag(next_load[k]);
  end;
  for k: mul_stage_t do
    clear_tag(next_mul[k]);
  end;
  clear_tag(next_late);

  if load_stage[1].valid then
    next_load[2] := load_stage[1];
  end;
  for k: 3..5 do
    next_load[k] := load_stage[k - 1];
  end;
  next_mul[2] := mul_stage[1];
  if mul_stage[2].valid then
    final[mul_stage[2].slot] := true;
  end;
  if late.valid then
    final[late.slot] := true;
  end;

  -- Apply the status of the load in S+5
  cover "status of a load killed in S+5" load_stage[5].valid & action = NO_ACTION;
  cover "miss of a throttled thread" action = CANCEL_BIT & throttled[uop[status_slot].thread];
  cover "conflict" action = CANCEL_BIT & ch.kind = CONFLICT;
  cover "refill in the cycle of the miss" ch.refill & uop[ch.refill_slot].state = HELD;
  cover "both threads flushed" ch.flush[0] & ch.flush[1];
  cover "flush kills a held entry" exists x: slot_t do killed[x] & uop[x].state = HELD end;
  cover "wakeup of a micro-op killed in the same cycle" exists x: slot_t do killed[x] & fired[x] end;
  if action != NO_ACTION then
    if ch.kind = HIT then
      final[status_slot] := true;
    elsif ch.kind = MISS then
      nu[status_slot].state := MISSED;
    else
      nu[status_slot].state := WAIT;
    end;
  end;

  -- Take the refill completion, its wakeup follows in the next cycle
  if ch.refill then
    clear_poison(p);
    set_tag(next_late, ch.refill_slot, p);
  end;

  -- Write the issue registers of the granted micro-ops
  for c: class_t do
    if winner[c].valid then
      s := winner[c].slot;
      if c = ALU & no_poison(winner[c].poison) then
        final[s] := true;
      elsif c = MUL & no_poison(winner[c].poison) then
        nu[s].state := EXEC;
      else
        nu[s].state := HELD;
      end;
      if c = LD then
        set_tag(next_load[1], s, winner[c].poison);
      elsif c = MUL then
        set_tag(next_mul[1], s, winner[c].poison);
      end;
    end;
  end;

  -- Clear or cancel the bit of the load in S+5 in everything written now
  if action = CLEAR_BIT then
    for x: slot_t do
      if live(x) then
        for i: operand_t do
          nu[x].source[i].poison[bit] := false;
        end;
        nb[x].poison[bit] := false;
      end;
    end;
    for k: load_stage_t do
      if next_load[k].valid then
        next_load[k].poison[bit] := false;
      end;
    end;
    for k: mul_stage_t do
      if next_mul[k].valid then
        next_mul[k].poison[bit] := false;
      end;
    end;
  elsif action = CANCEL_BIT then
    for x: slot_t do
      if live(x) & x != status_slot then
        -- Send held entries of the cone back to waiting
        if nu[x].state = HELD | nu[x].state = EXEC | final[x] then
          p := poison_of(x);
          if p[bit] then
            assert nu[x].state = HELD "micro-op with a live bit left the queue";
            assert in_cone(x, status_slot, SLOTS) "micro-op outside the cone is replayed";
            cover "cancel sends a held entry back" true;
            nu[x].state := WAIT;
            final[x] := false;
          end;
        end;
        for i: operand_t do
          if nu[x].source[i].poison[bit] then
            assert in_cone(x, status_slot, SLOTS) "source outside the cone is cancelled";
            nu[x].source[i].ready := false;
            clear_poison(nu[x].source[i].poison);
          end;
        end;
      end;
      if live(x) then
        if nb[x].poison[bit] then
          nb[x].ready := false;
          clear_poison(nb[x].poison);
        end;
      end;
    end;

    -- Drop the cone from the issue registers and delayed wakeups
    for k: load_stage_t do
      if next_load[k].valid then
        if next_load[k].poison[bit] then
          clear_tag(next_load[k]);
        end;
      end;
    end;
    for k: mul_stage_t do
      if next_mul[k].valid then
        if next_mul[k].poison[bit] then
          clear_tag(next_mul[k]);
        end;
      end;
    end;
  end;

  -- Free held entries whose bits have all resolved
  for x: slot_t do
    if live(x) & nu[x].state = HELD & uop[x].class != LD then
      if forall b: bit_t do
           !(nu[x].source[0].poison[b] | nu[x].source[1].poison[b])
         end then
        if uop[x].class = ALU then
          final[x] := true;
        else
          nu[x].state := EXEC;
        end;
      end;
    end;
  end;

  -- Kill the flushed micro-ops, their issue registers and delayed wakeups
  for k: load_stage_t do
    if next_load[k].valid then
      if killed[next_load[k].slot] then
        clear_tag(next_load[k]);
      end;
    end;
  end;
  for k: mul_stage_t do
    if next_mul[k].valid then
      if killed[next_mul[k].slot] then
        clear_tag(next_mul[k]);
      end;
    end;
  end;
  if next_late.valid then
    if killed[next_late.slot] then
      clear_tag(next_late);
    end;
  end;
  for x: slot_t do
    if killed[x] then
      final[x] := false;
      free_slot(nu[x], nb[x]);
    end;
  end;

  -- A load leaves S+1 with every inherited bit resolved
  if next_load[2].valid then
    assert no_poison(next_load[2].poison) "load passes S+1 with a live bit";
  end;

  -- A completing micro-op must have read only completed values
  for x: slot_t do
    if final[x] then
      for i: operand_t do
        if nu[x].source[i].used then
          assert final[nu[x].source[i].producer]
            "micro-op completes on a value its producer did not deliver";
        end;
      end;
    end;
  end;

  -- Retire completed micro-ops and free their registers
  for x: slot_t do
    if final[x] then
      assert nb[x].ready & no_poison(nb[x].poison) "completed register not final";
      for y: slot_t do
        if nu[y].state != FREE & !final[y] then
          for i: operand_t do
            if nu[y].source[i].used then
              if nu[y].source[i].producer = x then
                assert nu[y].source[i].ready & no_poison(nu[y].source[i].poison)
                  "dependent left waiting on a completed register";
                nu[y].source[i].used := false;
                undefine nu[y].source[i].producer;
              end;
            end;
          end;
        end;
      end;
    end;
  end;
  for x: slot_t do
    if final[x] then
      free_slot(nu[x], nb[x]);
    end;
  end;
  for x: slot_t do
    if nu[x].state = FREE then
      for y: slot_t do
        older[x][y] := false;
        older[y][x] := false;
      end;
    end;
  end;

  -- Count drain cycles in which nothing completes
  if drain & exists x: slot_t do live(x) end & !exists x: slot_t do final[x] end then
    stall := stall + 1;
  else
    stall := 0;
  end;

  uop := nu;
  busy := nb;
  load_stage := next_load;
  mul_stage := next_mul;
  late := next_late;
  cycle := (cycle + 1) % BITS;
  priority := (priority + 1) % THREADS;
end;

-- Inputs of one cycle: flushes of either thread, status and refill. A
-- slot parameter that is not used is tied to another one, so each choice
-- is taken once.
function choice(f0: boolean; b0: slot_t; f1: boolean; b1: slot_t; kind: status_t;
                refill: boolean; r: slot_t): choice_t;
var ch: choice_t;
begin
  ch.flush[0] := f0;
  ch.boundary[0] := b0;
  ch.flush[1] := f1;
  ch.boundary[1] := b1;
  ch.kind := kind;
  ch.refill := refill;
  ch.refill_slot := r;
  return ch;
end;

ruleset f0: boolean; b0: slot_t; f1: boolean; b1: slot_t; kind: status_t;
        refill: boolean; r: slot_t do
rule "clock"
  (f0 | b0 = b1) & (f1 | b1 = r) & (refill | r = b0)
  & choice_ok(choice(f0, b0, f1, b1, kind, refill, r))
==>
begin
  clock(choice(f0, b0, f1, b1, kind, refill, r));
end;
end;

-- Every pending wakeup belongs to a live micro-op of the right class
invariant "delayed wakeups name live micro-ops"
  (forall k: load_stage_t do
     load_stage[k].valid -> (live(load_stage[k].slot) & uop[load_stage[k].slot].class = LD
                             & uop[load_stage[k].slot].state = HELD)
   end)
  & (forall k: mul_stage_t do
       mul_stage[k].valid -> (live(mul_stage[k].slot) & uop[mul_stage[k].slot].class = MUL)
     end)
  & (late.valid -> (live(late.slot) & uop[late.slot].state = MISSED));

-- Queue sources mirror the busy table of their producer
invariant "sources mirror the busy table"
  forall x: slot_t do
    live(x) -> forall i: operand_t do
      uop[x].source[i].used ->
        (live(uop[x].source[i].producer)
         & uop[x].source[i].ready = busy[uop[x].source[i].producer].ready
         & uop[x].source[i].poison = busy[uop[x].source[i].producer].poison)
    end
  end;

-- Every live poison bit belongs to a load in S+4 or S+5 of its cone
invariant "poison bits belong to pending loads"
  forall x: slot_t do
    live(x) -> forall b: bit_t do
      (busy[x].poison[b] | uop[x].source[0].poison[b] | uop[x].source[1].poison[b])
      -> exists k: 4..5 do
           load_stage[k].valid & b = bit_back(k - 3)
           & (load_stage[k].slot = x | in_cone(x, load_stage[k].slot, SLOTS))
         end
    end
  end;

-- Without flushes or new work, a micro-op completes every few cycles
invariant "drain makes progress"
  stall < STALL_LIMIT;

-- With one load port, an issue register holds at most the bit whose status
-- is applied in this cycle, and nothing later in the pipeline holds one
invariant "issue registers hold only the bit resolved now"
  (forall b: bit_t do
     (load_stage[1].valid -> (load_stage[1].poison[b] -> b = bit_back(2)))
     & (mul_stage[1].valid -> (mul_stage[1].poison[b] -> b = bit_back(2)))
   end)
  & (forall k: 2..5 do load_stage[k].valid -> no_poison(load_stage[k].poison) end)
  & (mul_stage[2].valid -> no_poison(mul_stage[2].poison));

-- A held entry other than a load resolves in the cycle after its select
invariant "held entries wait one cycle"
  forall x: slot_t do
    (live(x) & uop[x].state = HELD & uop[x].class != LD)
    -> (carries(x, bit_back(2))
        & forall b: bit_t do carries(x, b) -> b = bit_back(2) end)
  end;

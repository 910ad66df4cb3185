-- Hauyne LLC tag pipeline and tracker, one rule per clock cycle

const
  INCLUSIVE : true;

  -- Superseded rules, kept so that each counterexample can be replayed
  OLD_NO_WAKE_MATCH_IN_FLIGHT : false;
  OLD_IO_COMMIT_IN_ORDER : false;
  OLD_NO_AGE_ORDER : false;

  -- Set 1 has a data bank of its own in the banks run
  SPLIT_DATA_BANKS : false;

  ENTRIES : 3;
  SETS : 2;
  WAYS : 2;
  SET0_LINES : 3;
  CLASSES : 2;
  MEMORY_SLOTS : 1;
  MASK_WRITES : 1;
  REQUESTS : 3;
  OVERTAKE_BOUND : 0;
  WAIT_BOUND : 16;
  RETIRE_BOUND : 2;

  -- Pipeline positions after the grant
  SRAM1 : 1;
  SRAM2 : 2;
  DECIDE : 3;
  WRITE : 4;

  -- Data bank and command port use is tracked this many cycles ahead
  HORIZON : 2;

type
  EntryId : scalarset(ENTRIES);
  Age : 0..ENTRIES - 1;
  SetId : 0..SETS - 1;
  Way : 0..WAYS - 1;
  -- Set 0 holds three lines that compete for its two ways. Set 1 holds one
  -- line, whose line field stays undefined.
  Line : scalarset(SET0_LINES);
  ClassId : 0..CLASSES - 1;
  Stage : SRAM1..WRITE;
  Ahead : 1..HORIZON;
  Bank : 0..1;
  Command : enum { C_READ, C_WRITE };

  Kind : enum { K_CORE, K_IO };
  EntryState : enum {
    E_FREE,
    E_READY,          -- wants a new-request pass
    E_IN_PASS,
    E_PARKED,
    E_LISTED,         -- behind the line's active entry
    E_MEMORY,         -- memory read and victim back-invalidation
    E_FILL_READY,     -- wants a completion pass
    E_SNOOP,          -- snoops out
    E_RESULT_READY,   -- wants a snoop-result pass
    E_INVALIDATE,     -- I/O write acquired, invalidations out
    E_COMMIT_WAIT,    -- IoReady sent
    E_COMMIT_READY,   -- wants a completion pass for IoCommit
    E_IO_DONE,        -- committed, wants the retirement pick
    E_COMPACK         -- grant sent
  };
  Reason : enum { R_WAY_LOCKED, R_NO_WAY, R_MEMORY };
  Want : enum { W_NONE, W_WAY, W_FILTER, W_MEMORY };
  PassType : enum { PT_NEW, PT_FILL, PT_RESULT, PT_COMMIT };

  Entry : record
    state : EntryState;
    kind : Kind;
    set : SetId;
    line : Line;
    class : ClassId;
    active : boolean;
    behind : EntryId;
    way : Way;
    filter : boolean;
    reason : Reason;
    want : Want;
    overtaken : 0..OVERTAKE_BOUND + 1;
    waited : 0..WAIT_BOUND + 1;
    retire_waited : 0..RETIRE_BOUND + 1;
    age : Age;
  end;

  Pass : record
    entry : EntryId;
    kind : PassType;
    candidates : array[Way] of boolean;
    park : Reason;
    saw_way : boolean;
    saw_memory : boolean;
  end;

  Tag : record
    valid : boolean;
    line : Line;
  end;

var
  entry : array[EntryId] of Entry;
  pipe : array[Stage] of Pass;
  held : Pass;
  tag : array[SetId] of array[Way] of Tag;
  class_mask : array[ClassId] of array[Way] of boolean;
  data_use : array[Bank] of array[Ahead] of boolean;
  port_use : array[Command] of array[Ahead] of boolean;
  -- Registered I/O retirement pick, and whether it has lost a cycle
  pick : EntryId;
  pick_aged : boolean;
  retired : boolean;
  memory_free : 0..MEMORY_SLOTS;
  mask_writes_left : 0..MASK_WRITES;
  requests_left : 0..REQUESTS;

function EntrySet(e : EntryId) : SetId;
begin
  return entry[e].set;
end;

function SameLine(a : EntryId; b : EntryId) : boolean;
begin
  return entry[a].set = entry[b].set & (entry[a].set = 1 | entry[a].line = entry[b].line);
end;

function TagMatch(e : EntryId; w : Way) : boolean;
begin
  return tag[entry[e].set][w].valid &
         (entry[e].set = 1 | tag[entry[e].set][w].line = entry[e].line);
end;

procedure WriteTag(e : EntryId);
begin
  tag[entry[e].set][entry[e].way].valid := true;
  if entry[e].set = 0 then
    tag[entry[e].set][entry[e].way].line := entry[e].line;
  endif;
end;

function Live(e : EntryId) : boolean;
begin
  return entry[e].state != E_FREE;
end;

function Older(a : EntryId; b : EntryId) : boolean;
begin
  return Live(a) & Live(b) & entry[a].age < entry[b].age;
end;

function LiveCount() : 0..ENTRIES;
var
  n : 0..ENTRIES;
begin
  n := 0;
  for e : EntryId do
    if Live(e) then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- I/O writes may use both ways of the two-way model (the I/O mask)
function Allowed(e : EntryId; w : Way) : boolean;
begin
  if entry[e].kind = K_IO then
    return true;
  else
    return class_mask[entry[e].class][w];
  endif;
end;

function Locked(s : SetId; w : Way) : boolean;
begin
  return exists e : EntryId do
    Live(e) & !isundefined(entry[e].way) & EntrySet(e) = s & entry[e].way = w
  end;
end;

-- The non-inclusive build's filter is modelled with one way per set
function FilterHeld(s : SetId) : boolean;
begin
  return exists e : EntryId do
    Live(e) & entry[e].filter & EntrySet(e) = s
  end;
end;

function InFlight(k : Stage) : boolean;
begin
  return !isundefined(pipe[k].entry);
end;

-- A new-request pass can still park until its write stage
function MayPark(k : Stage) : boolean;
begin
  return InFlight(k) & pipe[k].kind = PT_NEW & (k <= DECIDE | !isundefined(pipe[k].park));
end;

function Holding() : boolean;
begin
  return !isundefined(held.entry);
end;

function HeldNew() : boolean;
begin
  return Holding() & held.kind = PT_NEW;
end;

function PipeEmpty() : boolean;
begin
  return !Holding() & forall k : Stage do !InFlight(k) end;
end;

function InPipe(e : EntryId) : boolean;
begin
  return (Holding() & held.entry = e) |
         exists k : Stage do InFlight(k) & pipe[k].entry = e end;
end;

function IoAcquired(e : EntryId) : boolean;
begin
  return entry[e].state = E_COMMIT_WAIT | entry[e].state = E_COMMIT_READY |
         entry[e].state = E_IO_DONE |
         (entry[e].state = E_IN_PASS &
          exists k : Stage do InFlight(k) & pipe[k].entry = e & pipe[k].kind = PT_COMMIT end);
end;

--------------------------------------------------------------------------
-- Wake events

procedure WakeWay(s : SetId);
begin
  for e : EntryId do
    if entry[e].state = E_PARKED & EntrySet(e) = s &
       (entry[e].reason = R_NO_WAY | entry[e].reason = R_WAY_LOCKED) then
      entry[e].state := E_READY;
      undefine entry[e].reason;
    endif;
  end;
  if !OLD_NO_WAKE_MATCH_IN_FLIGHT then
    for k : Stage do
      if MayPark(k) then
        if EntrySet(pipe[k].entry) = s then
          pipe[k].saw_way := true;
        endif;
      endif;
    end;
    if HeldNew() then
      if EntrySet(held.entry) = s then
        held.saw_way := true;
      endif;
    endif;
  endif;
end;

procedure WakeMaskWrite();
begin
  for e : EntryId do
    if entry[e].state = E_PARKED & entry[e].reason = R_NO_WAY then
      entry[e].state := E_READY;
      undefine entry[e].reason;
    endif;
  end;
  if !OLD_NO_WAKE_MATCH_IN_FLIGHT then
    for k : Stage do
      if MayPark(k) then
        pipe[k].saw_way := true;
      endif;
    end;
    if HeldNew() then
      held.saw_way := true;
    endif;
  endif;
end;

procedure WakeMemory();
begin
  for e : EntryId do
    if entry[e].state = E_PARKED & entry[e].reason = R_MEMORY then
      entry[e].state := E_READY;
      undefine entry[e].reason;
    endif;
  end;
  if !OLD_NO_WAKE_MATCH_IN_FLIGHT then
    for k : Stage do
      if MayPark(k) then
        pipe[k].saw_memory := true;
      endif;
    end;
    if HeldNew() then
      held.saw_memory := true;
    endif;
  endif;
end;

-- A grant to a younger entry of a resource that an older one waits for is
-- counted against the older one, which checks the retirement bound.
procedure CountGrant(g : EntryId; want : Want; w : Way);
begin
  for e : EntryId do
    if e != g & Older(e, g) & entry[e].want = want then
      if want = W_MEMORY | (want = W_FILTER & EntrySet(e) = EntrySet(g)) |
         (want = W_WAY & EntrySet(e) = EntrySet(g) & Allowed(e, w)) then
        if entry[e].overtaken <= OVERTAKE_BOUND then
          entry[e].overtaken := entry[e].overtaken + 1;
        endif;
      endif;
    endif;
  end;
end;

-- An older entry waits for this resource, so a younger one parks behind it
function OlderWaiter(g : EntryId; want : Want; s : SetId;
                     candidates : array[Way] of boolean) : boolean;
begin
  if OLD_NO_AGE_ORDER then
    return false;
  endif;
  return exists e : EntryId do
    Older(e, g) & entry[e].want = want &
    (want = W_MEMORY | (want = W_FILTER & EntrySet(e) = s) |
     (want = W_WAY & EntrySet(e) = s & exists w : Way do candidates[w] & Allowed(e, w) end))
  end;
end;

-- The retirement hook names one entry per cycle
procedure Retire(e : EntryId);
var
  s : SetId;
  had_way : boolean;
begin
  assert !retired "two retirements in one cycle";
  retired := true;
  s := EntrySet(e);
  had_way := !isundefined(entry[e].way) | entry[e].filter;
  for f : EntryId do
    if entry[f].state = E_LISTED & entry[f].behind = e then
      entry[f].state := E_READY;
      entry[f].active := true;
      undefine entry[f].behind;
    endif;
    if Older(e, f) then
      entry[f].age := entry[f].age - 1;
    endif;
  end;
  undefine entry[e];
  entry[e].state := E_FREE;
  if had_way then
    WakeWay(s);
  endif;
end;

--------------------------------------------------------------------------
-- Data bank reservation

function DataBank(s : SetId) : Bank;
begin
  if SPLIT_DATA_BANKS then
    return s;
  else
    return 0;
  endif;
end;

-- New-request passes may read, the other passes write
function CommandOf(t : PassType) : Command;
begin
  if t = PT_NEW then
    return C_READ;
  else
    return C_WRITE;
  endif;
end;

-- Cycles ahead, counted from the grant cycle, in which a pass of this type
-- may use its data bank
function FirstUse(t : PassType) : 4..5;
begin
  if t = PT_NEW then
    return 4;
  else
    return 5;
  endif;
end;

-- Two-cycle windows starting a and b cycles from now
function WindowsMeet(a : 0..6; b : 0..6) : boolean;
begin
  return a + 1 >= b & a <= b + 1;
end;

-- A pick is granted in the next cycle, so its window starts one cycle later
-- than the held candidate's and k + 1 cycles later than a pass in stage k.
function DataBankFree(t : PassType; b : Bank) : boolean;
var
  first : 5..6;
  busy : boolean;
begin
  first := FirstUse(t) + 1;
  busy := false;
  if Holding() then
    if DataBank(EntrySet(held.entry)) = b & WindowsMeet(FirstUse(held.kind), first) then
      busy := true;
    endif;
  endif;
  -- Launched accesses end within two cycles, so only the passes in flight
  -- that have not launched theirs can overlap a new window
  for k : Stage do
    if InFlight(k) then
      if DataBank(EntrySet(pipe[k].entry)) = b &
         ((pipe[k].kind = PT_NEW & k <= DECIDE) | pipe[k].kind != PT_NEW) then
        if WindowsMeet(FirstUse(pipe[k].kind) - k, first) then
          busy := true;
        endif;
      endif;
    endif;
  end;
  return !busy;
end;

-- Every read moves its two beats through one buffer port, and every write
-- through another, so commands of one kind keep a cycle apart whatever their
-- banks. Only the held candidate commands in the cycle before the pick's.
function CommandSlotFree(t : PassType) : boolean;
begin
  if Holding() then
    return CommandOf(held.kind) != CommandOf(t);
  else
    return true;
  endif;
end;

procedure LaunchData(e : EntryId; t : PassType);
var
  b : Bank;
  c : Command;
begin
  b := DataBank(EntrySet(e));
  c := CommandOf(t);
  assert !data_use[b][1] & !data_use[b][2] "data bank collision";
  assert !port_use[c][1] & !port_use[c][2] "command port collision";
  for a : Ahead do
    data_use[b][a] := true;
    port_use[c][a] := true;
  end;
end;

--------------------------------------------------------------------------
-- Arbitration

function WantsPass(e : EntryId) : boolean;
begin
  switch entry[e].state
  case E_READY, E_FILL_READY, E_RESULT_READY, E_COMMIT_READY:
    return true;
  else
    return false;
  endswitch;
end;

function PassTypeOf(e : EntryId) : PassType;
begin
  switch entry[e].state
  case E_FILL_READY:
    return PT_FILL;
  case E_RESULT_READY:
    return PT_RESULT;
  case E_COMMIT_READY:
    return PT_COMMIT;
  else
    return PT_NEW;
  endswitch;
end;

-- Completions first, then snoop results, then new requests
function Priority(e : EntryId) : 0..2;
begin
  switch PassTypeOf(e)
  case PT_FILL, PT_COMMIT:
    return 0;
  case PT_RESULT:
    return 1;
  else
    return 2;
  endswitch;
end;

-- Pre-select from registered state. A pick reaches S1 two cycles from now,
-- when the held candidate and the passes now in S1 and S2 are still in
-- flight, so its set must differ from theirs. With one tag bank, the pass now
-- in S2 writes it in the pick's S1 cycle, so nothing is picked while S2 is
-- busy.
function Eligible(e : EntryId) : boolean;
begin
  if !WantsPass(e) then
    return false;
  endif;
  if InFlight(SRAM2) then
    return false;
  endif;
  if Holding() then
    if EntrySet(held.entry) = EntrySet(e) then
      return false;
    endif;
  endif;
  if InFlight(SRAM1) then
    if EntrySet(pipe[SRAM1].entry) = EntrySet(e) then
      return false;
    endif;
  endif;
  return DataBankFree(PassTypeOf(e), DataBank(EntrySet(e))) & CommandSlotFree(PassTypeOf(e));
end;

function VictimChoice(v : Way) : boolean;
begin
  if !InFlight(DECIDE) then
    return v = 0;
  endif;
  if pipe[DECIDE].kind != PT_NEW | !exists w : Way do pipe[DECIDE].candidates[w] end then
    return v = 0;
  endif;
  return pipe[DECIDE].candidates[v];
end;

function ArbitrationChoice(p : EntryId) : boolean;
begin
  return Eligible(p) &
         forall e : EntryId do !(Eligible(e) & Priority(e) < Priority(p)) end;
end;

--------------------------------------------------------------------------
-- Decide stage

procedure TakeFilter(e : EntryId);
begin
  if !INCLUSIVE & entry[e].kind = K_CORE & !entry[e].filter then
    CountGrant(e, W_FILTER, 0);
    entry[e].filter := true;
  endif;
end;

procedure Park(k : Stage; r : Reason; want : Want);
var
  e : EntryId;
begin
  e := pipe[k].entry;
  pipe[k].park := r;
  if entry[e].want != want then
    entry[e].overtaken := 0;
  endif;
  entry[e].want := want;
end;

procedure Granted(e : EntryId);
begin
  entry[e].want := W_NONE;
  entry[e].overtaken := 0;
end;

procedure DecideNew(k : Stage; victim : Way; snoop : boolean);
var
  e : EntryId;
  s : SetId;
  hit : boolean;
  hit_way : Way;
  any : boolean;
begin
  e := pipe[k].entry;
  s := EntrySet(e);

  -- Line compare on the first pass. The append is written in this cycle.
  if !entry[e].active then
    for f : EntryId do
      if f != e & Live(f) & (entry[f].active | entry[f].state = E_LISTED) &
         SameLine(f, e) then
        if !exists g : EntryId do
             entry[g].state = E_LISTED & entry[g].behind = f
           end then
          entry[e].state := E_LISTED;
          entry[e].behind := f;
        endif;
      endif;
    end;
    if entry[e].state = E_LISTED then
      Granted(e);
      return;
    endif;
    entry[e].active := true;
  endif;

  -- Tag compare
  hit := false;
  for w : Way do
    if TagMatch(e, w) then
      hit := true;
      hit_way := w;
    endif;
  end;

  -- Non-inclusive core requests also hold the set's filter way
  if !INCLUSIVE & entry[e].kind = K_CORE & !entry[e].filter then
    if FilterHeld(s) | OlderWaiter(e, W_FILTER, s, pipe[k].candidates) then
      Park(k, R_NO_WAY, W_FILTER);
      return;
    endif;
  endif;

  if hit then
    if Locked(s, hit_way) then
      Park(k, R_WAY_LOCKED, W_NONE);
      return;
    endif;
    TakeFilter(e);
    Granted(e);
    entry[e].way := hit_way;
    if entry[e].kind = K_IO then
      entry[e].state := E_INVALIDATE;
    elsif snoop then
      entry[e].state := E_SNOOP;
    else
      LaunchData(e, PT_NEW);
      entry[e].state := E_COMPACK;
    endif;
    return;
  endif;

  -- Miss: victim from the mask taken at pre-select
  any := exists w : Way do pipe[k].candidates[w] end;
  if !any | OlderWaiter(e, W_WAY, s, pipe[k].candidates) then
    Park(k, R_NO_WAY, W_WAY);
    return;
  endif;
  if entry[e].kind = K_CORE &
     (memory_free = 0 | OlderWaiter(e, W_MEMORY, s, pipe[k].candidates)) then
    Park(k, R_MEMORY, W_MEMORY);
    return;
  endif;

  assert pipe[k].candidates[victim] "victim outside the candidates";
  assert !Locked(s, victim) "victim way locked";
  TakeFilter(e);
  CountGrant(e, W_WAY, victim);
  Granted(e);
  entry[e].way := victim;
  -- Entries parked behind this one may now find a way
  WakeWay(s);
  if entry[e].kind = K_IO then
    entry[e].state := E_INVALIDATE;
  else
    CountGrant(e, W_MEMORY, victim);
    memory_free := memory_free - 1;
    entry[e].state := E_MEMORY;
  endif;
end;

-- Write stage

procedure WriteStage(k : Stage);
var
  e : EntryId;
  s : SetId;
begin
  e := pipe[k].entry;
  s := EntrySet(e);
  switch pipe[k].kind
  case PT_NEW:
    if !isundefined(pipe[k].park) then
      if (pipe[k].park = R_MEMORY & pipe[k].saw_memory) |
         (pipe[k].park != R_MEMORY & pipe[k].saw_way) then
        entry[e].state := E_READY;
      else
        entry[e].state := E_PARKED;
        entry[e].reason := pipe[k].park;
      endif;
    endif;

  case PT_FILL:
    WriteTag(e);
    LaunchData(e, PT_FILL);
    entry[e].state := E_COMPACK;

  case PT_RESULT:
    LaunchData(e, PT_RESULT);
    entry[e].state := E_COMPACK;

  -- IoDone leaves at once, and the entry then waits for the retirement pick
  case PT_COMMIT:
    WriteTag(e);
    LaunchData(e, PT_COMMIT);
    entry[e].state := E_IO_DONE;
  endswitch;
end;

--------------------------------------------------------------------------

procedure Reset();
begin
  for e : EntryId do
    undefine entry[e];
    entry[e].state := E_FREE;
  end;
  undefine pipe;
  undefine held;
  for s : SetId do
    for w : Way do
      undefine tag[s][w];
      tag[s][w].valid := false;
    end;
  end;
  -- Class 1 starts with a one-way mask
  for c : ClassId do
    for w : Way do
      class_mask[c][w] := c = 0 | w = 1;
    end;
  end;
  for b : Bank do
    for a : Ahead do
      data_use[b][a] := false;
    end;
  end;
  for c : Command do
    for a : Ahead do
      port_use[c][a] := false;
    end;
  end;
  undefine pick;
  pick_aged := false;
  retired := false;
  memory_free := MEMORY_SLOTS;
  mask_writes_left := MASK_WRITES;
  requests_left := REQUESTS;
end;

startstate
begin
  Reset();
end;

-- The RTL drops a candidate whose requester no longer wants a pass. Here a
-- want changes only at the requester's own write stage, so it cannot drop.
procedure Grant();
var
  e : EntryId;
begin
  e := held.entry;
  assert WantsPass(e) "candidate lost its want";
  pipe[SRAM1] := held;
  entry[e].state := E_IN_PASS;
  undefine held;
end;

-- The candidate mask is taken here, a cycle before the RTL forms it in S1.
-- A way freed or a class mask written while the pass is the candidate is then
-- stale at decide, which is what the candidate's wake match covers.
procedure PreSelect(p : EntryId);
begin
  held.entry := p;
  held.kind := PassTypeOf(p);
  if held.kind = PT_NEW then
    held.saw_way := false;
    held.saw_memory := false;
    for w : Way do
      held.candidates[w] := Allowed(p, w) & !Locked(EntrySet(p), w);
    end;
  endif;
end;

procedure CountWaits();
begin
  for e : EntryId do
    if WantsPass(e) & !InPipe(e) then
      if isundefined(entry[e].waited) then
        entry[e].waited := 0;
      elsif entry[e].waited <= WAIT_BOUND then
        entry[e].waited := entry[e].waited + 1;
      endif;
    else
      undefine entry[e].waited;
    endif;
  end;
end;

procedure Cycle(choose : boolean; p : EntryId; victim : Way; snoop : boolean);
begin
  -- Write, then decide
  if InFlight(WRITE) then
    WriteStage(WRITE);
  endif;
  if InFlight(DECIDE) then
    if pipe[DECIDE].kind = PT_NEW then
      DecideNew(DECIDE, victim, snoop);
    endif;
  endif;

  -- Advance
  for a : Ahead do
    for b : Bank do
      if a < HORIZON then
        data_use[b][a] := data_use[b][a + 1];
      else
        data_use[b][a] := false;
      endif;
    end;
    for c : Command do
      if a < HORIZON then
        port_use[c][a] := port_use[c][a + 1];
      else
        port_use[c][a] := false;
      endif;
    end;
  end;
  undefine pipe[WRITE];
  pipe[WRITE] := pipe[DECIDE];
  pipe[DECIDE] := pipe[SRAM2];
  pipe[SRAM2] := pipe[SRAM1];
  undefine pipe[SRAM1];
  undefine pipe[WRITE].candidates;
  if InFlight(WRITE) then
    if isundefined(pipe[WRITE].park) then
      undefine pipe[WRITE].saw_way;
      undefine pipe[WRITE].saw_memory;
    endif;
  endif;

  -- Grant, then pre-select
  if Holding() then
    Grant();
  endif;
  if choose then
    PreSelect(p);
  endif;
  CountWaits();
end;

-- The RTL drops a pick whose entry no longer wants to retire. Here an entry
-- stops wanting only when it retires, so the invariant below shows that the
-- drop never happens.
function PickWants() : boolean;
begin
  if isundefined(pick) then
    return false;
  else
    return entry[pick].state = E_IO_DONE;
  endif;
end;

-- External events: memory data, snoop responses, IoReady, IoCommit and
-- CompAck. At most one fires per cycle, at the end of the cycle. A CompAck
-- waits in the input register while a retirement pick that has lost a cycle
-- retires.

function EventReady(e : EntryId) : boolean;
begin
  if InPipe(e) then
    return false;
  endif;
  switch entry[e].state
  case E_MEMORY:
    return true;
  case E_COMPACK:
    return !(pick_aged & PickWants());
  case E_SNOOP, E_INVALIDATE:
    return PipeEmpty();
  case E_COMMIT_WAIT:
    return PipeEmpty() &
           (OLD_IO_COMMIT_IN_ORDER ->
              !exists f : EntryId do Older(f, e) & entry[f].kind = K_IO end);
  else
    return false;
  endswitch;
end;

procedure ExternalEvent(e : EntryId);
begin
  switch entry[e].state
  case E_MEMORY:
    entry[e].state := E_FILL_READY;
    memory_free := memory_free + 1;
    WakeMemory();
  case E_SNOOP:
    entry[e].state := E_RESULT_READY;
  case E_INVALIDATE:
    entry[e].state := E_COMMIT_WAIT;
  case E_COMMIT_WAIT:
    entry[e].state := E_COMMIT_READY;
  case E_COMPACK:
    Retire(e);
  endswitch;
end;

--------------------------------------------------------------------------
-- I/O retirement

procedure CountRetireWaits();
begin
  for e : EntryId do
    if entry[e].state = E_IO_DONE then
      if isundefined(entry[e].retire_waited) then
        entry[e].retire_waited := 0;
      elsif entry[e].retire_waited <= RETIRE_BOUND then
        entry[e].retire_waited := entry[e].retire_waited + 1;
      endif;
    endif;
  end;
end;

-- One clock cycle. The retirement pick and its candidates are read from the
-- state at the start of the cycle, like every other register. The next pick
-- leaves out the entry picked now. The RTL takes it round-robin, and the model
-- has at most one candidate, which the assertion shows, so the order is not a
-- choice here.
procedure Clock(pass : boolean; p : EntryId; event : boolean; ev : EntryId;
                victim : Way; snoop : boolean);
var
  wants : boolean;
  ack : boolean;
  next : EntryId;
begin
  wants := PickWants();
  undefine next;
  for e : EntryId do
    if entry[e].state = E_IO_DONE & !(wants & e = pick) then
      assert isundefined(next) "two retirement candidates";
      next := e;
    endif;
  end;
  ack := false;
  if event then
    ack := entry[ev].state = E_COMPACK;
  endif;

  Cycle(pass, p, victim, snoop);
  if event then
    ExternalEvent(ev);
  endif;

  -- Retire on the pick unless a CompAck took the cycle
  if wants & !ack then
    Retire(pick);
  endif;
  pick_aged := wants & ack;
  if !pick_aged then
    if isundefined(next) then
      undefine pick;
    else
      pick := next;
    endif;
  endif;

  CountRetireWaits();
  retired := false;
end;

-- Clock. The parameters choose the pre-select pick, the external event,
-- the victim way and whether a hit needs snoops. The cheap terms of each
-- guard come first, to save time.
ruleset p : EntryId; ev : EntryId; victim : Way; snoop : boolean do
  rule "cycle with a pass and an event"
    (InFlight(DECIDE) | !snoop) & VictimChoice(victim) & EventReady(ev) & ArbitrationChoice(p)
  ==>
  begin
    Clock(true, p, true, ev, victim, snoop);
  end;
end;

ruleset p : EntryId; victim : Way; snoop : boolean do
  rule "cycle with a pass"
    (InFlight(DECIDE) | !snoop) & VictimChoice(victim) & ArbitrationChoice(p)
  ==>
  var
    nobody : EntryId;
  begin
    Clock(true, p, false, nobody, victim, snoop);
  end;
end;

ruleset ev : EntryId; victim : Way; snoop : boolean do
  rule "cycle with an event"
    (InFlight(DECIDE) | !snoop) & VictimChoice(victim) & EventReady(ev) &
    (forall e : EntryId do !Eligible(e) end)
  ==>
  var
    nobody : EntryId;
  begin
    Clock(false, nobody, true, ev, victim, snoop);
  end;
end;

ruleset victim : Way; snoop : boolean do
  rule "cycle"
    (InFlight(DECIDE) | !snoop) & VictimChoice(victim) &
    (forall e : EntryId do !Eligible(e) end)
  ==>
  var
    nobody : EntryId;
  begin
    Clock(false, nobody, false, nobody, victim, snoop);
  end;
end;

--------------------------------------------------------------------------
-- Requests and external events

function IoOrderOk(k : Kind) : boolean;
begin
  -- The bridge sends an I/O write only after the previous one's IoReady
  return (k = K_IO & !OLD_IO_COMMIT_IN_ORDER) ->
         !exists f : EntryId do Live(f) & entry[f].kind = K_IO & !IoAcquired(f) end;
end;

procedure NewEntry(e : EntryId; k : Kind; s : SetId; c : ClassId);
begin
  requests_left := requests_left - 1;
  undefine entry[e];
  entry[e].state := E_READY;
  entry[e].kind := k;
  entry[e].set := s;
  if k = K_CORE then
    entry[e].class := c;
  endif;
  entry[e].active := false;
  entry[e].filter := false;
  entry[e].want := W_NONE;
  entry[e].overtaken := 0;
  entry[e].waited := 0;
  entry[e].age := LiveCount() - 1;
end;

ruleset e : EntryId; l : Line; k : Kind; c : ClassId do
  rule "request to set 0"
    entry[e].state = E_FREE & requests_left > 0 & PipeEmpty() &
    (k = K_IO -> c = 0) & IoOrderOk(k)
  ==>
  begin
    NewEntry(e, k, 0, c);
    entry[e].line := l;
  end;
end;

ruleset e : EntryId do
  rule "request to set 1"
    entry[e].state = E_FREE & requests_left > 0 & PipeEmpty()
  ==>
  begin
    NewEntry(e, K_CORE, 1, 0);
  end;
end;

-- Traffic comes in rounds of REQUESTS requests and one mask write. Once the
-- tracker has drained the model starts again from reset, so any state in
-- which nothing but the clock can move is reported as a deadlock.
rule "next round"
  PipeEmpty() & (forall e : EntryId do !Live(e) end) & requests_left < REQUESTS
==>
begin
  Reset();
end;

-- Class 1 moves to the other way, so its waiters must wake
rule "class mask write"
  mask_writes_left > 0
==>
begin
  class_mask[1][0] := !class_mask[1][0];
  class_mask[1][1] := !class_mask[1][1];
  mask_writes_left := mask_writes_left - 1;
  WakeMaskWrite();
end;

--------------------------------------------------------------------------
-- Properties

invariant "one active entry per line"
  forall a : EntryId do forall b : EntryId do
    (a != b & Live(a) & Live(b) & entry[a].active & entry[b].active) ->
    !SameLine(a, b)
  end end;

invariant "a way is held by at most one entry"
  forall a : EntryId do forall b : EntryId do
    (a != b & Live(a) & Live(b) & !isundefined(entry[a].way) &
     !isundefined(entry[b].way) & EntrySet(a) = EntrySet(b)) ->
    entry[a].way != entry[b].way
  end end;

invariant "a line sits in at most one way"
  forall s : SetId do forall a : Way do forall b : Way do
    (a != b & tag[s][a].valid & tag[s][b].valid) -> (s = 0 & tag[s][a].line != tag[s][b].line)
  end end end;

invariant "no two passes on one set"
  forall a : Stage do forall b : Stage do
    (a < b & InFlight(a) & InFlight(b)) ->
    EntrySet(pipe[a].entry) != EntrySet(pipe[b].entry)
  end end;

invariant "a waiting requester is picked"
  forall e : EntryId do
    !isundefined(entry[e].waited) -> entry[e].waited <= WAIT_BOUND
  end;

invariant "retirement bound"
  forall e : EntryId do
    Live(e) -> entry[e].overtaken <= OVERTAKE_BOUND
  end;

invariant "the retirement pick names an entry that wants to retire"
  !isundefined(pick) -> entry[pick].state = E_IO_DONE;

invariant "a committed I/O write retires within the bound"
  forall e : EntryId do
    entry[e].state = E_IO_DONE -> entry[e].retire_waited <= RETIRE_BOUND
  end;

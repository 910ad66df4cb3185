-- Hauyne LLC core link with credits: two L2s, one home slice, two lines

const
  INCLUSIVE : true;

  -- Superseded rule, kept so that its counterexample can be replayed
  OLD_READ_DATA_WAITS_FOR_EVICTION : false;

  CORES : 2;
  LINES : 2;
  LIST_DEPTH : 3;
  REQUESTS : 2;
  VICTIMS : 1;

type
  Core : scalarset(CORES);
  Line : scalarset(LINES);
  ListIndex : 0..LIST_DEPTH - 1;
  ListCount : 0..LIST_DEPTH;
  RequestCount : 0..REQUESTS;
  VictimCount : 0..VICTIMS;

  CacheState : enum { C_I, C_S, C_E, C_M };
  Pending : enum { P_NONE, P_READ_SHARED, P_READ_UNIQUE };
  SnoopOp : enum { SNP_SHARED, SNP_UNIQUE, SNP_INV };
  UpRespKind : enum { UR_SNOOP, UR_COMPACK };
  HomeOp : enum { H_READ_SHARED, H_READ_UNIQUE, H_WRITEBACK, H_EVICT_CLEAN, H_VICTIM };
  Phase : enum { PH_SNOOP, PH_REPLY, PH_COMPACK };

  -- An L2 has one way for the two lines and one reply buffer. A line in the
  -- reply buffer has been granted and acknowledged and waits for the way.
  L2 : record
    state : array[Line] of CacheState;
    pending : array[Line] of Pending;
    buffered : Line;
    evict_valid : boolean;
    evict_line : Line;
    evict_dirty : boolean;
  end;

  -- Channels, one slot per class and core, shared by both lines. A full slot
  -- is a sender without a credit.
  RequestMsg : record
    line : Line;
    read_unique : boolean;
  end;

  EvictMsg : record
    line : Line;
    dirty : boolean;
  end;

  SnoopMsg : record
    line : Line;
    op : SnoopOp;
  end;

  UpRespMsg : record
    line : Line;
    kind : UpRespKind;
    invalid : boolean;
    dirty : boolean;
  end;

  ReadDataMsg : record
    line : Line;
    grant : CacheState;
  end;

  WbAckMsg : record
    line : Line;
  end;

  ListEntry : record
    op : HomeOp;
    source : Core;
  end;

  Active : record
    busy : boolean;
    op : HomeOp;
    source : Core;
    phase : Phase;
    to_snoop : array[Core] of boolean;
    waiting : array[Core] of boolean;
    dirty : boolean;
  end;

  Home : record
    present : array[Core] of boolean;
    exclusive : boolean;
    list : array[ListIndex] of ListEntry;
    count : ListCount;
    act : Active;
  end;

var
  cache : array[Core] of L2;
  request_channel : array[Core] of RequestMsg;
  evict_channel : array[Core] of EvictMsg;
  snoop_channel : array[Core] of SnoopMsg;
  up_response_channel : array[Core] of UpRespMsg;
  read_data_channel : array[Core] of ReadDataMsg;
  wback_channel : array[Core] of WbAckMsg;
  home : array[Line] of Home;

  -- Traffic left in the round. Every round restarts from reset once the
  -- slice is idle, so a state in which nothing can move is a deadlock.
  requests_left : array[Core] of RequestCount;
  victims_left : VictimCount;

-- Helpers

function Holds(c : Core; l : Line) : boolean;
begin
  return cache[c].state[l] != C_I;
end;

function InBuffer(c : Core; l : Line) : boolean;
begin
  if isundefined(cache[c].buffered) then
    return false;
  endif;
  return cache[c].buffered = l;
end;

-- A line in the way, not counting the reply buffer
function WayUsed(c : Core) : boolean;
begin
  return exists l : Line do Holds(c, l) & !InBuffer(c, l) end;
end;

function RequestOutstanding(c : Core) : boolean;
begin
  return exists l : Line do cache[c].pending[l] != P_NONE end;
end;

function NoPresence(l : Line) : boolean;
begin
  return forall c : Core do !home[l].present[c] end;
end;

procedure Append(l : Line; op : HomeOp; source : Core);
var
  n : ListCount;
begin
  n := home[l].count;
  assert n < LIST_DEPTH "line list overflow";
  home[l].list[n].op := op;
  home[l].list[n].source := source;
  home[l].count := n + 1;
end;

procedure Retire(l : Line);
begin
  undefine home[l].act;
  home[l].act.busy := false;
end;

procedure Activate(l : Line; op : HomeOp);
begin
  undefine home[l].act;
  home[l].act.busy := true;
  home[l].act.op := op;
  home[l].act.phase := PH_SNOOP;
  home[l].act.dirty := false;
  for c : Core do
    home[l].act.to_snoop[c] := false;
    home[l].act.waiting[c] := false;
  end;
end;

procedure Snoop(l : Line; c : Core);
begin
  home[l].act.to_snoop[c] := true;
  home[l].act.waiting[c] := true;
end;

function Idle() : boolean;
begin
  return
    (forall l : Line do
       !home[l].act.busy & home[l].count = 0 &
       forall c : Core do cache[c].pending[l] = P_NONE end
     end) &
    (forall c : Core do
       !cache[c].evict_valid & isundefined(cache[c].buffered)
     end);
end;

procedure Reset();
begin
  for c : Core do
    undefine cache[c];
    for l : Line do
      cache[c].state[l] := C_I;
      cache[c].pending[l] := P_NONE;
    end;
    cache[c].evict_valid := false;
    undefine request_channel[c];
    undefine evict_channel[c];
    undefine snoop_channel[c];
    undefine up_response_channel[c];
    undefine read_data_channel[c];
    undefine wback_channel[c];
  end;
  for l : Line do
    undefine home[l];
    for c : Core do
      home[l].present[c] := false;
    end;
    home[l].exclusive := false;
    home[l].count := 0;
    Retire(l);
  end;
  for c : Core do
    requests_left[c] := REQUESTS;
  end;
  victims_left := VICTIMS;
end;

startstate
begin
  Reset();
end;

rule "next round"
  Idle()
==>
begin
  Reset();
end;

--------------------------------------------------------------------------
-- L2 caches

ruleset c : Core; l : Line do

  rule "store"
    cache[c].state[l] = C_E
  ==>
  begin
    cache[c].state[l] := C_M;
  end;

  -- Rule 1: a request only with the reply buffer reserved. Rule 2: no request
  -- while an eviction of the line is unacknowledged.
  ruleset unique : boolean do
    rule "request"
      requests_left[c] > 0 &
      cache[c].state[l] = C_I & cache[c].pending[l] = P_NONE &
      isundefined(request_channel[c].line) &
      !(cache[c].evict_valid & cache[c].evict_line = l) &
      isundefined(cache[c].buffered) & !RequestOutstanding(c)
    ==>
    begin
      requests_left[c] := requests_left[c] - 1;
      if unique then
        cache[c].pending[l] := P_READ_UNIQUE;
      else
        cache[c].pending[l] := P_READ_SHARED;
      endif;
      request_channel[c].line := l;
      request_channel[c].read_unique := unique;
    end;
  end;

  -- Rule 2: at most one eviction outstanding until its WbAck. Clean lines
  -- leave with EvictClean only, so every eviction needs a credit.
  rule "eviction"
    Holds(c, l) & !InBuffer(c, l) & !cache[c].evict_valid &
    isundefined(evict_channel[c].line)
  ==>
  begin
    cache[c].evict_valid := true;
    cache[c].evict_line := l;
    cache[c].evict_dirty := cache[c].state[l] = C_M;
    evict_channel[c].line := l;
    evict_channel[c].dirty := cache[c].state[l] = C_M;
    cache[c].state[l] := C_I;
  end;

  -- The reply buffer's line moves into the way once the way is free
  rule "install"
    InBuffer(c, l) & !WayUsed(c)
  ==>
  begin
    undefine cache[c].buffered;
  end;

end;

ruleset c : Core do

  -- A snoop is answered from the line, the reply buffer or the writeback
  -- buffer, without waiting for anything but the response slot
  rule "snoop"
    !isundefined(snoop_channel[c].line) & isundefined(up_response_channel[c].line)
  ==>
  var
    l : Line;
    st : CacheState;
  begin
    l := snoop_channel[c].line;
    st := cache[c].state[l];
    up_response_channel[c].line := l;
    up_response_channel[c].kind := UR_SNOOP;
    up_response_channel[c].dirty := st = C_M |
      (st = C_I & cache[c].evict_valid & cache[c].evict_line = l & cache[c].evict_dirty);
    if snoop_channel[c].op = SNP_SHARED & st != C_I then
      cache[c].state[l] := C_S;
      up_response_channel[c].invalid := false;
    else
      cache[c].state[l] := C_I;
      up_response_channel[c].invalid := true;
      if InBuffer(c, l) then
        undefine cache[c].buffered;
      endif;
    endif;
    undefine snoop_channel[c];
  end;

  -- Read data goes into the reserved reply buffer. The superseded L2 took it
  -- only into a free way, once the WbAck of the way's eviction had arrived.
  rule "read data"
    !isundefined(read_data_channel[c].line) & isundefined(up_response_channel[c].line) &
    (OLD_READ_DATA_WAITS_FOR_EVICTION -> (!WayUsed(c) & !cache[c].evict_valid))
  ==>
  var
    l : Line;
  begin
    l := read_data_channel[c].line;
    assert cache[c].pending[l] != P_NONE "read data without a request";
    assert cache[c].state[l] = C_I "read data to a line still held";
    cache[c].state[l] := read_data_channel[c].grant;
    cache[c].pending[l] := P_NONE;
    if !OLD_READ_DATA_WAITS_FOR_EVICTION then
      assert isundefined(cache[c].buffered) "reply buffer overflow";
      cache[c].buffered := l;
    endif;
    undefine read_data_channel[c];
    up_response_channel[c].line := l;
    up_response_channel[c].kind := UR_COMPACK;
  end;

  rule "WbAck"
    !isundefined(wback_channel[c].line)
  ==>
  begin
    assert cache[c].evict_valid & cache[c].evict_line = wback_channel[c].line
      "WbAck without an eviction";
    cache[c].evict_valid := false;
    undefine cache[c].evict_line;
    undefine cache[c].evict_dirty;
    undefine wback_channel[c];
  end;

end;

--------------------------------------------------------------------------
-- Home

ruleset c : Core do

  rule "accept request"
    !isundefined(request_channel[c].line)
  ==>
  begin
    if request_channel[c].read_unique then
      Append(request_channel[c].line, H_READ_UNIQUE, c);
    else
      Append(request_channel[c].line, H_READ_SHARED, c);
    endif;
    undefine request_channel[c];
  end;

  rule "accept eviction"
    !isundefined(evict_channel[c].line)
  ==>
  begin
    if evict_channel[c].dirty then
      Append(evict_channel[c].line, H_WRITEBACK, c);
    else
      Append(evict_channel[c].line, H_EVICT_CLEAN, c);
    endif;
    undefine evict_channel[c];
  end;

  rule "snoop response"
    !isundefined(up_response_channel[c].line) & up_response_channel[c].kind = UR_SNOOP
  ==>
  var
    l : Line;
  begin
    l := up_response_channel[c].line;
    assert home[l].act.busy & home[l].act.phase = PH_SNOOP & home[l].act.waiting[c]
      "unexpected snoop response";
    home[l].act.waiting[c] := false;
    if up_response_channel[c].invalid then
      home[l].present[c] := false;
    else
      home[l].exclusive := false;
    endif;
    if NoPresence(l) then
      home[l].exclusive := false;
    endif;
    if up_response_channel[c].dirty then
      assert !home[l].act.dirty "second dirty snoop data";
      home[l].act.dirty := true;
    endif;
    undefine up_response_channel[c];
  end;

  rule "CompAck"
    !isundefined(up_response_channel[c].line) & up_response_channel[c].kind = UR_COMPACK
  ==>
  var
    l : Line;
  begin
    l := up_response_channel[c].line;
    assert home[l].act.busy & home[l].act.phase = PH_COMPACK & home[l].act.source = c
      "unexpected CompAck";
    undefine up_response_channel[c];
    Retire(l);
  end;

end;

ruleset l : Line do

  rule "start line list head"
    !home[l].act.busy & home[l].count > 0
  ==>
  var
    e : ListEntry;
    q : Core;
  begin
    e := home[l].list[0];
    for i : ListIndex do
      if i < LIST_DEPTH - 1 then
        home[l].list[i] := home[l].list[i + 1];
      endif;
    end;
    undefine home[l].list[LIST_DEPTH - 1];
    home[l].count := home[l].count - 1;
    q := e.source;
    Activate(l, e.op);
    home[l].act.source := q;

    switch e.op
    case H_READ_SHARED, H_READ_UNIQUE:
      for c : Core do
        if c != q & home[l].present[c] & (e.op = H_READ_UNIQUE | home[l].exclusive) then
          Snoop(l, c);
        endif;
      end;

    case H_WRITEBACK, H_EVICT_CLEAN:
      home[l].present[q] := false;
      if NoPresence(l) then
        home[l].exclusive := false;
      endif;
      home[l].act.phase := PH_REPLY;
    endswitch;
  end;

  -- Back-invalidation of this line for another line's miss. Inclusive: an
  -- LLC victim. Non-inclusive: a filter victim, which always has holders.
  rule "victim back-invalidation"
    victims_left > 0 & !home[l].act.busy & (!INCLUSIVE -> !NoPresence(l))
  ==>
  begin
    victims_left := victims_left - 1;
    Activate(l, H_VICTIM);
    for c : Core do
      if home[l].present[c] then
        Snoop(l, c);
      endif;
    end;
  end;

  -- Snoops leave one at a time, each when its core's snoop slot is free
  ruleset c : Core do
    rule "send snoop"
      home[l].act.busy & home[l].act.phase = PH_SNOOP & home[l].act.to_snoop[c] &
      isundefined(snoop_channel[c].line)
    ==>
    begin
      snoop_channel[c].line := l;
      switch home[l].act.op
      case H_READ_UNIQUE:
        snoop_channel[c].op := SNP_UNIQUE;
      case H_READ_SHARED:
        snoop_channel[c].op := SNP_SHARED;
      else
        snoop_channel[c].op := SNP_INV;
      endswitch;
      home[l].act.to_snoop[c] := false;
    end;
  end;

  rule "finish snoop phase"
    home[l].act.busy & home[l].act.phase = PH_SNOOP &
    forall c : Core do !home[l].act.waiting[c] end
  ==>
  begin
    if home[l].act.op = H_VICTIM then
      assert NoPresence(l) "victim keeps a holder";
      Retire(l);
    else
      home[l].act.phase := PH_REPLY;
    endif;
  end;

  -- Read data and WbAck wait for the core's credit
  rule "reply"
    home[l].act.busy & home[l].act.phase = PH_REPLY &
    ((home[l].act.op = H_READ_SHARED | home[l].act.op = H_READ_UNIQUE) ->
     isundefined(read_data_channel[home[l].act.source].line)) &
    ((home[l].act.op = H_WRITEBACK | home[l].act.op = H_EVICT_CLEAN) ->
     isundefined(wback_channel[home[l].act.source].line))
  ==>
  var
    q : Core;
  begin
    q := home[l].act.source;
    if home[l].act.op = H_WRITEBACK | home[l].act.op = H_EVICT_CLEAN then
      wback_channel[q].line := l;
      Retire(l);
    else
      read_data_channel[q].line := l;
      if home[l].act.op = H_READ_UNIQUE & home[l].act.dirty then
        read_data_channel[q].grant := C_M;
      elsif home[l].act.op = H_READ_UNIQUE |
            forall c : Core do c = q | !home[l].present[c] end then
        read_data_channel[q].grant := C_E;
      else
        read_data_channel[q].grant := C_S;
      endif;
      if home[l].act.op = H_READ_UNIQUE then
        for c : Core do
          home[l].present[c] := false;
        end;
      endif;
      home[l].exclusive := read_data_channel[q].grant != C_S;
      home[l].present[q] := true;
      home[l].act.phase := PH_COMPACK;
    endif;
  end;

end;

--------------------------------------------------------------------------
-- Properties

invariant "at most one writer or many readers"
  forall l : Line do forall a : Core do forall b : Core do
    (a != b & (cache[a].state[l] = C_E | cache[a].state[l] = C_M)) -> cache[b].state[l] = C_I
  end end end;

invariant "presence covers every holder"
  forall l : Line do forall c : Core do
    Holds(c, l) -> home[l].present[c]
  end end;

invariant "an E or M holder is the recorded owner"
  forall l : Line do forall c : Core do
    (cache[c].state[l] = C_E | cache[c].state[l] = C_M) ->
    (home[l].present[c] & home[l].exclusive)
  end end;

invariant "one line in the way"
  forall c : Core do
    forall a : Line do forall b : Line do
      (a != b & Holds(c, a) & Holds(c, b)) -> (InBuffer(c, a) | InBuffer(c, b))
    end end
  end;

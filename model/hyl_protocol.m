-- Hauyne LLC coherence protocol: L2s, the I/O bridge or the maintenance walker, and one home, one line

const
  INCLUSIVE : true;

  -- Superseded rules, kept so that each counterexample can be replayed
  OLD_WB_BUFFER_CLEAN : false;
  OLD_SNPONCE_CHANGES_PRESENCE : false;
  OLD_VICTIM_KEPT_ON_READ_ERROR : false;
  OLD_SNOOP_DATA_INTO_REPLACED_WAY : false;
  OLD_IOREADY_WITHOUT_ERROR : false;
  OLD_SNPONCE_BUFFER_ANSWERS_I : false;
  OLD_VICTIM_DATA_INTO_OWN_FILL_WAY : false;

  -- Run configurations. The I/O bridge and the maintenance walker each have
  -- a run of their own with two cores, because with three cores neither run
  -- finished its liveness check within five minutes.
  IO_RUN : false;
  MAINTENANCE_RUN : false;
  CORES : (IO_RUN | MAINTENANCE_RUN) ? 2 : 3;
  LIST_DEPTH : 4;

type
  Core : scalarset(CORES);
  ListIndex : 0..LIST_DEPTH - 1;
  ListCount : 0..LIST_DEPTH;

  -- Data is tracked against the last write in coherence order. Only equality
  -- with the newest version is ever checked, so marking a copy newest or
  -- older is exact. BAD is garbage merged from a failed read.
  Value : enum { OLD, NEW, BAD };

  CacheState : enum { C_I, C_S, C_E, C_F, C_M };
  Pending : enum { P_NONE, P_READ_SHARED, P_READ_UNIQUE, P_UPGRADE };
  EvictKind : enum { EV_WRITEBACK, EV_CLEAN };

  RequestOp : enum { RQ_READ_SHARED, RQ_READ_UNIQUE, RQ_UPGRADE };
  SnoopOp : enum { SNP_SHARED, SNP_UNIQUE, SNP_INV, SNP_ONCE };
  FinalState : enum { FS_I, FS_S, FS_UNCHANGED };
  UpRespKind : enum { UR_SNOOP, UR_COMPACK };
  DownRespOp : enum { DR_COMP, DR_WBACK };

  IoOp : enum { IO_READ, IO_WRITE_FULL, IO_WRITE_PARTIAL };
  IoRespOp : enum { IR_READY, IR_DONE };
  BridgeState : enum { BR_IDLE, BR_READ, BR_WRITE };

  HomeOp : enum {
    H_READ_SHARED, H_READ_UNIQUE, H_UPGRADE, H_WRITEBACK, H_EVICT_CLEAN,
    H_IO_READ, H_IO_WRITE_FULL, H_IO_WRITE_PARTIAL, H_VICTIM, H_CLEAN, H_FLUSH
  };
  MaintOp : enum { MT_CLEAN, MT_FLUSH };
  Phase : enum { PH_SNOOP, PH_COMPACK, PH_COMMIT };

  Cache : record
    state : CacheState;
    pending : Pending;
    data : Value;
    evict_valid : boolean;
    evict_kind : EvictKind;
    evict_data : Value;
  end;

  -- Channels, one slot per class and agent
  RequestMsg : record
    op : RequestOp;
  end;

  EvictMsg : record
    kind : EvictKind;
    data : Value;
  end;

  UpRespMsg : record
    kind : UpRespKind;
    final : FinalState;
    has_data : boolean;
    dirty : boolean;
    data : Value;
  end;

  SnoopMsg : record
    op : SnoopOp;
  end;

  DownRespMsg : record
    op : DownRespOp;
  end;

  ReadDataMsg : record
    grant : CacheState;
    failed : boolean;
    data : Value;
  end;

  IoRequestMsg : record
    op : IoOp;
  end;

  IoCommitMsg : record
    cancel : boolean;
    bad : boolean;
  end;

  IoRespMsg : record
    op : IoRespOp;
    failed : boolean;
    has_data : boolean;
    data : Value;
  end;

  ListEntry : record
    op : HomeOp;
    source : Core;
    data : Value;
  end;

  Active : record
    busy : boolean;
    op : HomeOp;
    source : Core;
    phase : Phase;
    waiting : array[Core] of boolean;
    buffer_valid : boolean;
    buffer_dirty : boolean;
    buffer_data : Value;
    ordered : boolean;
    own_fill : boolean;
    fill_way : boolean;
  end;

var
  cache : array[Core] of Cache;

  request_channel : array[Core] of RequestMsg;
  evict_channel : array[Core] of EvictMsg;
  up_response_channel : array[Core] of UpRespMsg;
  snoop_channel : array[Core] of SnoopMsg;
  down_response_channel : array[Core] of DownRespMsg;
  read_data_channel : array[Core] of ReadDataMsg;

  bridge : BridgeState;
  bridge_partial : boolean;
  io_request_channel : IoRequestMsg;
  io_commit_channel : IoCommitMsg;
  io_response_channel : IoRespMsg;
  io_read_done : boolean;
  maint_busy : boolean;

  -- Home
  llc_valid : boolean;
  llc_dirty : boolean;
  llc_data : Value;
  llc_victim : boolean;
  present : array[Core] of boolean;
  exclusive : boolean;
  forwarder : Core;
  memory : Value;

  line_list : array[ListIndex] of ListEntry;
  list_count : ListCount;
  act : Active;

-- Helpers

function Holds(c : Core) : boolean;
begin
  return cache[c].state != C_I;
end;

function NoPresence() : boolean;
begin
  return forall c : Core do !present[c] end;
end;

procedure TidyPresence();
begin
  if NoPresence() then
    exclusive := false;
  endif;
  if !isundefined(forwarder) then
    if !present[forwarder] | exclusive then
      undefine forwarder;
    endif;
  endif;
end;

procedure Age(var v : Value);
begin
  if !isundefined(v) then
    if v = NEW then
      v := OLD;
    endif;
  endif;
end;

-- Every copy of the newest value becomes an older one
procedure AgeAll();
begin
  for c : Core do
    Age(cache[c].data);
    Age(cache[c].evict_data);
    Age(evict_channel[c].data);
    Age(up_response_channel[c].data);
    Age(read_data_channel[c].data);
  end;
  for i : ListIndex do
    Age(line_list[i].data);
  end;
  Age(io_response_channel.data);
  Age(act.buffer_data);
  Age(llc_data);
  Age(memory);
end;

procedure Append(op : HomeOp; source : Core; data : Value);
begin
  assert list_count < LIST_DEPTH "line list overflow";
  line_list[list_count].op := op;
  if !isundefined(source) then
    line_list[list_count].source := source;
  endif;
  if !isundefined(data) then
    line_list[list_count].data := data;
  endif;
  list_count := list_count + 1;
end;

procedure SendSnoop(c : Core; op : SnoopOp);
begin
  assert isundefined(snoop_channel[c].op) "snoop channel overflow";
  snoop_channel[c].op := op;
  act.waiting[c] := true;
end;

procedure SendUp(c : Core; kind : UpRespKind; final : FinalState;
                 has_data : boolean; dirty : boolean; data : Value);
begin
  assert isundefined(up_response_channel[c].kind) "snoop response channel overflow";
  up_response_channel[c].kind := kind;
  if kind = UR_SNOOP then
    up_response_channel[c].final := final;
    up_response_channel[c].has_data := has_data;
    if has_data then
      up_response_channel[c].dirty := dirty;
      up_response_channel[c].data := data;
    endif;
  endif;
end;

procedure SendDownResp(c : Core; op : DownRespOp);
begin
  assert isundefined(down_response_channel[c].op) "response channel overflow";
  down_response_channel[c].op := op;
end;

procedure SendReadData(c : Core; grant : CacheState; failed : boolean; data : Value);
begin
  assert isundefined(read_data_channel[c].grant) "read data channel overflow";
  read_data_channel[c].failed := failed;
  if !failed then
    read_data_channel[c].grant := grant;
    read_data_channel[c].data := data;
  else
    read_data_channel[c].grant := C_I;
  endif;
end;

procedure SendIoResp(op : IoRespOp; failed : boolean; has_data : boolean; data : Value);
begin
  assert isundefined(io_response_channel.op) "I/O response channel overflow";
  io_response_channel.op := op;
  io_response_channel.failed := failed;
  io_response_channel.has_data := has_data;
  if has_data then
    io_response_channel.data := data;
  endif;
end;

procedure Retire();
begin
  if !isundefined(act.busy) then
    if act.busy & (act.op = H_CLEAN | act.op = H_FLUSH) then
      maint_busy := false;
    endif;
  endif;
  undefine act;
  act.busy := false;
  for c : Core do
    act.waiting[c] := false;
  end;
  act.buffer_valid := false;
  act.ordered := false;
  act.own_fill := false;
  act.fill_way := false;
end;

-- Dirty snoop data of a filter victim or an I/O write goes to the LLC when the
-- line is present there and its way is not held by a fill, the victim's own
-- requester included, else to memory.
procedure PlaceSnoopData(data : Value);
begin
  if INCLUSIVE & act.op = H_VICTIM then
    memory := data;
  elsif llc_valid & (!llc_victim | (OLD_SNOOP_DATA_INTO_REPLACED_WAY & !act.own_fill) |
                     (OLD_VICTIM_DATA_INTO_OWN_FILL_WAY & act.own_fill)) then
    llc_data := data;
    llc_dirty := true;
  else
    memory := data;
  endif;
end;

function Waiting() : boolean;
begin
  return exists c : Core do act.waiting[c] end;
end;

-- Start of a transaction at the head of the line list
procedure StartTransaction(e : ListEntry; allocate : boolean);
var
  q : Core;
  others : array[Core] of boolean;
begin
  undefine act;
  act.busy := true;
  act.op := e.op;
  act.phase := PH_SNOOP;
  act.buffer_valid := false;
  act.ordered := false;
  act.own_fill := false;
  act.fill_way := false;
  for c : Core do
    act.waiting[c] := false;
  end;
  if !isundefined(e.source) then
    q := e.source;
    act.source := q;
  endif;

  -- Stale own bit dropped, except that an Upgrade needs it
  for c : Core do
    others[c] := present[c];
  end;
  if !isundefined(q) then
    others[q] := false;
  endif;
  if act.op = H_UPGRADE & !present[q] then
    act.op := H_READ_UNIQUE;
  endif;

  switch act.op
  case H_READ_SHARED:
    if exclusive then
      for c : Core do
        if others[c] then
          SendSnoop(c, SNP_SHARED);
        endif;
      end;
    elsif !isundefined(forwarder) then
      if others[forwarder] then
        SendSnoop(forwarder, SNP_SHARED);
      endif;
    endif;

  case H_READ_UNIQUE:
    for c : Core do
      if others[c] then
        if exclusive then
          SendSnoop(c, SNP_UNIQUE);
        elsif isundefined(forwarder) then
          SendSnoop(c, SNP_INV);
        elsif c = forwarder then
          SendSnoop(c, SNP_UNIQUE);
        else
          SendSnoop(c, SNP_INV);
        endif;
      endif;
    end;

  case H_UPGRADE:
    for c : Core do
      if others[c] then
        SendSnoop(c, SNP_INV);
      endif;
    end;

  case H_WRITEBACK:
    if exclusive & present[q] then
      if llc_valid then
        llc_data := e.data;
        llc_dirty := true;
      elsif allocate then
        llc_valid := true;
        llc_dirty := true;
        llc_data := e.data;
      else
        assert !INCLUSIVE "inclusive owner without an LLC copy";
        memory := e.data;
      endif;
    endif;
    present[q] := false;
    TidyPresence();
    SendDownResp(q, DR_WBACK);
    Retire();

  case H_EVICT_CLEAN:
    present[q] := false;
    TidyPresence();
    SendDownResp(q, DR_WBACK);
    Retire();

  case H_IO_READ:
    if exclusive then
      for c : Core do
        if present[c] then
          SendSnoop(c, SNP_ONCE);
        endif;
      end;
    endif;

  case H_IO_WRITE_FULL, H_IO_WRITE_PARTIAL:
    for c : Core do
      if present[c] then
        SendSnoop(c, SNP_INV);
      endif;
    end;

  -- Sharers never hold dirty data, so a clean snoops only an exclusive owner
  case H_CLEAN:
    if exclusive then
      for c : Core do
        if present[c] then
          SendSnoop(c, SNP_ONCE);
        endif;
      end;
    elsif llc_valid & llc_dirty then
      memory := llc_data;
      llc_dirty := false;
    endif;
    if !Waiting() then
      Retire();
    endif;

  case H_FLUSH:
    for c : Core do
      if present[c] then
        SendSnoop(c, SNP_INV);
      endif;
    end;
    if !Waiting() then
      if llc_valid & llc_dirty then
        memory := llc_data;
      endif;
      llc_valid := false;
      llc_dirty := false;
      undefine llc_data;
      Retire();
    endif;
  endswitch;

  -- A non-inclusive miss that snoops takes and locks its fill way now, and
  -- reads memory only if no snoop brings data. Clean snoop data or the memory
  -- data fills the way, and after dirty snoop data it stays invalid.
  if !INCLUSIVE & !llc_valid & Waiting() &
     (act.op = H_READ_SHARED | act.op = H_READ_UNIQUE) then
    act.fill_way := true;
  endif;
end;

function NeedsMemory() : boolean;
begin
  -- A victim's way is refilled by a read that may fail
  if act.op = H_VICTIM then
    return INCLUSIVE | act.own_fill;
  endif;
  if act.buffer_valid | llc_valid then
    return false;
  endif;
  switch act.op
  case H_READ_SHARED, H_READ_UNIQUE, H_IO_READ, H_IO_WRITE_PARTIAL:
    return true;
  else
    return false;
  endswitch;
end;

startstate
begin
  for c : Core do
    undefine cache[c];
    cache[c].state := C_I;
    cache[c].pending := P_NONE;
    cache[c].evict_valid := false;
    undefine request_channel[c];
    undefine evict_channel[c];
    undefine up_response_channel[c];
    undefine snoop_channel[c];
    undefine down_response_channel[c];
    undefine read_data_channel[c];
    present[c] := false;
  end;
  bridge := BR_IDLE;
  undefine bridge_partial;
  undefine io_request_channel;
  undefine io_commit_channel;
  undefine io_response_channel;
  io_read_done := false;
  maint_busy := false;
  llc_valid := false;
  llc_dirty := false;
  undefine llc_data;
  llc_victim := false;
  exclusive := false;
  undefine forwarder;
  memory := NEW;
  undefine line_list;
  list_count := 0;
  Retire();
end;

--------------------------------------------------------------------------
-- L2 caches

ruleset c : Core do

  rule "store"
    cache[c].state = C_E | cache[c].state = C_M
  ==>
  begin
    AgeAll();
    cache[c].state := C_M;
    cache[c].data := NEW;
  end;

  rule "silent eviction"
    (cache[c].state = C_S | cache[c].state = C_E | cache[c].state = C_F) &
    cache[c].pending = P_NONE
  ==>
  begin
    cache[c].state := C_I;
    undefine cache[c].data;
  end;

  rule "EvictClean"
    (cache[c].state = C_S | cache[c].state = C_E | cache[c].state = C_F) &
    cache[c].pending = P_NONE & !cache[c].evict_valid
  ==>
  begin
    cache[c].state := C_I;
    undefine cache[c].data;
    cache[c].evict_valid := true;
    cache[c].evict_kind := EV_CLEAN;
    evict_channel[c].kind := EV_CLEAN;
  end;

  rule "WriteBack"
    cache[c].state = C_M & cache[c].pending = P_NONE & !cache[c].evict_valid
  ==>
  begin
    cache[c].state := C_I;
    cache[c].evict_valid := true;
    cache[c].evict_kind := EV_WRITEBACK;
    cache[c].evict_data := cache[c].data;
    evict_channel[c].kind := EV_WRITEBACK;
    evict_channel[c].data := cache[c].data;
    undefine cache[c].data;
  end;

  rule "ReadShared"
    cache[c].state = C_I & cache[c].pending = P_NONE & !cache[c].evict_valid
  ==>
  begin
    cache[c].pending := P_READ_SHARED;
    request_channel[c].op := RQ_READ_SHARED;
  end;

  rule "ReadUnique"
    cache[c].state = C_I & cache[c].pending = P_NONE & !cache[c].evict_valid
  ==>
  begin
    cache[c].pending := P_READ_UNIQUE;
    request_channel[c].op := RQ_READ_UNIQUE;
  end;

  rule "Upgrade"
    (cache[c].state = C_S | cache[c].state = C_F) & cache[c].pending = P_NONE
  ==>
  begin
    cache[c].pending := P_UPGRADE;
    request_channel[c].op := RQ_UPGRADE;
  end;

  -- Snoops are answered from the cache or from the writeback buffer copy
  rule "snoop"
    !isundefined(snoop_channel[c].op) & isundefined(up_response_channel[c].kind)
  ==>
  var
    op : SnoopOp;
    st : CacheState;
    from_buffer : boolean;
    final : FinalState;
    has_data : boolean;
    dirty : boolean;
    data : Value;
  begin
    op := snoop_channel[c].op;
    undefine snoop_channel[c];
    st := cache[c].state;
    from_buffer := st = C_I & cache[c].evict_valid & cache[c].evict_kind = EV_WRITEBACK;
    has_data := false;
    dirty := false;
    if from_buffer then
      has_data := true;
      dirty := !OLD_WB_BUFFER_CLEAN;
      data := cache[c].evict_data;
    elsif st = C_M then
      has_data := true;
      dirty := true;
      data := cache[c].data;
    elsif (st = C_E | st = C_F) & (op = SNP_SHARED | op = SNP_UNIQUE) then
      has_data := true;
      data := cache[c].data;
    endif;

    switch op
    case SNP_SHARED:
      if st = C_I then
        final := FS_I;
      else
        final := FS_S;
        cache[c].state := C_S;
      endif;
    case SNP_UNIQUE, SNP_INV:
      final := FS_I;
      cache[c].state := C_I;
      undefine cache[c].data;
    case SNP_ONCE:
      if OLD_SNPONCE_BUFFER_ANSWERS_I & from_buffer then
        final := FS_I;
      elsif OLD_SNPONCE_CHANGES_PRESENCE then
        if st = C_I then
          final := FS_I;
        else
          final := FS_S;
        endif;
      else
        final := FS_UNCHANGED;
      endif;
    endswitch;
    -- An I/O read is ordered at the owner's answer, so a store the owner
    -- makes after answering comes later in coherence order.
    if op = SNP_ONCE then
      if has_data then
        assert data = NEW "I/O read does not see the last write";
      elsif llc_valid then
        assert llc_data = NEW "I/O read does not see the last write";
      else
        assert memory = NEW "I/O read does not see the last write";
      endif;
    endif;
    SendUp(c, UR_SNOOP, final, has_data, dirty, data);
  end;

  rule "read data"
    !isundefined(read_data_channel[c].grant) & isundefined(up_response_channel[c].kind)
  ==>
  begin
    assert cache[c].pending != P_NONE "read data without a request";
    assert cache[c].state = C_I "read data to a line still held";
    if !read_data_channel[c].failed then
      cache[c].state := read_data_channel[c].grant;
      cache[c].data := read_data_channel[c].data;
    endif;
    cache[c].pending := P_NONE;
    undefine read_data_channel[c];
    SendUp(c, UR_COMPACK, FS_I, false, false, OLD);
  end;

  rule "Comp"
    !isundefined(down_response_channel[c].op) & down_response_channel[c].op = DR_COMP &
    isundefined(up_response_channel[c].kind)
  ==>
  begin
    assert cache[c].pending = P_UPGRADE "Comp without an Upgrade";
    assert cache[c].state = C_S | cache[c].state = C_F "Comp to an invalidated line";
    cache[c].state := C_E;
    cache[c].pending := P_NONE;
    undefine down_response_channel[c];
    SendUp(c, UR_COMPACK, FS_I, false, false, OLD);
  end;

  rule "WbAck"
    !isundefined(down_response_channel[c].op) & down_response_channel[c].op = DR_WBACK
  ==>
  begin
    assert cache[c].evict_valid "WbAck without an eviction";
    cache[c].evict_valid := false;
    undefine cache[c].evict_kind;
    undefine cache[c].evict_data;
    undefine down_response_channel[c];
  end;

end;

--------------------------------------------------------------------------
-- I/O bridge, one line operation at a time

rule "IoRead"
  IO_RUN & bridge = BR_IDLE
==>
begin
  bridge := BR_READ;
  io_request_channel.op := IO_READ;
end;

ruleset partial : boolean do
  rule "IoWrite"
    IO_RUN & bridge = BR_IDLE
  ==>
  begin
    bridge := BR_WRITE;
    bridge_partial := partial;
    if partial then
      io_request_channel.op := IO_WRITE_PARTIAL;
    else
      io_request_channel.op := IO_WRITE_FULL;
    endif;
  end;
end;

rule "IoReady"
  !isundefined(io_response_channel.op) & io_response_channel.op = IR_READY
==>
begin
  assert bridge = BR_WRITE "IoReady without a write";
  assert isundefined(io_commit_channel.cancel) "commit channel overflow";
  if bridge_partial & io_response_channel.failed then
    io_commit_channel.cancel := true;
  else
    io_commit_channel.cancel := false;
    io_commit_channel.bad := bridge_partial & io_response_channel.has_data &
                             io_response_channel.data = BAD;
  endif;
  undefine io_response_channel;
end;

rule "IoDone"
  !isundefined(io_response_channel.op) & io_response_channel.op = IR_DONE
==>
begin
  assert bridge = BR_WRITE "IoDone without a write";
  bridge := BR_IDLE;
  undefine bridge_partial;
  undefine io_response_channel;
end;

rule "I/O read data"
  io_read_done
==>
begin
  assert bridge = BR_READ "read data without an I/O read";
  bridge := BR_IDLE;
  io_read_done := false;
end;

--------------------------------------------------------------------------
-- Maintenance walker, one transaction at a time. A visit that selects the
-- line issues a transaction that is ordered on the line like a request.

ruleset op : MaintOp do
  rule "maintenance visit"
    MAINTENANCE_RUN & !maint_busy
  ==>
  var
    nobody : Core;
    no_data : Value;
  begin
    maint_busy := true;
    if op = MT_CLEAN then
      Append(H_CLEAN, nobody, no_data);
    else
      Append(H_FLUSH, nobody, no_data);
    endif;
  end;
end;

--------------------------------------------------------------------------
-- Home

ruleset c : Core do

  rule "accept request"
    !isundefined(request_channel[c].op)
  ==>
  var
    no_data : Value;
  begin
    switch request_channel[c].op
    case RQ_READ_SHARED:
      Append(H_READ_SHARED, c, no_data);
    case RQ_READ_UNIQUE:
      Append(H_READ_UNIQUE, c, no_data);
    case RQ_UPGRADE:
      Append(H_UPGRADE, c, no_data);
    endswitch;
    undefine request_channel[c];
  end;

  rule "accept eviction"
    !isundefined(evict_channel[c].kind)
  ==>
  var
    no_data : Value;
  begin
    if evict_channel[c].kind = EV_WRITEBACK then
      Append(H_WRITEBACK, c, evict_channel[c].data);
    else
      Append(H_EVICT_CLEAN, c, no_data);
    endif;
    undefine evict_channel[c];
  end;

  rule "snoop response"
    !isundefined(up_response_channel[c].kind) & up_response_channel[c].kind = UR_SNOOP
  ==>
  begin
    assert act.busy & act.phase = PH_SNOOP & act.waiting[c] "unexpected snoop response";
    act.waiting[c] := false;
    switch up_response_channel[c].final
    case FS_I:
      present[c] := false;
    case FS_S:
      exclusive := false;
    case FS_UNCHANGED:
    endswitch;
    TidyPresence();

    if act.op = H_IO_READ then
      act.ordered := true;
    endif;

    -- A non-inclusive victim's data waits in the buffer for its home pass
    if up_response_channel[c].has_data then
      if up_response_channel[c].dirty & ((act.op = H_VICTIM & INCLUSIVE) |
                                        act.op = H_IO_WRITE_FULL |
                                        act.op = H_IO_WRITE_PARTIAL) then
        PlaceSnoopData(up_response_channel[c].data);
      endif;
      assert !act.buffer_valid "second snoop data";
      act.buffer_valid := true;
      act.buffer_dirty := up_response_channel[c].dirty;
      act.buffer_data := up_response_channel[c].data;
    endif;
    undefine up_response_channel[c];
  end;

  rule "CompAck"
    !isundefined(up_response_channel[c].kind) & up_response_channel[c].kind = UR_COMPACK
  ==>
  begin
    assert act.busy & act.phase = PH_COMPACK & act.source = c "unexpected CompAck";
    undefine up_response_channel[c];
    Retire();
  end;

end;

rule "accept I/O request"
  !isundefined(io_request_channel.op)
==>
var
  nobody : Core;
  no_data : Value;
begin
  switch io_request_channel.op
  case IO_READ:
    Append(H_IO_READ, nobody, no_data);
  case IO_WRITE_FULL:
    Append(H_IO_WRITE_FULL, nobody, no_data);
  case IO_WRITE_PARTIAL:
    Append(H_IO_WRITE_PARTIAL, nobody, no_data);
  endswitch;
  undefine io_request_channel;
end;

-- A core WriteBack that misses in the non-inclusive LLC may allocate
ruleset allocate : boolean do
  rule "start line list head"
    !act.busy & list_count > 0 & !llc_victim &
    (allocate -> (!INCLUSIVE & line_list[0].op = H_WRITEBACK & !llc_valid))
  ==>
  var
    e : ListEntry;
  begin
    e := line_list[0];
    for i : ListIndex do
      if i < LIST_DEPTH - 1 then
        line_list[i] := line_list[i + 1];
      endif;
    end;
    undefine line_list[LIST_DEPTH - 1];
    list_count := list_count - 1;
    StartTransaction(e, allocate);
  end;
end;

-- Back-invalidation of this line as the victim of a miss to another line.
-- Inclusive: its LLC way. Non-inclusive: its filter way, and the miss's own
-- fill may have chosen this line's LLC way in the same decide pass. The miss's
-- memory read goes out with the SnpInvs, and its fill waits for both.
ruleset own_way : boolean do
  rule "victim back-invalidation"
    !act.busy & (INCLUSIVE -> llc_valid) & (!INCLUSIVE -> !NoPresence()) &
    (own_way -> (!INCLUSIVE & llc_valid & !llc_victim))
  ==>
  begin
    undefine act;
    act.busy := true;
    act.op := H_VICTIM;
    act.phase := PH_SNOOP;
    act.buffer_valid := false;
    act.ordered := false;
    act.own_fill := own_way;
    act.fill_way := false;
    for c : Core do
      act.waiting[c] := false;
    end;

    -- The LLC victim's dirty copy leaves before any snoop data of the line
    if (INCLUSIVE | own_way) & llc_dirty then
      memory := llc_data;
      llc_dirty := false;
    endif;
    if own_way then
      llc_victim := true;
    endif;

    for c : Core do
      if present[c] then
        SendSnoop(c, SNP_INV);
      endif;
    end;
  end;
end;

-- Non-inclusive only: this line's LLC way is replaced by another line's fill.
-- The way stays valid and locked from the victim read to the fill. It cannot
-- be chosen while a filter victim of this line waits to place its data.
rule "LLC victim chosen"
  !INCLUSIVE & llc_valid & !llc_victim &
  (act.busy -> (act.op = H_VICTIM & OLD_SNOOP_DATA_INTO_REPLACED_WAY))
==>
begin
  if llc_dirty then
    memory := llc_data;
    llc_dirty := false;
  endif;
  llc_victim := true;
end;

rule "LLC victim filled"
  llc_victim & !(act.busy & act.own_fill)
==>
begin
  llc_valid := false;
  llc_dirty := false;
  undefine llc_data;
  llc_victim := false;
end;

-- Decision once every snoop response is in. A memory read may fail.
ruleset read_error : boolean do
  rule "finish snoop phase"
    act.busy & act.phase = PH_SNOOP & !Waiting() & (read_error -> NeedsMemory())
  ==>
  var
    q : Core;
    data : Value;
    dirty : boolean;
    no_data : Value;
  begin
    if !isundefined(act.source) then
      q := act.source;
    endif;

    -- Data source
    dirty := false;
    if act.buffer_valid then
      data := act.buffer_data;
      dirty := act.buffer_dirty;
    elsif llc_valid then
      data := llc_data;
    elsif !read_error then
      data := memory;
    endif;

    switch act.op
    case H_READ_SHARED:
      if read_error then
        SendReadData(q, C_I, true, no_data);
      else
        assert act.fill_way | !act.buffer_valid | llc_valid "snoop data without a way";
        if act.buffer_valid & dirty then
          if llc_valid then
            llc_data := data;
            llc_dirty := true;
          else
            assert !INCLUSIVE "inclusive sharer without an LLC copy";
            memory := data;
          endif;
        elsif !llc_valid then
          llc_valid := true;
          llc_dirty := false;
          llc_data := data;
        endif;
        if !exists c : Core do c != q & present[c] end then
          SendReadData(q, C_E, false, data);
          present[q] := true;
          exclusive := true;
        else
          SendReadData(q, C_F, false, data);
          exclusive := false;
          forwarder := q;
        endif;
        present[q] := true;
        TidyPresence();
      endif;
      act.phase := PH_COMPACK;

    case H_READ_UNIQUE:
      if read_error then
        SendReadData(q, C_I, true, no_data);
      else
        assert act.fill_way | !act.buffer_valid | llc_valid "snoop data without a way";
        if !llc_valid & !dirty then
          llc_valid := true;
          llc_dirty := false;
          llc_data := data;
        endif;
        if dirty then
          SendReadData(q, C_M, false, data);
        else
          SendReadData(q, C_E, false, data);
        endif;
        for c : Core do
          present[c] := false;
        end;
        present[q] := true;
        exclusive := true;
        TidyPresence();
      endif;
      act.phase := PH_COMPACK;

    case H_UPGRADE:
      SendDownResp(q, DR_COMP);
      for c : Core do
        present[c] := false;
      end;
      present[q] := true;
      exclusive := true;
      TidyPresence();
      act.phase := PH_COMPACK;

    case H_IO_READ:
      if !read_error & !act.ordered then
        assert data = NEW "I/O read does not see the last write";
      endif;
      io_read_done := true;
      Retire();

    case H_IO_WRITE_FULL:
      assert NoPresence() "I/O write acquired with holders";
      SendIoResp(IR_READY, false, false, no_data);
      act.phase := PH_COMMIT;

    case H_IO_WRITE_PARTIAL:
      assert NoPresence() "I/O write acquired with holders";
      if read_error & OLD_IOREADY_WITHOUT_ERROR then
        SendIoResp(IR_READY, false, true, BAD);
      else
        SendIoResp(IR_READY, read_error, !read_error, data);
      endif;
      act.phase := PH_COMMIT;

    case H_VICTIM:
      for c : Core do
        present[c] := false;
      end;
      TidyPresence();
      -- Home pass of a non-inclusive victim, while the miss's read may still
      -- be out, and before the fill
      if !INCLUSIVE & act.buffer_valid & act.buffer_dirty then
        PlaceSnoopData(act.buffer_data);
      endif;
      -- The fill writes the way with the new line, or invalid after a read error
      if INCLUSIVE | act.own_fill then
        if !(read_error & OLD_VICTIM_KEPT_ON_READ_ERROR) then
          llc_valid := false;
          llc_dirty := false;
          undefine llc_data;
        endif;
        llc_victim := false;
      endif;
      Retire();

    case H_CLEAN:
      if act.buffer_valid & act.buffer_dirty then
        memory := act.buffer_data;
        if llc_valid then
          llc_data := act.buffer_data;
        endif;
      elsif llc_valid & llc_dirty then
        memory := llc_data;
      endif;
      llc_dirty := false;
      assert memory = NEW |
             (exists c : Core do
                cache[c].state = C_M |
                (cache[c].evict_valid & cache[c].evict_kind = EV_WRITEBACK &
                 cache[c].evict_data = NEW)
              end) "clean leaves the newest data out of memory";
      Retire();

    case H_FLUSH:
      if act.buffer_valid & act.buffer_dirty then
        memory := act.buffer_data;
      elsif llc_valid & llc_dirty then
        memory := llc_data;
      endif;
      llc_valid := false;
      llc_dirty := false;
      undefine llc_data;
      for c : Core do
        present[c] := false;
      end;
      TidyPresence();
      assert memory = NEW "flush leaves the newest data out of memory";
      assert forall c : Core do !Holds(c) end "flush leaves a holder";
      Retire();
    endswitch;
  end;
end;

rule "IoCommit or IoCancel"
  !isundefined(io_commit_channel.cancel)
==>
begin
  assert act.busy & act.phase = PH_COMMIT "IoCommit without an acquired write";
  assert NoPresence() & forall c : Core do !Holds(c) end "I/O write committed with holders";
  if !io_commit_channel.cancel then
    AgeAll();
    llc_valid := true;
    llc_dirty := true;
    if io_commit_channel.bad then
      llc_data := BAD;
    else
      llc_data := NEW;
    endif;
  endif;
  undefine io_commit_channel;
  SendIoResp(IR_DONE, false, false, OLD);
  Retire();
end;

--------------------------------------------------------------------------
-- Properties

invariant "at most one writer or many readers"
  forall a : Core do forall b : Core do
    (a != b & (cache[a].state = C_E | cache[a].state = C_M)) -> cache[b].state = C_I
  end end;

invariant "at most one F"
  forall a : Core do forall b : Core do
    (a != b & cache[a].state = C_F) -> cache[b].state != C_F
  end end;

invariant "presence covers every holder"
  forall c : Core do
    Holds(c) -> present[c]
  end;

invariant "an E or M holder is the recorded owner"
  forall c : Core do
    (cache[c].state = C_E | cache[c].state = C_M) -> (present[c] & exclusive)
  end;

invariant "inclusive LLC holds every private line"
  INCLUSIVE -> (NoPresence() | llc_valid);

invariant "every load sees the last write"
  forall c : Core do
    Holds(c) -> cache[c].data = NEW
  end;

-- A way that is being replaced is exempt, because the replacement drops it
invariant "a clean LLC copy matches memory"
  (llc_valid & !llc_dirty & !llc_victim & !(INCLUSIVE & act.busy & act.op = H_VICTIM))
  -> llc_data = memory;

-- The newest value must live in memory, a dirty LLC line, an M line or a
-- dirty copy on its way home.
invariant "dirty data is never dropped"
  memory = NEW |
  (llc_valid & llc_dirty & llc_data = NEW) |
  (exists c : Core do
     (cache[c].state = C_M & cache[c].data = NEW) |
     (cache[c].evict_valid & cache[c].evict_kind = EV_WRITEBACK & cache[c].evict_data = NEW) |
     (!isundefined(up_response_channel[c].kind) & up_response_channel[c].kind = UR_SNOOP &
      up_response_channel[c].has_data & up_response_channel[c].dirty &
      up_response_channel[c].data = NEW) |
     (!isundefined(read_data_channel[c].grant) & read_data_channel[c].grant = C_M &
      read_data_channel[c].data = NEW)
   end) |
  (act.busy & act.buffer_valid & act.buffer_dirty & act.buffer_data = NEW);

liveness "every transaction completes"
  !act.busy & list_count = 0 & bridge = BR_IDLE & !llc_victim & !maint_busy &
  forall c : Core do
    cache[c].pending = P_NONE & !cache[c].evict_valid
  end;

const
  TxnCount: 3;
  Reserved: 2;
  IntakeDepth: 2;
  OpBudget: 3;
  FallBudget: 1;
  ClaimBudget: 1;

type
  Device: scalarset(2);
  Line: scalarset(3);
  Way: scalarset(2);
  TxnId: 0..TxnCount-1;
  Slot: 0..IntakeDepth-1;
  Value: 0..1;

  LineState: enum { LnI, LnS, LnE, LnM };
  ReqOp: enum { ReqRdShared, ReqRdOwn, ReqDirtyEvict, ReqCleanEvict };
  SnpOp: enum { SnpInv, SnpData };
  RspOp: enum { RspGoS, RspGoE, RspGoErr, RspWbAck };

  -- device side
  DeviceLine: record
    state: LineState;
    data: Value;
    miss: boolean;
    evict: boolean;
    dirty: boolean;
    snooped: boolean;
    edata: Value;
    snp: boolean;
    snp_op: SnpOp;
    snp_txn: TxnId;
  end;

  IntakeMsg: record
    op: ReqOp;
    line: Line;
    data: Value;
  end;

  Intake: record
    count: 0..IntakeDepth;
    msg: array [Slot] of IntakeMsg;
    busy: boolean;
    blocked: boolean;
  end;

  DeviceState: record
    line: array [Line] of DeviceLine;
    up: boolean;
    masked: boolean;
    intake: Intake;
  end;

  -- slice
  OpKind: enum { OpNone, OpNew, OpWoken, OpWalk };

  Stage: record
    kind: OpKind;
    dev: Device;
    txn: TxnId;
    gone: boolean;
    found: boolean;
    pred: TxnId;
    locked: array [Way] of boolean;
  end;

  TxnState: enum { TxFree, TxWaiting, TxWoken, TxParked, TxActive };
  TxnKind: enum { KRdShared, KRdOwn, KDirtyEvict, KCleanEvict, KBackInv, KRecall };
  -- snoop none, to send or sent, memory none, issued or done, message none,
  -- waiting for data, ready or sent
  Phase: enum { PhNone, PhWait, PhReady, PhDone };

  Txn: record
    state: TxnState;
    kind: TxnKind;
    line: Line;
    dev: Device;
    gone: boolean;
    has_succ: boolean;
    succ: TxnId;
    inpipe: boolean;
    snoop: array [Device] of Phase;
    sop: array [Device] of SnpOp;
    owner: array [Device] of boolean;
    rd: Phase;
    wr: Phase;
    wdata: Value;
    has_data: boolean;
    from_snoop: boolean;
    data: Value;
    msg: Phase;
    rsp: RspOp;
  end;

  FilterWay: record
    line: Line;
    present: array [Device] of boolean;
    excl: boolean;
  end;

  ClaimState: enum { ClaimIdle, ClaimWalk, ClaimOwned };

var
  dev: array [Device] of DeviceState;
  s0, s1, s2: Stage;
  txn: array [TxnId] of Txn;
  filter: array [Way] of FilterWay;
  lru: Way;
  mem: array [Line] of Value;
  latest: array [Line] of Value;

  walk: record
    reset: boolean;
    target: Device;
    claim: ClaimState;
    claimant: Device;
    ended: boolean;
    inpipe: boolean;
  end;

  ops_left: 0..OpBudget;
  finished: boolean;
  falls_left: 0..FallBudget;
  claims_left: 0..ClaimBudget;

-- helpers

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.kind := OpNone;
end;

procedure FreeTxn(t: TxnId);
begin
  undefine txn[t];
  txn[t].state := TxFree;
end;

function Live(t: TxnId): boolean;
begin
  return txn[t].state != TxFree;
end;

function Valid(s: LineState): boolean;
begin
  return s != LnI;
end;

function HomeOwned(): boolean;
begin
  return walk.claim = ClaimIdle;
end;

-- presence as S2 sees it, with a fallen device masked
function Present(w: Way; e: Device): boolean;
begin
  return !isundefined(filter[w].line) & filter[w].present[e] & !dev[e].masked;
end;

function WayUsed(w: Way): boolean;
begin
  return exists e: Device do Present(w, e) end;
end;

function WayOf(l: Line; var w: Way): boolean;
begin
  for v: Way do
    if WayUsed(v) & filter[v].line = l then
      w := v;
      return true;
    end;
  end;
  return false;
end;

procedure ClearWay(w: Way);
begin
  undefine filter[w];
  for e: Device do
    filter[w].present[e] := false;
  end;
end;

-- rows keep no bits of a masked device and no line without a holder
procedure TidyWay(w: Way);
begin
  for e: Device do
    if dev[e].masked then
      filter[w].present[e] := false;
    end;
  end;
  if !WayUsed(w) then
    ClearWay(w);
  end;
end;

function LineLocked(l: Line): boolean;
begin
  return exists t: TxnId do Live(t) & txn[t].line = l end;
end;

function Head(d: Device): IntakeMsg;
begin
  return dev[d].intake.msg[0];
end;

procedure PopIntake(d: Device);
begin
  alias q: dev[d].intake do
    if q.count > 1 then
      q.msg[0] := q.msg[1];
    end;
    q.count := q.count - 1;
    undefine q.msg[q.count];
    q.busy := false;
    q.blocked := false;
  end;
end;

procedure PushIntake(d: Device; op: ReqOp; l: Line; v: Value);
begin
  alias q: dev[d].intake do
    assert q.count < IntakeDepth "intake overflow";
    q.msg[q.count].op := op;
    q.msg[q.count].line := l;
    if op = ReqDirtyEvict then
      q.msg[q.count].data := v;
    end;
    q.count := q.count + 1;
  end;
end;

-- a transaction ends once its snoops are answered, its message has left,
-- and its memory read and write have their responses
function Done(t: TxnId): boolean;
begin
  alias x: txn[t] do
    return x.state = TxActive &
           (forall e: Device do x.snoop[e] = PhNone end) &
           (x.msg = PhNone | x.msg = PhDone) &
           x.rd != PhWait & x.wr != PhWait;
  end;
end;

-- the GO waits for every snoop and for its data
procedure CheckGo(t: TxnId);
begin
  alias x: txn[t] do
    if x.msg = PhWait & (forall e: Device do x.snoop[e] = PhNone end) &
       x.has_data then
      x.msg := PhReady;
    end;
  end;
end;

procedure StartTxn(t: TxnId; k: TxnKind; l: Line);
begin
  undefine txn[t];
  alias x: txn[t] do
    x.state := TxActive;
    x.kind := k;
    x.line := l;
    x.gone := false;
    x.has_succ := false;
    x.inpipe := false;
    for e: Device do
      x.snoop[e] := PhNone;
    end;
    x.rd := PhNone;
    x.wr := PhNone;
    x.has_data := false;
    x.msg := PhNone;
  end;
end;

procedure Snoop(t: TxnId; e: Device; op: SnpOp; owner: boolean);
begin
  alias x: txn[t] do
    x.snoop[e] := PhReady;
    x.sop[e] := op;
    x.owner[e] := owner;
  end;
end;

-- back-invalidation and recall: SnpInv to every holder, and the way is free
procedure Invalidate(t: TxnId; k: TxnKind; w: Way);
begin
  StartTxn(t, k, filter[w].line);
  for e: Device do
    if Present(w, e) then
      Snoop(t, e, SnpInv, filter[w].excl);
    end;
  end;
  ClearWay(w);
end;

function FreeEntries(): 0..2;
var n: 0..2;
begin
  n := 0;
  for t: TxnId do
    if t != Reserved & !Live(t) then
      n := n + 1;
    end;
  end;
  return n;
end;

function NewEntry(): TxnId;
begin
  for t: TxnId do
    if t != Reserved & !Live(t) then
      return t;
    end;
  end;
  error "no free entry for an admitted operation";
end;

procedure Activate(t: TxnId);
begin
  alias x: txn[t] do
    x.state := TxActive;
    x.inpipe := false;
    for e: Device do
      x.snoop[e] := PhNone;
    end;
    x.rd := PhNone;
    x.wr := PhNone;
    x.has_data := false;
    x.from_snoop := false;
    x.msg := PhNone;
  end;
end;

-- S2 decision for a transaction that heads its line, which changes nothing
-- when it stalls
procedure Decide(t: TxnId; locked: array [Way] of boolean; var stall: boolean);
var w: Way;
    hit: boolean;
    free: boolean;
    victim: boolean;
    v: Way;
    b: TxnId;
    d: Device;
    l: Line;
begin
  stall := false;
  alias x: txn[t] do
    l := x.line;
    if x.gone then
      cover "a discarded waiter is woken" true;
      Activate(t);
      undefine x.data;
      return;
    end;
    d := x.dev;
    switch x.kind
    case KRdShared, KRdOwn:
      -- a refusal leaves the filter alone, so a device that sent RdOwn from S stays present
      -- while it holds nothing, until the claim walk recalls the line
      if !HomeOwned() then
        cover "request to a claimed region refused" true;
        if WayOf(l, w) & Present(w, d) then
          cover "GO_ERR leaves the requester present" true;
        end;
        Activate(t);
        x.msg := PhReady;
        x.rsp := RspGoErr;
        return;
      end;

      hit := WayOf(l, w);
      if hit then
        if Present(w, d) & (x.kind = KRdShared | filter[w].excl) then
          error "request from a device that the filter holds";
        end;
      else
        free := false;
        for u: Way do
          if !free & !WayUsed(u) then
            w := u;
            free := true;
          end;
        end;
        if !free then
          victim := false;
          if !locked[lru] then
            v := lru;
            victim := true;
          else
            for u: Way do
              if !victim & !locked[u] then
                v := u;
                victim := true;
              end;
            end;
          end;
          if !victim then
            stall := true;
            return;
          end;
          assert !LineLocked(filter[v].line) "victim way is locked";
          -- a free ordinary entry first, the reserved one only when none is left
          if FreeEntries() > 0 then
            cover "back-invalidation takes an ordinary entry" true;
            b := NewEntry();
          elsif !Live(Reserved) then
            cover "back-invalidation takes the reserved entry" true;
            b := Reserved;
          else
            cover "back-invalidation waits for the reserved entry" true;
            stall := true;
            return;
          end;
          Invalidate(b, KBackInv, v);
          w := v;
        end;
        ClearWay(w);
        filter[w].line := l;
        filter[w].excl := false;
      end;

      Activate(t);
      x.msg := PhWait;
      x.rd := PhWait;
      if x.kind = KRdOwn then
        for e: Device do
          if e != d & Present(w, e) then
            Snoop(t, e, SnpInv, filter[w].excl);
          end;
          filter[w].present[e] := e = d;
        end;
        filter[w].excl := true;
        x.rsp := RspGoE;
      elsif filter[w].excl & exists e: Device do e != d & Present(w, e) end then
        for e: Device do
          if e != d & Present(w, e) then
            Snoop(t, e, SnpData, true);
          end;
        end;
        filter[w].present[d] := true;
        filter[w].excl := false;
        x.rsp := RspGoS;
      elsif exists e: Device do e != d & Present(w, e) end then
        filter[w].present[d] := true;
        x.rsp := RspGoS;
      else
        filter[w].present[d] := true;
        filter[w].excl := true;
        x.rsp := RspGoE;
      end;
      TidyWay(w);
      if lru = w then
        for u: Way do
          if u != w then
            lru := u;
          end;
        end;
      end;

    case KDirtyEvict, KCleanEvict:
      Activate(t);
      x.msg := PhReady;
      x.rsp := RspWbAck;
      hit := WayOf(l, w);
      if hit & Present(w, d) then
        if x.kind = KDirtyEvict & filter[w].excl then
          x.wr := PhWait;
          x.wdata := x.data;
        elsif x.kind = KDirtyEvict then
          cover "DirtyEvict from a sharer" true;
        end;
        filter[w].present[d] := false;
        TidyWay(w);
      else
        cover "stale eviction" true;
      end;
      undefine x.data;
    end;
  end;
end;

-- S1 search: the youngest transaction of the line, skipping one that ends in
-- this cycle
procedure Search(l: Line; ending: array [TxnId] of boolean; var found: boolean;
                 var pred: TxnId);
begin
  found := false;
  for t: TxnId do
    if Live(t) & txn[t].line = l & !txn[t].has_succ then
      if ending[t] then
        cover "S1 search skips a transaction that ends" true;
      else
        assert !found "two youngest transactions of one line";
        found := true;
        pred := t;
      end;
    end;
  end;
end;

function Allocating(s: Stage): boolean;
begin
  return s.kind = OpNew | (s.kind = OpWalk & !walk.reset);
end;

-- walk steps: the reset walk clears a fallen device's bits, and the claim walk
-- recalls one unlocked line per step and ends when none is left
procedure WalkStep(locked: array [Way] of boolean);
var t: TxnId;
    done: boolean;
begin
  walk.inpipe := false;
  if walk.reset then
    for w: Way do
      filter[w].present[walk.target] := false;
      TidyWay(w);
    end;
    dev[walk.target].masked := false;
    walk.reset := false;
    undefine walk.target;
    return;
  end;
  if walk.claim != ClaimWalk | walk.ended then
    return;
  end;
  done := false;
  for w: Way do
    if !done & WayUsed(w) & !locked[w] then
      cover "claim walk recalls a line" true;
      t := NewEntry();
      Invalidate(t, KRecall, w);
      done := true;
    end;
  end;
  if !exists w: Way do WayUsed(w) end then
    walk.ended := true;
  end;
end;

procedure StageTwo(ending: array [TxnId] of boolean);
var t: TxnId;
    stall: boolean;
    m: IntakeMsg;
    found: boolean;
    pred: TxnId;
    fresh: boolean;
    fresh_pred: TxnId;
    reserved: boolean;
begin
  switch s2.kind
  case OpNew:
    if s2.gone then
      cover "an operation of a fallen device is dropped in S2" true;
      return;
    end;
    m := Head(s2.dev);

    -- a predecessor that ends in this cycle is absent
    found := s2.found;
    if found & ending[s2.pred] then
      cover "S2 treats a predecessor that ends as absent" true;
      found := false;
    end;
    if found then
      pred := s2.pred;
    end;
    Search(m.line, ending, fresh, fresh_pred);
    assert fresh = found & (!found | fresh_pred = pred)
      "S1 search result is out of date in S2";

    -- a back-invalidation decided in the cycle before can take the entry that S0 counted on
    if FreeEntries() = 0 then
      cover "an admitted operation finds no free entry" true;
      dev[s2.dev].intake.busy := false;
      dev[s2.dev].intake.blocked := true;
      return;
    end;
    t := NewEntry();
    undefine txn[t];
    alias x: txn[t] do
      x.line := m.line;
      x.dev := s2.dev;
      x.gone := false;
      x.has_succ := false;
      x.inpipe := false;
      switch m.op
      case ReqRdShared: x.kind := KRdShared;
      case ReqRdOwn: x.kind := KRdOwn;
      case ReqDirtyEvict: x.kind := KDirtyEvict;
      case ReqCleanEvict: x.kind := KCleanEvict;
      end;
      if m.op = ReqDirtyEvict then
        x.data := m.data;
      end;
    end;
    if found then
      assert Live(pred) "request chained behind a transaction that has ended";
      if txn[pred].kind = KBackInv then
        cover "request waits behind a back-invalidation" true;
      end;
      txn[t].state := TxWaiting;
      txn[pred].has_succ := true;
      txn[pred].succ := t;
      PopIntake(s2.dev);
      return;
    end;
    txn[t].state := TxWoken;
    Decide(t, s2.locked, stall);
    if stall then
      FreeTxn(t);
      dev[s2.dev].intake.busy := false;
      dev[s2.dev].intake.blocked := true;
    else
      PopIntake(s2.dev);
    end;
  case OpWoken:
    t := s2.txn;
    txn[t].inpipe := false;
    reserved := Live(Reserved);
    Decide(t, s2.locked, stall);
    if !reserved & Live(Reserved) & FreeEntries() = 0 then
      cover "a woken waiter takes the reserved entry in a full table" true;
    end;
    if stall then
      txn[t].state := TxParked;
    end;
  case OpWalk:
    WalkStep(s2.locked);
  end;
end;

-- link to the devices

-- the device applies a response as it arrives, ahead of any later snoop
procedure SendResponse(t: TxnId);
begin
  alias x: txn[t] do
  alias dl: dev[x.dev].line[x.line] do
    assert dev[x.dev].up "message to a link that is down";
    switch x.rsp
    case RspGoS, RspGoE:
      if x.wr = PhWait then
        cover "GO leaves before the memory write response" true;
      end;
      if !dl.miss then
        error "unexpected GO";
      end;
      assert x.data = latest[x.line] "fill returns a stale value";
      dl.data := x.data;
      if x.rsp = RspGoE then
        dl.state := LnE;
      else
        dl.state := LnS;
      end;
      dl.miss := false;
    case RspGoErr:
      if !dl.miss then
        error "unexpected GO_ERR";
      end;
      dl.miss := false;
    case RspWbAck:
      if !dl.evict then
        error "unexpected WbAck";
      end;
      dl.evict := false;
      undefine dl.dirty;
      undefine dl.snooped;
      undefine dl.edata;
    end;
    x.msg := PhDone;
  end;
  end;
end;

procedure SendSnoop(t: TxnId; e: Device);
begin
  alias x: txn[t] do
  alias dl: dev[e].line[x.line] do
    assert dev[e].up & !dev[e].masked "snoop to a link that is down";
    if dl.snp then
      error "second snoop in flight for one line";
    end;
    dl.snp := true;
    dl.snp_op := x.sop[e];
    dl.snp_txn := t;
    x.snoop[e] := PhWait;
  end;
  end;
end;

-- one cycle of the slice, with a as the intake arbiter's choice
procedure Cycle(a: Device);
var ending: array [TxnId] of boolean;
    wake: array [TxnId] of boolean;
    next: array [TxnId] of TxnId;
    advance: boolean;
    found: boolean;
    pred: TxnId;
    chosen: boolean;
    l: Line;
    n: 0..3;
begin
  -- an ending transaction wakes the successor it had at the start of the cycle
  for t: TxnId do
    ending[t] := Done(t);
    wake[t] := ending[t] & txn[t].has_succ;
    if wake[t] then
      next[t] := txn[t].succ;
    end;
  end;

  -- S1: search and locked-way mask, for the operation that moves on
  advance := s2.kind = OpNone;
  if advance & s1.kind != OpNone then
    for w: Way do
      s1.locked[w] := WayUsed(w) & exists t: TxnId do
        Live(t) & !ending[t] & txn[t].line = filter[w].line
      end;
    end;
    if s1.kind = OpNew & !s1.gone then
      l := dev[s1.dev].intake.msg[0].line;
      Search(l, ending, found, pred);
      s1.found := found;
      if found then
        s1.pred := pred;
      end;
    end;
  end;

  -- S2
  if s2.kind != OpNone then
    StageTwo(ending);
    ClearStage(s2);
  end;

  -- stages move on, S1 held one cycle behind S2 since every line maps to the
  -- one set
  if advance then
    s2 := s1;
    ClearStage(s1);
  end;
  if s1.kind = OpNone then
    s1 := s0;
    ClearStage(s0);
  end;

  -- S0: woken waiters, walk steps, then new requests while entries last
  if s0.kind = OpNone then
    chosen := false;
    for t: TxnId do
      if !chosen & txn[t].state = TxWoken & !txn[t].inpipe then
        s0.kind := OpWoken;
        s0.txn := t;
        txn[t].inpipe := true;
        chosen := true;
      end;
    end;
    n := 0;
    if Allocating(s1) then n := n + 1; end;
    if Allocating(s2) then n := n + 1; end;
    if !chosen & !walk.inpipe &
       (walk.reset | (walk.claim = ClaimWalk & !walk.ended & FreeEntries() > n)) then
      s0.kind := OpWalk;
      walk.inpipe := true;
      chosen := true;
    end;
    if !chosen & FreeEntries() > n then
      alias q: dev[a].intake do
        if q.count > 0 & !q.busy & !q.blocked then
          s0.kind := OpNew;
          s0.dev := a;
          s0.gone := false;
          q.busy := true;
        end;
      end;
    end;
  end;

  -- the link takes every message that is ready, since devices always have
  -- credits while their link is up
  for t: TxnId do
    if txn[t].state = TxActive then
      if txn[t].msg = PhReady then
        SendResponse(t);
      end;
      for e: Device do
        if txn[t].snoop[e] = PhReady then
          SendSnoop(t, e);
        end;
      end;
    end;
  end;

  -- ends: free the entry, wake its successor, retry what waits on the set
  for t: TxnId do
    if ending[t] then
      if wake[t] then
        assert txn[next[t]].state = TxWaiting "successor is not waiting";
        txn[next[t]].state := TxWoken;
        txn[next[t]].inpipe := false;
      end;
      FreeTxn(t);
      for u: TxnId do
        if txn[u].state = TxParked then
          txn[u].state := TxWoken;
          txn[u].inpipe := false;
        end;
      end;
      for e: Device do
        dev[e].intake.blocked := false;
      end;
    end;
  end;
end;

function Eligible(d: Device): boolean;
begin
  return dev[d].intake.count > 0 & !dev[d].intake.busy & !dev[d].intake.blocked;
end;

ruleset a: Device do
  rule "clock"
    Eligible(a) | !exists e: Device do Eligible(e) end
  ==>
  begin
    Cycle(a);
  end;
end;

ruleset t: TxnId do

  -- memory, which orders nothing across transactions
  rule "memory read returns"
    txn[t].state = TxActive & txn[t].rd = PhWait
  ==>
  begin
    alias x: txn[t] do
      if x.from_snoop then
        cover "memory data after snoop data is dropped" true;
      else
        x.data := mem[x.line];
        x.has_data := true;
      end;
      x.rd := PhDone;
      CheckGo(t);
    end;
  end;

  rule "memory write completes"
    txn[t].state = TxActive & txn[t].wr = PhWait
  ==>
  begin
    alias x: txn[t] do
      mem[x.line] := x.wdata;
      x.wr := PhDone;
      undefine x.wdata;
    end;
  end;

end;

-- devices

procedure Answer(d: Device; l: Line; has_data: boolean; v: Value);
begin
  alias dl: dev[d].line[l] do
  alias x: txn[dl.snp_txn] do
    if x.state != TxActive | x.line != l | x.snoop[d] != PhWait then
      error "unexpected snoop response";
    end;
    x.snoop[d] := PhNone;
    undefine x.sop[d];
    if has_data then
      if !x.owner[d] then
        error "snoop data from a device that does not own the line";
      end;
      assert x.wr = PhNone "second memory write";
      x.wr := PhWait;
      x.wdata := v;
      if x.kind = KBackInv then
        cover "back-invalidation writes dirty data" true;
      end;
      if x.kind = KRdShared | x.kind = KRdOwn then
        x.data := v;
        x.has_data := true;
        x.from_snoop := true;
      end;
    end;
    undefine x.owner[d];
    CheckGo(dl.snp_txn);
    dl.snp := false;
    undefine dl.snp_op;
    undefine dl.snp_txn;
  end;
  end;
end;

-- a device has one miss or eviction at a time, and a run has OpBudget of
-- misses, evictions and writes
function Idle(d: Device): boolean;
begin
  return ops_left > 0 &
         forall k: Line do !dev[d].line[k].miss & !dev[d].line[k].evict end;
end;

procedure TakeOp();
begin
  ops_left := ops_left - 1;
end;

ruleset d: Device; l: Line do

  rule "device miss"
    dev[d].up & dev[d].intake.count < IntakeDepth &
    Idle(d) & dev[d].line[l].state != LnE &
    dev[d].line[l].state != LnM &
    !(walk.claim != ClaimIdle & walk.claimant = d)
  ==>
  begin
    alias dl: dev[d].line[l] do
      if dl.state = LnS then
        PushIntake(d, ReqRdOwn, l, 0);
      else
        PushIntake(d, ReqRdShared, l, 0);
      end;
      dl.state := LnI;
      undefine dl.data;
      dl.miss := true;
      TakeOp();
    end;
  end;

  rule "device write miss"
    dev[d].up & dev[d].intake.count < IntakeDepth &
    Idle(d) & dev[d].line[l].state = LnI &
    !(walk.claim != ClaimIdle & walk.claimant = d)
  ==>
  begin
    PushIntake(d, ReqRdOwn, l, 0);
    dev[d].line[l].miss := true;
    TakeOp();
  end;

  -- a second write would only hide a stale copy
  rule "device writes"
    dev[d].line[l].state = LnE & ops_left > 0
  ==>
  begin
    TakeOp();
    latest[l] := 1 - latest[l];
    dev[d].line[l].data := latest[l];
    dev[d].line[l].state := LnM;
  end;

  rule "device evicts"
    dev[d].up & dev[d].intake.count < IntakeDepth &
    Valid(dev[d].line[l].state) & Idle(d)
  ==>
  begin
    alias dl: dev[d].line[l] do
      dl.evict := true;
      dl.snooped := false;
      TakeOp();
      dl.dirty := dl.state = LnM;
      if dl.dirty then
        dl.edata := dl.data;
        PushIntake(d, ReqDirtyEvict, l, dl.data);
      else
        PushIntake(d, ReqCleanEvict, l, 0);
      end;
      dl.state := LnI;
      undefine dl.data;
    end;
  end;

  rule "device answers snoop"
    dev[d].line[l].snp
  ==>
  var op: SnpOp;
  begin
    op := dev[d].line[l].snp_op;
    alias dl: dev[d].line[l] do
      if dl.evict then
        if dl.dirty & !dl.snooped then
          cover "snoop answered from the table with data" true;
          dl.snooped := true;
          Answer(d, l, true, dl.edata);
          undefine dl.edata;
        else
          Answer(d, l, false, 0);
        end;
      elsif dl.state = LnM then
        Answer(d, l, true, dl.data);
        if op = SnpInv then
          dl.state := LnI;
          undefine dl.data;
        else
          dl.state := LnS;
        end;
      elsif op = SnpInv then
        Answer(d, l, false, 0);
        dl.state := LnI;
        undefine dl.data;
      else
        Answer(d, l, false, 0);
        if dl.state = LnE then
          dl.state := LnS;
        end;
      end;
    end;
  end;

end;

-- link_active of a device falls, the device loses its state, the slice drops
-- what it holds for it and masks its presence until the reset walk
procedure Fall(f: Device);
begin
  for l: Line do
    alias dl: dev[f].line[l] do
      if dl.state = LnM |
         (dl.evict & dl.dirty & !dl.snooped &
          exists i: Slot do
            i < dev[f].intake.count & dev[f].intake.msg[i].line = l &
            dev[f].intake.msg[i].op = ReqDirtyEvict
          end) |
         (dl.evict & dl.dirty & !dl.snooped &
          exists t: TxnId do
            Live(t) & txn[t].state != TxActive & txn[t].kind = KDirtyEvict &
            txn[t].dev = f & txn[t].line = l
          end) then
        -- the value left is the one memory holds once its writes are done
        latest[l] := mem[l];
        for t: TxnId do
          if txn[t].state = TxActive & txn[t].line = l & txn[t].wr = PhWait then
            latest[l] := txn[t].wdata;
          end;
        end;
      end;
    end;
  end;
  for t: TxnId do
    alias x: txn[t] do
      if x.state = TxActive & x.snoop[f] != PhNone then
        cover "a snoop to a fallen device counts as RspI" true;
        x.snoop[f] := PhNone;
        undefine x.sop[f];
        undefine x.owner[f];
        CheckGo(t);
      end;
      if Live(t) & (x.kind != KBackInv & x.kind != KRecall) & x.dev = f then
        x.gone := true;
        if x.state = TxActive then
          if x.msg != PhNone then
            x.msg := PhNone;
          end;
          undefine x.rsp;
        end;
        -- a waiting eviction is discarded with its data
        if x.state != TxActive then
          undefine x.data;
        end;
      end;
    end;
  end;
  for l: Line do
    undefine dev[f].line[l];
    dev[f].line[l].state := LnI;
    dev[f].line[l].miss := false;
    dev[f].line[l].evict := false;
    dev[f].line[l].snp := false;
  end;
  undefine dev[f].intake;
  dev[f].intake.count := 0;
  dev[f].intake.busy := false;
  dev[f].intake.blocked := false;
  if s0.kind = OpNew & s0.dev = f then s0.gone := true; end;
  if s1.kind = OpNew & s1.dev = f then s1.gone := true; end;
  if s2.kind = OpNew & s2.dev = f then s2.gone := true; end;
  dev[f].up := false;
  dev[f].masked := true;
  walk.reset := true;
  walk.target := f;
  if walk.claim != ClaimIdle & walk.claimant = f then
    cover "claimant falls" true;
    walk.claim := ClaimIdle;
    undefine walk.claimant;
    walk.ended := false;
  end;
end;

ruleset f: Device do

  rule "link falls"
    falls_left > 0 & dev[f].up & !walk.reset
  ==>
  begin
    falls_left := falls_left - 1;
    Fall(f);
  end;

  rule "link rises"
    !dev[f].up & !dev[f].masked
  ==>
  begin
    dev[f].up := true;
  end;

  -- the claimant has flushed and holds nothing, and every line is in the
  -- region
  rule "region claim"
    claims_left > 0 & walk.claim = ClaimIdle & dev[f].up &
    dev[f].intake.count = 0 &
    forall l: Line do
      dev[f].line[l].state = LnI & !dev[f].line[l].miss & !dev[f].line[l].evict
    end
  ==>
  begin
    claims_left := claims_left - 1;
    walk.claim := ClaimWalk;
    walk.claimant := f;
    walk.ended := false;
  end;

end;

rule "region ack"
  walk.claim = ClaimWalk & walk.ended & !walk.inpipe &
  !(exists t: TxnId do Live(t) end)
==>
begin
  cover "RegionAck" true;
  for l: Line do
    assert mem[l] = latest[l] "memory is stale at RegionAck";
    for e: Device do
      assert !Valid(dev[e].line[l].state) "a device holds a line at RegionAck";
    end;
  end;
  walk.claim := ClaimOwned;
end;

rule "region release"
  walk.claim = ClaimOwned
==>
begin
  walk.claim := ClaimIdle;
  undefine walk.claimant;
  walk.ended := false;
end;

procedure Start();
begin
  undefine dev;
  for d: Device do
    for l: Line do
      dev[d].line[l].state := LnI;
      dev[d].line[l].miss := false;
      dev[d].line[l].evict := false;
      dev[d].line[l].snp := false;
    end;
    dev[d].up := true;
    dev[d].masked := false;
    dev[d].intake.count := 0;
    dev[d].intake.busy := false;
    dev[d].intake.blocked := false;
  end;
  ClearStage(s0);
  ClearStage(s1);
  ClearStage(s2);
  for t: TxnId do
    FreeTxn(t);
  end;
  for w: Way do
    ClearWay(w);
  end;
  for l: Line do
    mem[l] := 0;
    latest[l] := 0;
  end;
  undefine walk;
  walk.reset := false;
  walk.claim := ClaimIdle;
  walk.ended := false;
  walk.inpipe := false;
  ops_left := OpBudget;
  finished := false;
  falls_left := FallBudget;
  claims_left := ClaimBudget;
end;

-- the set starts empty, or full with each line held dirty by one device
ruleset w: Way; x: Line; y: Line; a: Device do
  startstate "the set starts empty or full"
  begin
    Start();
    lru := w;
    if x != y then
      for v: Way do
        for d: Device do
          if (v = w) = (d = a) then
            filter[v].present[d] := true;
            filter[v].excl := true;
            if v = w then
              filter[v].line := x;
            else
              filter[v].line := y;
            end;
            dev[d].line[filter[v].line].state := LnM;
            dev[d].line[filter[v].line].data := 1;
            latest[filter[v].line] := 1;
          end;
        end;
      end;
    end;
  end;
end;

-- properties

invariant "single writer or many readers"
  forall l: Line do forall a: Device do forall b: Device do
    (a != b & (dev[a].line[l].state = LnE | dev[a].line[l].state = LnM)) ->
      dev[b].line[l].state = LnI
  end end end;

invariant "every valid copy holds the latest value"
  forall l: Line do forall d: Device do
    Valid(dev[d].line[l].state) -> dev[d].line[l].data = latest[l]
  end end;

invariant "the filter covers every copy"
  forall l: Line do forall d: Device do
    Valid(dev[d].line[l].state) ->
      ((exists w: Way do Present(w, d) & filter[w].line = l end) |
       (exists t: TxnId do
          txn[t].state = TxActive & txn[t].line = l & txn[t].snoop[d] != PhNone &
          txn[t].sop[d] = SnpInv
        end))
  end end;

invariant "one way per line"
  forall a: Way do forall b: Way do
    (a != b & WayUsed(a) & WayUsed(b)) -> filter[a].line != filter[b].line
  end end;

invariant "one deciding transaction per line"
  forall a: TxnId do forall b: TxnId do
    (a != b & Live(a) & Live(b) & txn[a].line = txn[b].line) ->
      (txn[a].state = TxWaiting | txn[b].state = TxWaiting)
  end end;

invariant "every waiter has a live predecessor"
  forall t: TxnId do
    txn[t].state = TxWaiting ->
      exists p: TxnId do Live(p) & txn[p].has_succ & txn[p].succ = t end
  end;

invariant "the reserved entry holds only a back-invalidation"
  Live(Reserved) -> txn[Reserved].kind = KBackInv;

invariant "a line under back-invalidation or recall has no way"
  forall t: TxnId do
    (txn[t].state = TxActive & (txn[t].kind = KBackInv | txn[t].kind = KRecall)) ->
      !exists w: Way do WayUsed(w) & filter[w].line = txn[t].line end
  end;

function Quiet(): boolean;
begin
  return (forall t: TxnId do !Live(t) end) &
         (forall d: Device do
            dev[d].intake.count = 0 &
            forall l: Line do !dev[d].line[l].miss & !dev[d].line[l].evict end
          end) &
         !walk.reset & walk.claim != ClaimWalk;
end;

liveness "every request, eviction and walk can end" Quiet();

-- a run that has spent its budget and drained ends here, rather than as a
-- state with no successor
rule "run ends"
  ops_left = 0 & Quiet() & !finished
==>
begin
  finished := true;
end;

rule "run ended"
  finished
==>
begin
  finished := false;
end;

const
  ByteCount: 1;
  RxDepth: 3;
  ResetBudget: 1;
  FilterWays: 1;

type
  Device: scalarset(2);
  Line: scalarset(2);
  ByteIndex: 0..ByteCount-1;
  Value: 0..1;
  Data: array [ByteIndex] of Value;
  Mask: array [ByteIndex] of boolean;

  CacheState: enum { CacheI, CacheS, CacheE, CacheM, CacheP };
  Grant: enum { GrantS, GrantE };
  TrackerState: enum { TrkFree, TrkWait, TrkReady, TrkSent };
  EvictKind: enum { EvictDirty, EvictClean, EvictHbm };
  OwnerKind: enum { OwnerHome, OwnerDevice };

  Owner: record
    kind: OwnerKind;
    dev: Device;
  end;

  Way: record
    state: CacheState;
    data: Data;
    local: boolean;
  end;

  Tracker: record
    state: TrackerState;
    own: boolean;
    local: boolean;
    go: boolean;
    grant: Grant;
    err: boolean;
    has_data: boolean;
    fill: Data;
    mask: Mask;
  end;

  Entry: record
    valid: boolean;
    kind: EvictKind;
    data_in: boolean;
    issued: boolean;
    snooped: boolean;
    data: Data;
  end;

  -- link messages
  ReqOp: enum { ReqRdShared, ReqRdOwn, ReqCleanEvict, ReqDirtyEvict,
                ReqRegionClaim, ReqRegionRelease };
  RxOp: enum { RspGo, RspGoErr, RspWbAck, RspRegionAck,
               SnpInv, SnpData, SnpProbe };
  SrspOp: enum { RspI, RspS, RspV };

  ReqMsg: record
    valid: boolean;
    op: ReqOp;
    line: Line;
  end;

  EdatMsg: record
    valid: boolean;
    data: Data;
  end;

  SrspMsg: record
    valid: boolean;
    op: SrspOp;
    has_data: boolean;
    data: Data;
    line: Line;
  end;

  RxMsg: record
    op: RxOp;
    grant: Grant;
    err: boolean;
    line: Line;
  end;

  RxQueue: record
    count: 0..RxDepth;
    msg: array [0..RxDepth-1] of RxMsg;
  end;

  -- device
  FlipState: enum { FlipIdle, FlipDrain, FlipFlush, FlipAck };

  Flip: record
    state: FlipState;
    target: Owner;
  end;

  DeviceLine: record
    way: Way;
    trk: Tracker;
    entry: Entry;
  end;

  DeviceState: record
    line: array [Line] of DeviceLine;
    owner: Owner;
    flip: Flip;
    req_credits: 0..1;
    edat_credits: 0..1;
    req: ReqMsg;
    edat: EdatMsg;
    srsp: SrspMsg;
    rx: RxQueue;
  end;

  -- home, chosen at start: the behavioral home with a caching host agent and
  -- one line, or chc_home with an inclusive filter of FilterWays ways over two
  -- lines and an I/O-coherent host port
  HomeKind: enum { HomeCaching, HomeFilter };
  DirState: enum { DirI, DirS, DirO };
  TxnKind: enum { TxnNone, TxnRdShared, TxnRdOwn, TxnHostProbe, TxnHostRead,
                  TxnHostWrite, TxnClaim, TxnBackInv };

  Txn: record
    kind: TxnKind;
    requester: Device;
    gone: boolean;
    waiting: array [Device] of boolean;
    snoop: array [Device] of RxOp;
    owner: array [Device] of boolean;
    grant: Grant;
    byte: ByteIndex;
    value: Value;
  end;

  HostCopy: record
    state: CacheState;
    data: Data;
  end;

  HomeLine: record
    dir: array [Device] of DirState;
    mem: Data;
    txn: Txn;
    host: HostCopy;
  end;

  HomeState: record
    kind: HomeKind;
    used: Line;
    line: array [Line] of HomeLine;
    region: Owner;
  end;

var
  dev: array [Device] of DeviceState;
  home: HomeState;
  latest: array [Line] of Data;
  resets_left: 0..ResetBudget;

-- helpers

function IsSelf(o: Owner; d: Device): boolean;
begin
  return o.kind = OwnerDevice & o.dev = d;
end;

function IsHome(o: Owner): boolean;
begin
  return o.kind = OwnerHome;
end;

procedure SetHome(var o: Owner);
begin
  undefine o;
  o.kind := OwnerHome;
end;

function Valid(s: CacheState): boolean;
begin
  return s = CacheS | s = CacheE | s = CacheM;
end;

function AnyMask(m: Mask): boolean;
begin
  return exists b: ByteIndex do m[b] end;
end;

function DeviceTxn(k: TxnKind): boolean;
begin
  return k = TxnRdShared | k = TxnRdOwn | k = TxnClaim;
end;

function Filter(): boolean;
begin
  return home.kind = HomeFilter;
end;

-- the caching home has one line, the other stays idle
function LineUsed(l: Line): boolean;
begin
  return home.kind = HomeFilter | home.used = l;
end;

-- home to device

procedure PushRx(d: Device; m: RxMsg);
begin
  assert dev[d].rx.count < RxDepth "receive queue overflow";
  dev[d].rx.msg[dev[d].rx.count] := m;
  dev[d].rx.count := dev[d].rx.count + 1;
end;

procedure SendRsp(d: Device; op: RxOp; l: Line);
var m: RxMsg;
begin
  undefine m;
  m.op := op;
  m.line := l;
  PushRx(d, m);
end;

-- fill data is written into the fill buffer on arrival, modelled as the send
procedure SendGo(d: Device; l: Line; g: Grant);
var m: RxMsg;
begin
  undefine m;
  m.op := RspGo;
  m.grant := g;
  m.line := l;
  PushRx(d, m);
  alias t: dev[d].line[l].trk do
    if t.state != TrkSent | t.has_data | t.err then
      error "unexpected fill data";
    end;
    t.has_data := true;
    t.fill := home.line[l].mem;
  end;
end;

procedure SendRegionAck(d: Device; err: boolean);
var m: RxMsg;
begin
  undefine m;
  m.op := RspRegionAck;
  m.err := err;
  PushRx(d, m);
end;

procedure PopRx(d: Device; i: 0..RxDepth-1);
begin
  for j: 0..RxDepth-1 do
    if j >= i & j + 1 < dev[d].rx.count then
      dev[d].rx.msg[j] := dev[d].rx.msg[j + 1];
    end;
  end;
  dev[d].rx.count := dev[d].rx.count - 1;
  undefine dev[d].rx.msg[dev[d].rx.count];
end;

-- device to home

procedure SendReq(d: Device; op: ReqOp);
begin
  assert dev[d].req_credits > 0 & !dev[d].req.valid "request without a credit";
  dev[d].req_credits := dev[d].req_credits - 1;
  dev[d].req.valid := true;
  dev[d].req.op := op;
end;

procedure ClearReq(d: Device);
begin
  undefine dev[d].req;
  dev[d].req.valid := false;
  dev[d].req_credits := dev[d].req_credits + 1;
end;

procedure SendSrsp(d: Device; op: SrspOp; l: Line);
begin
  assert !dev[d].srsp.valid "snoop response queue overflow";
  dev[d].srsp.valid := true;
  dev[d].srsp.op := op;
  dev[d].srsp.line := l;
  dev[d].srsp.has_data := false;
end;

procedure SendSrspData(d: Device; op: SrspOp; l: Line; v: Data);
begin
  SendSrsp(d, op, l);
  dev[d].srsp.has_data := true;
  dev[d].srsp.data := v;
end;

-- device

procedure ClearDevice(d: Device);
begin
  undefine dev[d];
  for l: Line do
    dev[d].line[l].way.state := CacheI;
    dev[d].line[l].trk.state := TrkFree;
    dev[d].line[l].entry.valid := false;
  end;
  SetHome(dev[d].owner);
  dev[d].flip.state := FlipIdle;
  dev[d].req_credits := 1;
  dev[d].edat_credits := 1;
  dev[d].req.valid := false;
  dev[d].edat.valid := false;
  dev[d].srsp.valid := false;
  dev[d].rx.count := 0;
end;

procedure Allocate(d: Device; l: Line; own: boolean);
begin
  alias dl: dev[d].line[l] do
    undefine dl.way;
    dl.way.state := CacheP;
    undefine dl.trk;
    if dl.entry.valid then
      dl.trk.state := TrkWait;
    else
      dl.trk.state := TrkReady;
    end;
    dl.trk.own := own;
    dl.trk.local := IsSelf(dev[d].owner, d);
    dl.trk.go := false;
    dl.trk.err := false;
    dl.trk.has_data := false;
    for b: ByteIndex do
      dl.trk.mask[b] := false;
    end;
  end;
end;

procedure Merge(d: Device; l: Line; b: ByteIndex; v: Value);
begin
  alias t: dev[d].line[l].trk do
    dev[d].line[l].way.data[b] := v;
    t.mask[b] := true;
    if t.state != TrkSent then
      t.own := true;
    end;
  end;
end;

procedure FreeTracker(d: Device; l: Line);
begin
  undefine dev[d].line[l].trk;
  dev[d].line[l].trk.state := TrkFree;
end;

procedure Evict(d: Device; l: Line);
begin
  alias dl: dev[d].line[l] do
    assert !dl.entry.valid "second table entry for one line";
    undefine dl.entry;
    dl.entry.valid := false;
    if dl.way.state = CacheM then
      dl.entry.valid := true;
      dl.entry.data_in := Filter();
      dl.entry.data := dl.way.data;
      if dl.way.local then
        dl.entry.kind := EvictHbm;
      else
        dl.entry.kind := EvictDirty;
      end;
    elsif !dl.way.local then
      dl.entry.valid := true;
      dl.entry.data_in := true;
      dl.entry.kind := EvictClean;
    end;
    if dl.entry.valid then
      dl.entry.issued := false;
      dl.entry.snooped := false;
    end;
    undefine dl.way;
    dl.way.state := CacheI;
  end;
end;

procedure Retire(d: Device; l: Line);
begin
  alias dl: dev[d].line[l] do
    undefine dl.entry;
    dl.entry.valid := false;
    if dl.trk.state = TrkWait then
      dl.trk.state := TrkReady;
    end;
  end;
end;

procedure Fill(d: Device; l: Line);
begin
  alias dl: dev[d].line[l] do
  alias t: dev[d].line[l].trk do
    if t.err then
      cover "request completes with an error" true;
      undefine dl.way;
      dl.way.state := CacheI;
      FreeTracker(d, l);
      return;
    end;

    for b: ByteIndex do
      if !t.mask[b] then
        dl.way.data[b] := t.fill[b];
      end;
    end;

    -- keep the way in P and ask for ownership, so a merged write is never
    -- published under S
    if t.grant = GrantS & AnyMask(t.mask) then
      cover "shared grant with merged bytes reissues RdOwn" true;
      t.state := TrkReady;
      t.own := true;
      t.go := false;
      undefine t.grant;
      t.has_data := false;
      undefine t.fill;
      return;
    end;

    if t.grant = GrantS then
      dl.way.state := CacheS;
    elsif AnyMask(t.mask) then
      dl.way.state := CacheM;
      for b: ByteIndex do
        if t.mask[b] then
          latest[l][b] := dl.way.data[b];
        end;
      end;
    else
      dl.way.state := CacheE;
    end;
    dl.way.local := t.local;
    assert dl.way.data = latest[l] "fill returns a stale value";
    FreeTracker(d, l);
  end;
  end;
end;

-- snoop rule table, first matching row
type SnoopRow: enum { RowRegion, RowTableWait, RowTableDirty, RowTableClean,
                      RowGranted, RowEarly, RowHeld, RowInvalid };

function SnoopRowOf(d: Device; l: Line): SnoopRow;
begin
  alias dl: dev[d].line[l] do
    if !IsHome(dev[d].owner) then
      return RowRegion;
    end;
    if dl.entry.valid then
      if dl.entry.kind = EvictClean | dl.entry.snooped then
        return RowTableClean;
      end;
      if !dl.entry.data_in then
        return RowTableWait;
      end;
      return RowTableDirty;
    end;
    if dl.trk.state != TrkFree then
      if dl.trk.go then
        return RowGranted;
      end;
      return RowEarly;
    end;
    if Valid(dl.way.state) then
      return RowHeld;
    end;
    return RowInvalid;
  end;
end;

function SnoopWaits(d: Device; i: 0..RxDepth-1): boolean;
var row: SnoopRow;
begin
  row := SnoopRowOf(d, dev[d].rx.msg[i].line);
  return row = RowTableWait | row = RowGranted;
end;

procedure AnswerHeld(d: Device; op: SrspOp; l: Line);
begin
  if dev[d].line[l].way.state = CacheM then
    SendSrspData(d, op, l, dev[d].line[l].way.data);
  else
    SendSrsp(d, op, l);
  end;
end;

procedure Snoop(d: Device; op: RxOp; l: Line);
begin
  alias dl: dev[d].line[l] do
    switch SnoopRowOf(d, l)
    case RowRegion, RowTableClean, RowInvalid:
      if op = SnpProbe then
        assert home.line[l].mem = latest[l] "probe returns a stale value";
      end;
      SendSrsp(d, RspI, l);
    case RowTableDirty:
      if op = SnpProbe then
        cover "probe answered from the table" true;
        assert dl.entry.data = latest[l] "probe returns a stale value";
        SendSrspData(d, RspV, l, dl.entry.data);
      else
        cover "snoop answered from the table with data" true;
        SendSrspData(d, RspI, l, dl.entry.data);
        dl.entry.snooped := true;
      end;
    case RowEarly:
      cover "snoop ahead of the GO" true;
      assert dl.way.state = CacheP "tracker without a reserved way";
      if op = SnpProbe then
        assert home.line[l].mem = latest[l] "probe returns a stale value";
      end;
      SendSrsp(d, RspI, l);
    case RowHeld:
      switch op
      case SnpInv:
        AnswerHeld(d, RspI, l);
        undefine dl.way;
        dl.way.state := CacheI;
      case SnpData:
        AnswerHeld(d, RspS, l);
        dl.way.state := CacheS;
      case SnpProbe:
        -- a probe takes its value here, and a clean holder leaves it to memory
        cover "SnpProbe to a held line" true;
        assert dl.way.state = CacheM | home.line[l].mem = latest[l]
          "probe returns a stale value";
        AnswerHeld(d, RspV, l);
      end;
    else
      error "snoop answered while it must wait";
    end;
  end;
end;

-- home

procedure StartTxn(l: Line; k: TxnKind);
begin
  alias x: home.line[l].txn do
    undefine x;
    x.kind := k;
    x.gone := false;
    for e: Device do
      x.waiting[e] := false;
    end;
  end;
end;

procedure EndTxn(l: Line);
begin
  undefine home.line[l].txn;
  home.line[l].txn.kind := TxnNone;
end;

-- the filter home takes snoop data only from a device that it held as
-- exclusive when it sent the snoop, because it writes the final state at once
procedure SnoopHolder(e: Device; l: Line; op: RxOp);
begin
  SendRsp(e, op, l);
  alias x: home.line[l].txn do
    x.waiting[e] := true;
    x.snoop[e] := op;
    if Filter() then
      x.owner[e] := home.line[l].dir[e] = DirO;
    end;
  end;
end;

function Waiting(l: Line): boolean;
begin
  return exists e: Device do home.line[l].txn.waiting[e] end;
end;

function Locked(l: Line): boolean;
begin
  return home.line[l].txn.kind != TxnNone;
end;

function OtherHolder(l: Line; r: Device): boolean;
begin
  return exists e: Device do e != r & home.line[l].dir[e] != DirI end;
end;

function Tracked(l: Line): boolean;
begin
  return exists e: Device do home.line[l].dir[e] != DirI end;
end;

function TrackedCount(): 0..2;
var n: 0..2;
begin
  n := 0;
  for l: Line do
    if Tracked(l) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a request that misses takes a free way or one whose line is not locked
function WayFor(l: Line): boolean;
begin
  return Tracked(l) | TrackedCount() < FilterWays |
         exists v: Line do v != l & Tracked(v) & !Locked(v) end;
end;

-- caching home: the host agent gives up its copy
procedure HostDowngrade(l: Line);
begin
  alias h: home.line[l].host do
    if h.state = CacheM then
      home.line[l].mem := h.data;
    end;
    if h.state = CacheE | h.state = CacheM then
      cover "host copy downgraded for a device" true;
      h.state := CacheS;
    end;
  end;
end;

procedure HostInvalidate(l: Line);
begin
  alias h: home.line[l].host do
    if h.state = CacheM then
      home.line[l].mem := h.data;
    end;
    if h.state != CacheI then
      cover "host copy invalidated for a device" true;
    end;
    undefine h;
    h.state := CacheI;
  end;
end;

procedure FinishClaim(r: Device; gone: boolean);
begin
  for l: Line do
    if LineUsed(l) & (home.line[l].txn.kind != TxnClaim | Waiting(l)) then
      return;
    end;
  end;
  for l: Line do
    if LineUsed(l) then
      EndTxn(l);
    end;
  end;
  if !gone then
    home.region.kind := OwnerDevice;
    home.region.dev := r;
    SendRegionAck(r, false);
  end;
end;

procedure FinishTxn(l: Line);
var r: Device;
    gone: boolean;
begin
  alias hl: home.line[l] do
    gone := hl.txn.gone;
    if DeviceTxn(hl.txn.kind) then
      r := hl.txn.requester;
    end;
    switch hl.txn.kind
    case TxnRdShared:
      if Filter() then
        if !gone then
          SendGo(r, l, hl.txn.grant);
        end;
      elsif !gone then
        if OtherHolder(l, r) | hl.host.state = CacheS then
          hl.dir[r] := DirS;
          SendGo(r, l, GrantS);
        else
          hl.dir[r] := DirO;
          SendGo(r, l, GrantE);
        end;
      end;
      EndTxn(l);
    case TxnRdOwn:
      if !gone then
        if !Filter() then
          hl.dir[r] := DirO;
        end;
        SendGo(r, l, GrantE);
      end;
      EndTxn(l);
    case TxnHostProbe, TxnBackInv:
      EndTxn(l);
    case TxnHostRead:
      assert !(exists e: Device do hl.dir[e] = DirO end)
        "a device still owns the line at a host read";
      assert hl.mem = latest[l] "host read returns a stale value";
      hl.host.data := hl.mem;
      if Tracked(l) then
        hl.host.state := CacheS;
      else
        hl.host.state := CacheE;
      end;
      EndTxn(l);
    case TxnHostWrite:
      if Filter() then
        hl.mem[hl.txn.byte] := hl.txn.value;
      else
        assert !Tracked(l) "a device still holds the line at a host write";
        hl.host.data := hl.mem;
        hl.host.data[hl.txn.byte] := hl.txn.value;
        hl.host.state := CacheM;
      end;
      latest[l][hl.txn.byte] := hl.txn.value;
      EndTxn(l);
    case TxnClaim:
      FinishClaim(r, gone);
    else
      error "no transaction to finish";
    end;
  end;
end;

-- filter home: the victim way goes to the new line at once, and the old line
-- stays locked until every holder has answered its SnpInv
procedure BackInvalidate(v: Line);
begin
  alias hl: home.line[v] do
    cover "back-invalidation" true;
    StartTxn(v, TxnBackInv);
    for e: Device do
      if hl.dir[e] != DirI then
        SnoopHolder(e, v, SnpInv);
        hl.dir[e] := DirI;
      end;
    end;
  end;
end;

-- filter home: the final filter state is written at the decision
procedure FilterRequest(d: Device; l: Line; own: boolean);
var chosen: boolean;
begin
  alias hl: home.line[l] do
    if !Tracked(l) & TrackedCount() >= FilterWays then
      chosen := false;
      for v: Line do
        if !chosen & v != l & Tracked(v) & !Locked(v) then
          BackInvalidate(v);
          chosen := true;
        end;
      end;
      assert chosen "no way for a request";
    end;

    if own then
      StartTxn(l, TxnRdOwn);
    else
      StartTxn(l, TxnRdShared);
    end;
    hl.txn.requester := d;

    if own then
      for e: Device do
        if e != d & hl.dir[e] != DirI then
          SnoopHolder(e, l, SnpInv);
          hl.dir[e] := DirI;
        end;
      end;
      hl.dir[d] := DirO;
      hl.txn.grant := GrantE;
    elsif exists e: Device do e != d & hl.dir[e] = DirO end then
      for e: Device do
        if e != d & hl.dir[e] = DirO then
          SnoopHolder(e, l, SnpData);
          hl.dir[e] := DirS;
        end;
      end;
      hl.dir[d] := DirS;
      hl.txn.grant := GrantS;
    elsif OtherHolder(l, d) then
      hl.dir[d] := DirS;
      hl.txn.grant := GrantS;
    else
      hl.dir[d] := DirO;
      hl.txn.grant := GrantE;
    end;
  end;
end;

procedure CachingRequest(d: Device; l: Line; own: boolean);
begin
  alias hl: home.line[l] do
    if own then
      StartTxn(l, TxnRdOwn);
      HostInvalidate(l);
    else
      StartTxn(l, TxnRdShared);
      HostDowngrade(l);
    end;
    hl.txn.requester := d;

    for e: Device do
      if e != d & own & hl.dir[e] != DirI then
        SnoopHolder(e, l, SnpInv);
      elsif e != d & !own & hl.dir[e] = DirO then
        SnoopHolder(e, l, SnpData);
      end;
    end;
  end;
end;

procedure StartRequest(d: Device; l: Line; own: boolean);
begin
  alias hl: home.line[l] do
    if !IsHome(home.region) then
      cover "request to a device region refused" true;
      SendRsp(d, RspGoErr, l);
      return;
    end;

    if hl.dir[d] = DirO | (hl.dir[d] = DirS & !own) then
      error "request from a device that holds the line";
    end;

    if Filter() then
      FilterRequest(d, l, own);
    else
      CachingRequest(d, l, own);
    end;

    if !Waiting(l) then
      FinishTxn(l);
    end;
  end;
end;

-- a DirtyEvict from a device that the filter holds as sharer only comes from
-- an entry that SnpData already emptied, so its presence goes too
procedure StartEviction(d: Device; l: Line; dirty: boolean);
begin
  alias hl: home.line[l] do
    if dirty then
      if hl.dir[d] = DirO then
        hl.mem := dev[d].edat.data;
        hl.dir[d] := DirI;
      elsif hl.dir[d] = DirS then
        cover "DirtyEvict from a sharer dropped" true;
        if !Filter() then
          error "DirtyEvict from a device that shares the line";
        end;
        hl.dir[d] := DirI;
      else
        cover "stale DirtyEvict dropped" true;
      end;
    elsif hl.dir[d] != DirI then
      hl.dir[d] := DirI;
    else
      cover "stale CleanEvict dropped" true;
    end;
    SendRsp(d, RspWbAck, l);
  end;
end;

procedure StartRegion(d: Device; claim: boolean);
begin
  if !claim then
    if IsSelf(home.region, d) then
      cover "region released" true;
      SetHome(home.region);
      SendRegionAck(d, false);
    else
      SendRegionAck(d, true);
    end;
    return;
  end;

  if IsSelf(home.region, d) then
    SendRegionAck(d, false);
    return;
  end;
  if !IsHome(home.region) then
    cover "claim refused" true;
    SendRegionAck(d, true);
    return;
  end;

  for l: Line do
    if LineUsed(l) then
      alias hl: home.line[l] do
        assert hl.dir[d] = DirI "claiming device still holds a line";
        StartTxn(l, TxnClaim);
        hl.txn.requester := d;
        HostInvalidate(l);
        for e: Device do
          if e != d & hl.dir[e] != DirI then
            cover "claim recalls a copy" true;
            SnoopHolder(e, l, SnpInv);
          end;
        end;
      end;
    end;
  end;
  FinishClaim(d, false);
end;

-- dirty data that only the device holds is lost
function HoldsDirty(d: Device; l: Line): boolean;
begin
  alias dl: dev[d].line[l] do
    return dl.way.state = CacheM |
           (dl.entry.valid & dl.entry.kind != EvictClean & !dl.entry.snooped &
            (!dl.entry.issued |
             (dev[d].req.valid & dev[d].req.op = ReqDirtyEvict &
              dev[d].req.line = l))) |
           (dev[d].srsp.valid & dev[d].srsp.has_data & dev[d].srsp.line = l);
  end;
end;

-- link_active_o falls, the home applies its reset rule and the link restarts
procedure ResetDevice(d: Device);
begin
  for l: Line do
    alias hl: home.line[l] do
      if HoldsDirty(d, l) then
        latest[l] := hl.mem;
      end;
      hl.dir[d] := DirI;
      if hl.txn.kind != TxnNone then
        if hl.txn.waiting[d] then
          cover "reset answers a pending snoop" true;
          hl.txn.waiting[d] := false;
          undefine hl.txn.snoop[d];
          undefine hl.txn.owner[d];
        end;
        if DeviceTxn(hl.txn.kind) & hl.txn.requester = d then
          hl.txn.gone := true;
        end;
      end;
    end;
  end;
  if IsSelf(home.region, d) then
    SetHome(home.region);
  end;

  ClearDevice(d);

  for l: Line do
    if home.line[l].txn.kind != TxnNone & !Waiting(l) then
      FinishTxn(l);
    end;
  end;
end;

procedure StartHome(k: HomeKind);
begin
  undefine home;
  home.kind := k;
  for l: Line do
    for e: Device do
      home.line[l].dir[e] := DirI;
    end;
    for b: ByteIndex do
      home.line[l].mem[b] := 0;
      latest[l][b] := 0;
    end;
    home.line[l].txn.kind := TxnNone;
    home.line[l].host.state := CacheI;
  end;
  SetHome(home.region);
end;

startstate "filter home"
begin
  for d: Device do
    ClearDevice(d);
  end;
  StartHome(HomeFilter);
  resets_left := ResetBudget;
end;

ruleset l: Line do
  startstate "caching home"
  begin
    for d: Device do
      ClearDevice(d);
    end;
    StartHome(HomeCaching);
    home.used := l;
    resets_left := ResetBudget;
  end;
end;

-- cluster operations and victims

-- with the filter home a device has one miss or eviction at a time and merges
-- no write into a pending miss

function MayAllocate(d: Device): boolean;
begin
  return !Filter() |
         forall l: Line do
           dev[d].line[l].trk.state = TrkFree & !dev[d].line[l].entry.valid
         end;
end;

function PortOpen(d: Device): boolean;
begin
  return dev[d].flip.state = FlipIdle &
         (IsHome(dev[d].owner) | IsSelf(dev[d].owner, d));
end;

ruleset d: Device; l: Line do

  rule "cluster read"
    LineUsed(l) & PortOpen(d) & dev[d].line[l].trk.state = TrkFree &
    (Valid(dev[d].line[l].way.state) | MayAllocate(d))
  ==>
  begin
    alias dl: dev[d].line[l] do
      if Valid(dl.way.state) then
        assert dl.way.data = latest[l] "read hit returns a stale value";
      else
        Allocate(d, l, false);
      end;
    end;
  end;

  -- a write always changes the value, so that a stale copy shows, and a
  -- write to an M line, which would only hide one, is left out
  ruleset b: ByteIndex do
    rule "cluster write"
      LineUsed(l) & PortOpen(d) &
      (dev[d].line[l].trk.state != TrkFree -> !Filter()) &
      dev[d].line[l].way.state != CacheM &
      (dev[d].line[l].way.state = CacheE | dev[d].line[l].trk.state != TrkFree |
       MayAllocate(d))
    ==>
    var v: Value;
    begin
      alias dl: dev[d].line[l] do
        if dl.trk.state != TrkFree & dl.trk.mask[b] then
          v := 1 - dl.way.data[b];
        else
          v := 1 - latest[l][b];
        end;
        if dl.trk.state != TrkFree then
          if dl.trk.go then
            cover "write merged after the GO" true;
          end;
          Merge(d, l, b, v);
        elsif dl.way.state = CacheE then
          dl.way.data[b] := v;
          dl.way.state := CacheM;
          latest[l][b] := v;
        else
          Allocate(d, l, true);
          Merge(d, l, b, v);
        end;
      end;
    end;
  end;

  rule "evict victim"
    Valid(dev[d].line[l].way.state) & MayAllocate(d)
  ==>
  begin
    Evict(d, l);
  end;

  rule "victim data into table"
    dev[d].line[l].entry.valid & !dev[d].line[l].entry.data_in
  ==>
  begin
    dev[d].line[l].entry.data_in := true;
  end;

  rule "issue eviction"
    dev[d].line[l].entry.valid &
    !dev[d].line[l].entry.issued &
    dev[d].line[l].entry.data_in &
    dev[d].line[l].entry.kind != EvictHbm &
    dev[d].req_credits > 0 &
    (dev[d].line[l].entry.kind = EvictClean | dev[d].edat_credits > 0)
  ==>
  begin
    alias dl: dev[d].line[l] do
      if dl.entry.kind = EvictDirty then
        SendReq(d, ReqDirtyEvict);
        dev[d].edat_credits := dev[d].edat_credits - 1;
        dev[d].edat.valid := true;
        dev[d].edat.data := dl.entry.data;
      else
        SendReq(d, ReqCleanEvict);
      end;
      dev[d].req.line := l;
      dl.entry.issued := true;
    end;
  end;

  rule "hbm write"
    dev[d].line[l].entry.valid &
    dev[d].line[l].entry.kind = EvictHbm &
    dev[d].line[l].entry.data_in
  ==>
  begin
    home.line[l].mem := dev[d].line[l].entry.data;
    Retire(d, l);
  end;

  rule "issue request"
    dev[d].line[l].trk.state = TrkReady &
    (dev[d].line[l].trk.local | dev[d].req_credits > 0)
  ==>
  begin
    alias dl: dev[d].line[l] do
      assert !dl.entry.valid "request leaves while its line's writeback is pending";
      dl.trk.state := TrkSent;
      if dl.trk.local then
        dl.trk.go := true;
        dl.trk.grant := GrantE;
        dl.trk.has_data := true;
        dl.trk.fill := home.line[l].mem;
      else
        if dl.trk.own then
          SendReq(d, ReqRdOwn);
        else
          SendReq(d, ReqRdShared);
        end;
        dev[d].req.line := l;
      end;
    end;
  end;

  rule "fill"
    dev[d].line[l].trk.state = TrkSent &
    ((dev[d].line[l].trk.go & dev[d].line[l].trk.has_data) |
     dev[d].line[l].trk.err)
  ==>
  begin
    Fill(d, l);
  end;

end;

-- responses and snoops, RSP in order and ahead of any later SNP

function RxIsRsp(op: RxOp): boolean;
begin
  return op = RspGo | op = RspGoErr | op = RspWbAck | op = RspRegionAck;
end;

function RspAhead(d: Device; i: 0..RxDepth-1): boolean;
begin
  return exists j: 0..RxDepth-1 do j < i & RxIsRsp(dev[d].rx.msg[j].op) end;
end;

ruleset d: Device; i: 0..RxDepth-1 do

  rule "apply response"
    i < dev[d].rx.count & RxIsRsp(dev[d].rx.msg[i].op) & !RspAhead(d, i)
  ==>
  var m: RxMsg;
  begin
    m := dev[d].rx.msg[i];
    PopRx(d, i);
    switch m.op
    case RspGo:
      alias t: dev[d].line[m.line].trk do
        if t.state != TrkSent | t.go | t.err then
          error "unexpected GO";
        end;
        t.go := true;
        t.grant := m.grant;
      end;
    case RspGoErr:
      alias t: dev[d].line[m.line].trk do
        if t.state != TrkSent | t.go | t.err | t.has_data then
          error "unexpected GO_ERR";
        end;
        t.err := true;
      end;
    case RspWbAck:
      alias e: dev[d].line[m.line].entry do
        if !e.valid | !e.issued then
          error "unexpected WbAck";
        end;
        if e.snooped then
          cover "snooped entry retires" true;
        end;
        Retire(d, m.line);
      end;
    case RspRegionAck:
      if dev[d].flip.state != FlipAck then
        error "unexpected RegionAck";
      end;
      if !m.err then
        dev[d].owner := dev[d].flip.target;
      end;
      undefine dev[d].flip;
      dev[d].flip.state := FlipIdle;
    end;
  end;

  rule "snoop"
    i < dev[d].rx.count & !RxIsRsp(dev[d].rx.msg[i].op) & !RspAhead(d, i) &
    !dev[d].srsp.valid &
    !SnoopWaits(d, i)
  ==>
  var m: RxMsg;
  begin
    m := dev[d].rx.msg[i];
    PopRx(d, i);
    Snoop(d, m.op, m.line);
  end;

end;

-- ownership flips between the home and the flipping device at any time,
-- with the caching home only

ruleset d: Device; k: OwnerKind; e: Device do
  rule "start flip"
    !Filter() &
    dev[d].flip.state = FlipIdle &
    !(k = OwnerHome & IsHome(dev[d].owner)) &
    !(k = OwnerDevice & (e != d | IsSelf(dev[d].owner, e)))
  ==>
  begin
    dev[d].flip.state := FlipDrain;
    dev[d].flip.target.kind := k;
    if k = OwnerDevice then
      dev[d].flip.target.dev := e;
    end;
  end;
end;

function LineOp(op: ReqOp): boolean;
begin
  return op != ReqRegionClaim & op != ReqRegionRelease;
end;

-- the caching home takes one transaction at a time, and the filter home a
-- request whose line is not locked and that finds a way
function HomeTakes(d: Device): boolean;
begin
  alias r: dev[d].req do
    if !Filter() then
      return forall l: Line do !Locked(l) end;
    end;
    if !LineOp(r.op) then
      return forall l: Line do !Locked(l) end;
    end;
    if Locked(r.line) then
      return false;
    end;
    return (r.op != ReqRdShared & r.op != ReqRdOwn) | !IsHome(home.region) |
           WayFor(r.line);
  end;
end;

ruleset d: Device do

  rule "flip drained"
    dev[d].flip.state = FlipDrain &
    forall l: Line do dev[d].line[l].trk.state = TrkFree end
  ==>
  begin
    dev[d].flip.state := FlipFlush;
  end;

  rule "flip retired"
    dev[d].flip.state = FlipFlush &
    (forall l: Line do
       !Valid(dev[d].line[l].way.state) & !dev[d].line[l].entry.valid
     end) &
    (dev[d].req_credits > 0 |
     !(IsSelf(dev[d].flip.target, d) | IsSelf(dev[d].owner, d)))
  ==>
  begin
    if IsSelf(dev[d].flip.target, d) then
      SendReq(d, ReqRegionClaim);
      dev[d].flip.state := FlipAck;
    elsif IsSelf(dev[d].owner, d) then
      SendReq(d, ReqRegionRelease);
      dev[d].flip.state := FlipAck;
    else
      dev[d].owner := dev[d].flip.target;
      undefine dev[d].flip;
      dev[d].flip.state := FlipIdle;
    end;
  end;

  -- the slice model checks a falling link with the filter home
  rule "device reset"
    !Filter() & resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    ResetDevice(d);
  end;

  rule "home takes request"
    dev[d].req.valid &
    (dev[d].req.op != ReqDirtyEvict | dev[d].edat.valid) &
    HomeTakes(d)
  ==>
  var op: ReqOp;
      l: Line;
  begin
    op := dev[d].req.op;
    if LineOp(op) then
      l := dev[d].req.line;
      if Filter() & !Tracked(l) & (op = ReqRdShared | op = ReqRdOwn) &
         TrackedCount() >= FilterWays then
        cover "request takes a way from another line" true;
      end;
    end;
    ClearReq(d);
    switch op
    case ReqRdShared:
      StartRequest(d, l, false);
    case ReqRdOwn:
      StartRequest(d, l, true);
    case ReqCleanEvict:
      StartEviction(d, l, false);
    case ReqDirtyEvict:
      StartEviction(d, l, true);
      undefine dev[d].edat;
      dev[d].edat.valid := false;
      dev[d].edat_credits := dev[d].edat_credits + 1;
    case ReqRegionClaim:
      StartRegion(d, true);
    case ReqRegionRelease:
      StartRegion(d, false);
    end;
  end;

  rule "home snoop response"
    dev[d].srsp.valid
  ==>
  var m: SrspMsg;
  begin
    m := dev[d].srsp;
    undefine dev[d].srsp;
    dev[d].srsp.valid := false;
    alias hl: home.line[m.line] do
    alias x: home.line[m.line].txn do
      if x.kind = TxnNone | !x.waiting[d] then
        error "unexpected snoop response";
      end;
      switch x.snoop[d]
      case SnpInv:
        if m.op != RspI then
          error "SnpInv answered other than RspI";
        end;
      case SnpData:
        if m.op = RspV then
          error "SnpData answered RspV";
        end;
      case SnpProbe:
        if m.op = RspS then
          error "SnpProbe answered RspS";
        end;
      end;

      if m.has_data then
        if (Filter() & x.owner[d]) | (!Filter() & hl.dir[d] = DirO) then
          if x.kind = TxnBackInv then
            cover "back-invalidation writes dirty data" true;
          end;
          if x.kind = TxnHostWrite then
            cover "host write merges over owner data" true;
          end;
          hl.mem := m.data;
        else
          error "snoop data from a device that does not own the line";
        end;
      end;

      if !Filter() then
        switch m.op
        case RspI:
          hl.dir[d] := DirI;
        case RspS:
          if hl.dir[d] = DirI then
            error "RspS from a device that holds nothing";
          end;
          hl.dir[d] := DirS;
        case RspV:
          if hl.dir[d] = DirI then
            error "RspV from a device that holds nothing";
          end;
        end;
      end;

      x.waiting[d] := false;
      undefine x.snoop[d];
      undefine x.owner[d];
      if !Waiting(m.line) then
        FinishTxn(m.line);
      end;
    end;
    end;
  end;

end;

-- host side: the caching home's host agent reads and writes through its own
-- copy, and the filter home's host port keeps none and reads with SnpProbe

ruleset l: Line do

  rule "host probe"
    Filter() & !Locked(l) & IsHome(home.region)
  ==>
  begin
    alias hl: home.line[l] do
      if exists e: Device do hl.dir[e] = DirO end then
        cover "host read probes the owner" true;
        StartTxn(l, TxnHostProbe);
        for e: Device do
          if hl.dir[e] = DirO then
            SnoopHolder(e, l, SnpProbe);
          end;
        end;
      else
        assert hl.mem = latest[l] "host read returns a stale value";
      end;
    end;
  end;

  rule "host read"
    !Filter() & LineUsed(l) & !Locked(l) & IsHome(home.region)
  ==>
  begin
    alias hl: home.line[l] do
      if hl.host.state != CacheI then
        assert hl.host.data = latest[l] "host hit returns a stale value";
      else
        StartTxn(l, TxnHostRead);
        for e: Device do
          if hl.dir[e] = DirO then
            SnoopHolder(e, l, SnpData);
          end;
        end;
        if !Waiting(l) then
          FinishTxn(l);
        end;
      end;
    end;
  end;

  rule "host evict"
    !Filter() & home.line[l].host.state != CacheI & !Locked(l)
  ==>
  begin
    HostInvalidate(l);
  end;

  ruleset b: ByteIndex do
    rule "host write"
      LineUsed(l) & !Locked(l) & IsHome(home.region) &
      home.line[l].host.state != CacheM
    ==>
    var v: Value;
    begin
      v := 1 - latest[l][b];
      alias hl: home.line[l] do
        if hl.host.state = CacheE then
          hl.host.data[b] := v;
          hl.host.state := CacheM;
          latest[l][b] := v;
          return;
        end;
        StartTxn(l, TxnHostWrite);
        hl.txn.byte := b;
        hl.txn.value := v;
        for e: Device do
          if hl.dir[e] != DirI then
            SnoopHolder(e, l, SnpInv);
            if Filter() then
              hl.dir[e] := DirI;
            end;
          end;
        end;
        if !Waiting(l) then
          FinishTxn(l);
        end;
      end;
    end;
  end;

end;

-- properties

function Writers(l: Line): 0..3;
var n: 0..3;
begin
  n := 0;
  for d: Device do
    if dev[d].line[l].way.state = CacheE | dev[d].line[l].way.state = CacheM then
      n := n + 1;
    end;
  end;
  if home.line[l].host.state = CacheE | home.line[l].host.state = CacheM then
    n := n + 1;
  end;
  return n;
end;

function Readers(l: Line): 0..3;
var n: 0..3;
begin
  n := 0;
  for d: Device do
    if dev[d].line[l].way.state = CacheS then
      n := n + 1;
    end;
  end;
  if home.line[l].host.state = CacheS then
    n := n + 1;
  end;
  return n;
end;

invariant "single writer or many readers"
  forall l: Line do
    Writers(l) = 0 | (Writers(l) = 1 & Readers(l) = 0)
  end;

invariant "every valid copy holds the latest value"
  forall l: Line do
    (forall d: Device do
       Valid(dev[d].line[l].way.state) -> dev[d].line[l].way.data = latest[l]
     end) &
    (Valid(home.line[l].host.state) -> home.line[l].host.data = latest[l])
  end;

invariant "no request while the line's writeback is pending"
  forall d: Device do forall l: Line do
    dev[d].line[l].trk.state = TrkSent -> !dev[d].line[l].entry.valid
  end end;

-- the filter home clears a holder's presence when it sends the SnpInv
invariant "directory covers every copy of a home line"
  forall d: Device do forall l: Line do
    (Valid(dev[d].line[l].way.state) & !dev[d].line[l].way.local) ->
      (home.line[l].dir[d] != DirI |
       (Locked(l) & home.line[l].txn.waiting[d] &
        home.line[l].txn.snoop[d] = SnpInv))
  end end;

invariant "the filter holds at most its ways"
  Filter() -> TrackedCount() <= FilterWays;

invariant "a line under back-invalidation has no filter entry"
  forall l: Line do
    home.line[l].txn.kind = TxnBackInv -> !Tracked(l)
  end;

function Quiet(): boolean;
begin
  return
    (forall d: Device do
       dev[d].flip.state = FlipIdle &
       !dev[d].req.valid & !dev[d].srsp.valid & dev[d].rx.count = 0 &
       forall l: Line do
         dev[d].line[l].trk.state = TrkFree & !dev[d].line[l].entry.valid
       end
     end) &
    forall l: Line do home.line[l].txn.kind = TxnNone end;
end;

liveness "every device can come to rest" Quiet();

cover "snoop waits on table data"
  exists d: Device do exists i: 0..RxDepth-1 do
    i < dev[d].rx.count & !RxIsRsp(dev[d].rx.msg[i].op) &
    SnoopRowOf(d, dev[d].rx.msg[i].line) = RowTableWait
  end end;

cover "snoop waits on a granted fill"
  exists d: Device do exists i: 0..RxDepth-1 do
    i < dev[d].rx.count & !RxIsRsp(dev[d].rx.msg[i].op) &
    SnoopRowOf(d, dev[d].rx.msg[i].line) = RowGranted
  end end;

cover "miss waits on its line's writeback"
  exists d: Device do exists l: Line do
    dev[d].line[l].trk.state = TrkWait
  end end;

cover "request credit held while a snoop response drains"
  exists d: Device do dev[d].req_credits = 0 & dev[d].srsp.valid end;

cover "request waits behind a back-invalidation of its line"
  exists d: Device do
    dev[d].req.valid & LineOp(dev[d].req.op) &
    home.line[dev[d].req.line].txn.kind = TxnBackInv
  end;

cover "request waits for a locked way"
  exists d: Device do
    dev[d].req.valid & (dev[d].req.op = ReqRdShared | dev[d].req.op = ReqRdOwn) &
    Filter() & !Locked(dev[d].req.line) & !WayFor(dev[d].req.line)
  end;

cover "back-invalidation answered from the table"
  exists l: Line do
    home.line[l].txn.kind = TxnBackInv &
    exists d: Device do
      home.line[l].txn.waiting[d] & dev[d].line[l].entry.valid
    end
  end;

const
  LineCount: 3;
  TrackerCount: 2;
  EntryCount: 2;
  ListDepth: 2;
  ReplayDepth: 2;
  ClusterLimit: 1;
  OtherBudget: 1;

type
  Line: scalarset(LineCount);
  Way: scalarset(2);
  TrackerId: scalarset(TrackerCount);
  EntryId: scalarset(EntryCount);
  Order: 0..4;
  ReplayIndex: 0..ReplayDepth-1;

  -- a copy of a line either holds the last write in the protocol's order or
  -- not, and a P way may hold merged writes that its fill will perform
  Fresh: enum { Stale, Current, Pending };

  LineState: enum { StI, StS, StE, StM, StP };
  Grant: enum { GrantS, GrantE };
  OpKind: enum { OpNone, OpRead, OpWrite, OpFill, OpSnoop };
  SnoopOp: enum { SnpInv, SnpData, SnpProbe };
  SrspOp: enum { RspI, RspS, RspV };
  Action: enum { ActReject, ActReadHit, ActWriteHit, ActAppend, ActMiss,
                 ActFill, ActReown, ActSnoopArray, ActSnoopTable,
                 ActSnoopPlain, ActSnoopReject };
  DirState: enum { DirI, DirS, DirO };

  TagWay: record
    line: Line;
    state: LineState;
  end;

  Stage: record
    kind: OpKind;
    line: Line;
    write: boolean;
    older: Order;
    replay: boolean;
    trk: TrackerId;
    snoop: SnoopOp;
    act: Action;
    way: Way;
    victim: boolean;
    entry: EntryId;
    srsp: SrspOp;
    mask: boolean;
    fill: Fresh;
    data: Fresh;
  end;

  Tracker: record
    valid: boolean;
    line: Line;
    way: Way;
    own: boolean;
    issued: boolean;
    go: boolean;
    grant: Grant;
    fill: Fresh;
    waiting: boolean;
    wait_entry: EntryId;
    count: 1..ListDepth;
    mask: boolean;
    filling: boolean;
  end;

  Entry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data_in: boolean;
    snooped: boolean;
    acked: boolean;
    data: Fresh;
  end;

  ClusterOp: record
    line: Line;
    write: boolean;
    older: Order;
    inflight: boolean;
  end;

  HomeLine: record
    dir: DirState;
    mem: Fresh;
  end;

var
  s1, s2, s3, s4: Stage;
  tag: array [Way] of TagWay;
  ram: array [Way] of Fresh;
  d1: record valid: boolean; way: Way; line: Line; data: Fresh; end;

  trk: array [TrackerId] of Tracker;
  tbl: array [EntryId] of Entry;
  victim: record valid: boolean; entry: EntryId; data: Fresh; end;
  snoopq: record valid: boolean; line: Line; op: SnoopOp; inflight: boolean; end;
  replay: record count: 0..ReplayDepth; op: array [ReplayIndex] of ClusterOp; end;
  fill_turn: boolean;

  home: array [Line] of HomeLine;
  other_left: 0..OtherBudget;

-- helpers

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.kind := OpNone;
end;

function Cluster(s: Stage): boolean;
begin
  return s.kind = OpRead | s.kind = OpWrite;
end;

function Held(st: LineState): boolean;
begin
  return st = StS | st = StE | st = StM;
end;

function DeviceHolds(l: Line): boolean;
begin
  return exists v: Way do Held(tag[v].state) & tag[v].line = l end;
end;

function PendingEntry(l: Line): boolean;
begin
  return exists e: EntryId do tbl[e].valid & tbl[e].line = l end;
end;

procedure CopyFresh(var dst: Fresh; var src: Fresh);
begin
  if isundefined(src) then
    undefine dst;
  else
    dst := src;
  end;
end;

-- a write was performed, so every stored copy of the line is now old
procedure MarkStale(l: Line);
begin
  if home[l].mem = Current then
    home[l].mem := Stale;
  end;
  for v: Way do
    if tag[v].state != StI & tag[v].line = l & !isundefined(ram[v]) then
      if ram[v] = Current then
        ram[v] := Stale;
      end;
    end;
  end;
  if d1.valid & d1.line = l & !isundefined(d1.data) then
    if d1.data = Current then
      d1.data := Stale;
    end;
  end;
  for e: EntryId do
    if tbl[e].valid & tbl[e].line = l & tbl[e].dirty & tbl[e].data_in &
       !tbl[e].snooped then
      tbl[e].data := Stale;
    end;
  end;
  if victim.valid & tbl[victim.entry].line = l then
    victim.data := Stale;
  end;
  for t: TrackerId do
    if trk[t].valid & trk[t].line = l & trk[t].go then
      trk[t].fill := Stale;
    end;
  end;
end;

function SameLineInReplay(l: Line; head: boolean): boolean;
begin
  for i: ReplayIndex do
    if i < replay.count & replay.op[i].line = l then
      if !(head & i = 0) then
        return true;
      end;
    end;
  end;
  return false;
end;

function OlderInFlight(l: Line): Order;
var n: Order;
begin
  n := 0;
  if Cluster(s1) & s1.line = l then n := n + 1; end;
  if Cluster(s2) & s2.line = l then n := n + 1; end;
  for i: ReplayIndex do
    if i < replay.count & replay.op[i].line = l & !replay.op[i].inflight then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure Performed(l: Line);
begin
  if Cluster(s1) & s1.line = l then s1.older := s1.older - 1; end;
  for i: ReplayIndex do
    if i < replay.count & replay.op[i].line = l & !replay.op[i].inflight then
      replay.op[i].older := replay.op[i].older - 1;
    end;
  end;
end;

procedure PushReplay(s: Stage);
begin
  assert replay.count < ReplayDepth "replay queue overflow";
  alias r: replay.op[replay.count] do
    r.line := s.line;
    r.write := s.write;
    r.older := s.older;
    r.inflight := false;
  end;
  replay.count := replay.count + 1;
end;

procedure PopReplay();
begin
  for i: ReplayIndex do
    if i + 1 < replay.count then
      replay.op[i] := replay.op[i + 1];
    end;
  end;
  replay.count := replay.count - 1;
  undefine replay.op[replay.count];
end;

-- field by field, since idle fields are undefined
function SameTag(a: TagWay; b: TagWay): boolean;
begin
  if a.state != b.state then
    return false;
  end;
  return a.state = StI | a.line = b.line;
end;

function SameTracker(a: Tracker; b: Tracker): boolean;
begin
  if a.valid != b.valid then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  if a.line != b.line | a.way != b.way |
     a.issued != b.issued | a.go != b.go | a.waiting != b.waiting |
     a.count != b.count | a.mask != b.mask | a.filling != b.filling then
    return false;
  end;
  return (a.go | a.own = b.own) &
         (!a.go | (a.grant = b.grant & a.fill = b.fill)) &
         (!a.waiting | a.wait_entry = b.wait_entry);
end;

function SameEntry(a: Entry; b: Entry): boolean;
begin
  if a.valid != b.valid then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  if a.line != b.line | a.dirty != b.dirty | a.data_in != b.data_in |
     a.snooped != b.snooped | a.acked != b.acked then
    return false;
  end;
  if !(a.dirty & a.data_in) | isundefined(a.data) | isundefined(b.data) then
    return isundefined(a.data) = isundefined(b.data);
  end;
  return a.data = b.data;
end;

-- home side of a snoop, taken as the response is sent

procedure SendSrsp(l: Line; op: SrspOp);
begin
  alias h: home[l] do
    if !snoopq.valid | snoopq.line != l then
      error "snoop response without a transaction";
    end;
    switch op
    case RspI:
      h.dir := DirI;
    case RspS:
      h.dir := DirS;
    case RspV:
    end;

    if snoopq.op = SnpInv then
      assert !DeviceHolds(l) "single writer or many readers";
      MarkStale(l);
      h.mem := Current;
    end;
  end;
  undefine snoopq;
  snoopq.valid := false;
end;

procedure SendSrspData(l: Line; op: SrspOp);
begin
  if home[l].dir = DirO then
    home[l].mem := Current;
  end;
  SendSrsp(l, op);
end;

-- S4: merge, data write, victim and snoop results

procedure StageFour(var write_valid: boolean; var write_way: Way;
                    var write_data: Fresh);
begin
  write_valid := false;
  switch s4.act
  case ActReadHit:
    assert !isundefined(s4.data) "read hit uses a collided row";
    assert s4.data = Current "read hit returns a stale value";

  case ActWriteHit:
    write_valid := true;
    write_way := s4.way;
    write_data := Current;

  case ActAppend:
    if s4.write then
      write_valid := true;
      write_way := s4.way;
      write_data := Pending;
    end;

  case ActMiss:
    if s4.victim then
      assert !victim.valid "victim register overwritten";
      assert !isundefined(s4.data) "victim uses a collided row";
      assert s4.data = Current "victim takes a stale value";
      victim.valid := true;
      victim.entry := s4.entry;
      victim.data := s4.data;
      if !s4.write then
        undefine ram[s4.way];
      end;
    end;
    if s4.write then
      write_valid := true;
      write_way := s4.way;
      write_data := Pending;
    end;

  case ActFill, ActReown:
    if s4.mask then
      assert !isundefined(s4.data) "fill merges a collided row";
      assert s4.data = Pending "fill loses a merged write";
    else
      assert s4.fill = Current "fill returns a stale value";
    end;
    write_valid := true;
    write_way := s4.way;
    if s4.act = ActFill then
      write_data := Current;
    else
      write_data := Pending;
    end;

  case ActSnoopArray:
    assert !isundefined(s4.data) "snoop uses a collided row";
    assert s4.data = Current "snoop returns a stale value";
    SendSrspData(s4.line, s4.srsp);

  case ActSnoopTable:
    alias e: tbl[s4.entry] do
      assert e.valid & e.line = s4.line "snoop answered from a stale entry";
      assert e.data_in "snoop answered from an entry without its data";
      assert e.data = Current "snoop returns a stale value";
    end;
    SendSrspData(s4.line, s4.srsp);
    if tbl[s4.entry].snooped then
      undefine tbl[s4.entry].data;
    end;

  case ActSnoopPlain:
    -- a probe or SnpData without data leaves the value to memory
    if s4.srsp != RspI then
      assert home[s4.line].mem = Current "snoop leaves a stale value";
    end;
    SendSrsp(s4.line, s4.srsp);

  case ActSnoopReject:
    snoopq.inflight := false;
  end;
end;

-- S2: the decide stage, atomic for a line

function VictimFor(w: Way): Way;
begin
  for v: Way do
    if tag[v].state = StI then
      return v;
    end;
  end;
  if tag[w].state != StP then
    return w;
  end;
  for v: Way do
    if tag[v].state != StP then
      return v;
    end;
  end;
  return w;
end;

procedure DecideCluster(w: Way; evicting: boolean; victim_busy: boolean;
                        var out: Stage; var tag_written: boolean);
var hit: boolean;
    hw: Way;
    found: boolean;
    t: TrackerId;
    free_trk: boolean;
    ft: TrackerId;
    free_entry: boolean;
    fe: EntryId;
    vw: Way;
    reject: boolean;
begin
  out := s2;
  alias l: s2.line do
    hit := false;
    for v: Way do
      if Held(tag[v].state) & tag[v].line = l then
        hit := true;
        hw := v;
      end;
    end;
    found := false;
    for u: TrackerId do
      if trk[u].valid & trk[u].line = l then
        found := true;
        t := u;
      end;
    end;
    free_trk := false;
    for u: TrackerId do
      if !trk[u].valid & !free_trk then
        free_trk := true;
        ft := u;
      end;
    end;
    free_entry := false;
    for e: EntryId do
      if !tbl[e].valid & !free_entry then
        free_entry := true;
        fe := e;
      end;
    end;

    -- choose the outcome before touching any state
    reject := SameLineInReplay(l, s2.replay);
    if !reject then
      if found then
        reject := trk[t].count = ListDepth;
        out.act := ActAppend;
        out.way := trk[t].way;
      elsif hit & (!s2.write | tag[hw].state != StS) then
        if s2.write then
          out.act := ActWriteHit;
        else
          out.act := ActReadHit;
        end;
        out.way := hw;
      elsif hit then
        reject := !free_trk;
        out.act := ActMiss;
        out.way := hw;
        out.victim := false;
      else
        vw := VictimFor(w);
        out.act := ActMiss;
        out.way := vw;
        out.victim := Held(tag[vw].state);
        if tag[vw].state = StP | !free_trk then
          reject := true;
        elsif out.victim & !free_entry then
          reject := true;
        elsif out.victim & tag[vw].state = StM & (victim_busy | evicting) then
          reject := true;
        end;
      end;
    end;

    if reject then
      if s2.replay then
        cover "a replayed operation is rejected again" true;
      end;
      out.act := ActReject;
      if s2.replay then
        replay.op[0].inflight := false;
      else
        PushReplay(s2);
      end;
      return;
    end;

    assert s2.older = 0 "a younger operation passes an older one";
    Performed(l);
    if s2.replay then
      PopReplay();
    end;

    switch out.act
    case ActReadHit:

    case ActWriteHit:
      tag[hw].state := StM;
      tag_written := true;
      MarkStale(l);

    case ActAppend:
      trk[t].count := trk[t].count + 1;
      if s2.write then
        trk[t].mask := true;
        if !trk[t].issued then
          trk[t].own := true;
        end;
      end;

    case ActMiss:
      alias n: trk[ft] do
        n.valid := true;
        n.line := l;
        n.way := out.way;
        n.own := s2.write;
        n.issued := false;
        n.go := false;
        n.count := 1;
        n.mask := s2.write;
        n.filling := false;
        n.waiting := false;
        for e: EntryId do
          if tbl[e].valid & tbl[e].line = l then
            if tbl[e].acked then
              cover "a miss meets its line's WbAck in the same cycle" true;
            else
              n.waiting := true;
              n.wait_entry := e;
            end;
          end;
        end;
      end;
      if out.victim then
        alias e: tbl[fe] do
          e.valid := true;
          e.line := tag[out.way].line;
          e.dirty := tag[out.way].state = StM;
          e.data_in := !e.dirty;
          e.snooped := false;
          e.acked := false;
        end;
        out.entry := fe;
        out.victim := tbl[fe].dirty;
      end;
      tag[out.way].line := l;
      tag[out.way].state := StP;
      tag_written := true;

      -- a read miss leaves the old row in the P way, which nothing may use
      if !s2.write & !out.victim then
        undefine ram[out.way];
      end;
    end;
  end;
end;

procedure DecideFill(var out: Stage; var tag_written: boolean);
begin
  out := s2;
  alias t: trk[s2.trk] do
    out.line := t.line;
    out.way := t.way;
    assert tag[t.way].state = StP & tag[t.way].line = t.line
      "fill without its reserved way";
    out.mask := t.mask;
    out.fill := t.fill;

    -- keep the way in P and ask for ownership, so a merged write is never
    -- published under S
    if t.grant = GrantS & t.mask then
      cover "shared grant with merged bytes reissues RdOwn" true;
      out.act := ActReown;
      t.own := true;
      t.issued := false;
      t.go := false;
      undefine t.grant;
      undefine t.fill;
      t.filling := false;
      return;
    end;

    out.act := ActFill;
    if t.grant = GrantS then
      tag[t.way].state := StS;
    elsif t.mask then
      tag[t.way].state := StM;
      MarkStale(t.line);
    else
      tag[t.way].state := StE;
    end;
    tag_written := true;
    undefine t;
    t.valid := false;
  end;
end;

procedure DecideSnoop(var out: Stage; var tag_written: boolean);
var e: EntryId;
    in_table: boolean;
    in_tracker: boolean;
    granted: boolean;
    hw: Way;
    hit: boolean;
begin
  out := s2;
  alias l: s2.line do
    in_table := false;
    for x: EntryId do
      if tbl[x].valid & !tbl[x].acked & tbl[x].line = l then
        in_table := true;
        e := x;
      end;
    end;
    in_tracker := false;
    for u: TrackerId do
      if trk[u].valid & trk[u].line = l then
        in_tracker := true;
        granted := trk[u].go;
      end;
    end;
    hit := false;
    for v: Way do
      if Held(tag[v].state) & tag[v].line = l then
        hit := true;
        hw := v;
      end;
    end;

    if in_table then
      if tbl[e].dirty & !tbl[e].snooped then
        if !tbl[e].data_in then
          out.act := ActSnoopReject;
        else
          out.act := ActSnoopTable;
          out.entry := e;
          if s2.snoop = SnpProbe then
            out.srsp := RspV;
          else
            out.srsp := RspI;
            tbl[e].snooped := true;
          end;
        end;
      else
        out.act := ActSnoopPlain;
        out.srsp := RspI;
      end;
    elsif in_tracker then
      if granted then
        out.act := ActSnoopReject;
      else
        out.act := ActSnoopPlain;
        out.srsp := RspI;
      end;
    elsif hit then
      out.way := hw;
      if tag[hw].state = StM then
        out.act := ActSnoopArray;
      else
        out.act := ActSnoopPlain;
      end;
      switch s2.snoop
      case SnpInv:
        out.srsp := RspI;
        undefine tag[hw];
        tag[hw].state := StI;
        tag_written := true;
      case SnpData:
        out.srsp := RspS;
        tag[hw].state := StS;
        tag_written := true;
      case SnpProbe:
        out.srsp := RspV;
      end;
    else
      out.act := ActSnoopPlain;
      out.srsp := RspI;
    end;
  end;
end;

-- drop what S3 and S4 no longer need
procedure Trim(var s: Stage);
begin
  if s.kind = OpNone then
    return;
  end;
  -- nothing is left to do for a rejected operation, a read that joins a list
  -- or a read miss without a dirty victim
  if s.act = ActReject | (s.act = ActAppend & !s.write) |
     (s.act = ActMiss & !s.write & !s.victim) then
    ClearStage(s);
    return;
  end;
  undefine s.older;
  undefine s.replay;
  undefine s.trk;
  undefine s.snoop;
  if s.kind != OpSnoop then
    undefine s.line;
  end;
  if s.kind != OpFill then
    undefine s.mask;
  end;
  if s.kind != OpFill | s.mask then
    undefine s.fill;
  end;
  if s.act = ActReadHit | s.act = ActSnoopArray | s.act = ActWriteHit then
    undefine s.write;
  end;
end;

function UsesRow(s: Stage): boolean;
begin
  switch s.act
  case ActReadHit, ActSnoopArray:
    return true;
  case ActMiss:
    return s.victim;
  case ActFill, ActReown:
    return s.mask;
  else
    return false;
  end;
end;

function FillReady(t: TrackerId): boolean;
begin
  return trk[t].valid & trk[t].go & !trk[t].filling;
end;

startstate
begin
  ClearStage(s1);
  ClearStage(s2);
  ClearStage(s3);
  ClearStage(s4);
  undefine tag;
  for w: Way do
    tag[w].state := StI;
  end;
  undefine ram;
  undefine d1;
  d1.valid := false;
  undefine trk;
  for t: TrackerId do
    trk[t].valid := false;
  end;
  undefine tbl;
  for e: EntryId do
    tbl[e].valid := false;
  end;
  undefine victim;
  victim.valid := false;
  undefine snoopq;
  snoopq.valid := false;
  undefine replay;
  replay.count := 0;
  fill_turn := false;
  for l: Line do
    home[l].dir := DirI;
    home[l].mem := Current;
  end;
  other_left := OtherBudget;
end;

-- one cycle of the bank, with w as the pseudo-LRU victim

function VictimChoice(): boolean;
begin
  return Cluster(s2) & forall v: Way do Held(tag[v].state) end;
end;

procedure Cycle(w: Way);
var
    tag_written: boolean;
    hold: boolean;
    evicting: boolean;
    victim_busy: boolean;
    write_valid: boolean;
    write_way: Way;
    write_data: Fresh;
    next3, next4: Stage;
    snoop_ready, fill_ready, replay_ready: boolean;

    before_tag: array [Way] of TagWay;
    before_trk: array [TrackerId] of Tracker;
    before_tbl: array [EntryId] of Entry;
begin
    -- registered inputs of this cycle
    evicting := (s3.kind != OpNone & s3.act = ActMiss & s3.victim) |
                (s4.kind != OpNone & s4.act = ActMiss & s4.victim);
    victim_busy := victim.valid;
    snoop_ready := snoopq.valid & !snoopq.inflight;
    fill_ready := exists t: TrackerId do FillReady(t) end;
    replay_ready := replay.count > 0 & !replay.op[0].inflight;
    tag_written := false;

    -- S4
    write_valid := false;
    if s4.kind != OpNone then
      StageFour(write_valid, write_way, write_data);
    end;

    -- S3 to S4, with the S4 and previous-cycle data bypasses
    next4 := s3;
    if s3.kind != OpNone & UsesRow(s3) then
      if write_valid & write_way = s3.way then
        next4.data := write_data;
      elsif d1.valid & d1.way = s3.way then
        cover "a data row is taken from the previous cycle's write" true;
        CopyFresh(next4.data, d1.data);
      end;
    end;

    undefine d1;
    d1.valid := write_valid;
    if write_valid then
      d1.way := write_way;
      d1.line := tag[write_way].line;
      d1.data := write_data;
      ram[write_way] := write_data;
    end;

    -- S2, a read of the row written by S4 in this cycle returns X
    ClearStage(next3);
    switch s2.kind
    case OpRead, OpWrite:
      before_tag := tag;
      before_trk := trk;
      before_tbl := tbl;
      DecideCluster(w, evicting, victim_busy, next3, tag_written);
      if next3.act = ActReject then
        assert (forall v: Way do SameTag(tag[v], before_tag[v]) end) &
               (forall t: TrackerId do SameTracker(trk[t], before_trk[t]) end) &
               (forall e: EntryId do SameEntry(tbl[e], before_tbl[e]) end)
               "a rejected operation changes state";
      end;
    case OpFill:
      DecideFill(next3, tag_written);
    case OpSnoop:
      DecideSnoop(next3, tag_written);
    end;
    Trim(next3);
    if next3.kind != OpNone & UsesRow(next3) then
      if write_valid & write_way = next3.way then
        undefine next3.data;
      else
        CopyFresh(next3.data, ram[next3.way]);
      end;
    end;

    -- the previous-cycle bypass only serves a read that collided
    if !(next3.kind != OpNone & UsesRow(next3) & write_valid &
         write_way = next3.way) then
      undefine d1;
      d1.valid := false;
    end;

    -- the victim register writes the table, and S2 sees data-in from the next cycle
    if victim_busy then
      alias e: tbl[victim.entry] do
        assert e.valid & e.dirty & !e.data_in "victim data for a wrong entry";
        e.data := victim.data;
        e.data_in := true;
      end;
      undefine victim;
      victim.valid := false;
    end;

    -- retire acknowledged entries and release their waiting trackers
    for e: EntryId do
      if tbl[e].valid & tbl[e].acked then
        for t: TrackerId do
          if trk[t].valid & trk[t].waiting & trk[t].wait_entry = e then
            trk[t].waiting := false;
            undefine trk[t].wait_entry;
          end;
        end;
        undefine tbl[e];
        tbl[e].valid := false;
      end;
    end;

    -- S1 to S2, held one cycle behind an operation on the same set
    hold := s2.kind != OpNone & s1.kind != OpNone;
    s4 := next4;
    s3 := next3;
    if hold then
      ClearStage(s2);
    else
      s2 := s1;
      ClearStage(s1);
    end;

    -- arbitration: snoop, fill, replay, new cluster operation. S0 is folded
    -- into S1, which shortens every operation's path by one cycle but leaves
    -- the same-set hold as it is.
    if s1.kind = OpNone then
      if snoop_ready & !(fill_ready & fill_turn) then
        s1.kind := OpSnoop;
        s1.line := snoopq.line;
        s1.snoop := snoopq.op;
        snoopq.inflight := true;
        if fill_ready then
          fill_turn := true;
        end;
      elsif fill_ready then
        s1.kind := OpFill;
        for t: TrackerId do
          if FillReady(t) & isundefined(s1.trk) then
            s1.trk := t;
          end;
        end;
        trk[s1.trk].filling := true;
        fill_turn := false;
      elsif replay_ready then
        alias r: replay.op[0] do
          if r.write then s1.kind := OpWrite; else s1.kind := OpRead; end;
          s1.line := r.line;
          s1.write := r.write;
          s1.older := r.older;
          s1.replay := true;
        end;
        replay.op[0].inflight := true;
      end;
    end;

    -- trackers issue
    for t: TrackerId do
      if trk[t].valid & !trk[t].issued & !trk[t].waiting then
        assert !PendingEntry(trk[t].line)
          "request leaves while its line's writeback is pending";
        trk[t].issued := true;
      end;
    end;

    for v: Way do
      if tag[v].state = StI then
        undefine ram[v];
      end;
    end;
end;

ruleset w: Way do
  rule "clock"
    VictimChoice() | VictimFor(w) = w
  ==>
  begin
    Cycle(w);
  end;
end;

-- cluster port

function ClusterOpsInFlight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if Cluster(s1) & !s1.replay then n := n + 1; end;
  if Cluster(s2) & !s2.replay then n := n + 1; end;
  return n;
end;

function ClusterOpsInBank(): 0..6;
var n: 0..6;
begin
  n := ClusterOpsInFlight() + replay.count;
  if Cluster(s3) then n := n + 1; end;
  if Cluster(s4) then n := n + 1; end;
  return n;
end;

-- a new operation takes S1 when arbitration leaves it free, and only while
-- the replay queue has room for every cluster operation in S1 and S2
ruleset l: Line; write: boolean do
  rule "cluster operation"
    s1.kind = OpNone & !snoopq.valid &
    !(exists t: TrackerId do FillReady(t) end) &
    !(replay.count > 0 & !replay.op[0].inflight) &
    ReplayDepth - replay.count > ClusterOpsInFlight() &
    !SameLineInReplay(l, false) &
    ClusterOpsInBank() < ClusterLimit
  ==>
  begin
    s1.older := OlderInFlight(l);
    if write then s1.kind := OpWrite; else s1.kind := OpRead; end;
    s1.line := l;
    s1.write := write;
    s1.replay := false;
  end;
end;

-- home: one transaction per line, evictions included

-- fill data arrives with the GO. To keep the model small, GrantS is given only
-- to a RdShared that a write has joined, and other S lines come from SnpData.
ruleset t: TrackerId; g: Grant do
  rule "home grants"
    trk[t].valid & trk[t].issued & !trk[t].go &
    !(snoopq.valid & snoopq.line = trk[t].line) &
    (g = GrantE | (!trk[t].own & trk[t].mask))
  ==>
  begin
    alias h: home[trk[t].line] do
      if h.dir = DirO | (h.dir = DirS & !trk[t].own) then
        error "request from a device that holds the line";
      end;
      trk[t].go := true;
      undefine trk[t].own;
      trk[t].fill := h.mem;
      trk[t].grant := g;
      if g = GrantE then
        h.dir := DirO;
      else
        h.dir := DirS;
      end;
    end;
  end;
end;

ruleset e: EntryId do
  -- the eviction is taken and its WbAck arrives, applied in the next cycle
  rule "home takes eviction"
    tbl[e].valid & !tbl[e].acked & tbl[e].data_in &
    !(snoopq.valid & snoopq.line = tbl[e].line)
  ==>
  begin
    alias h: home[tbl[e].line] do
      if tbl[e].dirty & h.dir = DirO then
        assert tbl[e].data = Current "eviction carries a stale value";
        h.mem := Current;
        h.dir := DirI;
      elsif !tbl[e].dirty & h.dir != DirI then
        h.dir := DirI;
      end;
    end;
    tbl[e].acked := true;
  end;
end;

-- other agents of the home

ruleset l: Line do

  rule "other agent writes"
    !snoopq.valid & other_left > 0
  ==>
  begin
    -- without a snoop the write changes nothing that the bank can still read
    if home[l].dir != DirI then
      other_left := other_left - 1;
      snoopq.valid := true;
      snoopq.line := l;
      snoopq.op := SnpInv;
      snoopq.inflight := false;
    else
      assert !DeviceHolds(l) "single writer or many readers";
    end;
  end;

  rule "other agent reads"
    !snoopq.valid & other_left > 0
  ==>
  begin
    if home[l].dir = DirO then
      other_left := other_left - 1;
      snoopq.valid := true;
      snoopq.line := l;
      snoopq.op := SnpData;
      snoopq.inflight := false;
    else
      assert home[l].mem = Current "memory holds a stale value";
    end;
  end;

end;

-- properties

invariant "the directory covers every copy"
  forall v: Way do
    Held(tag[v].state) -> home[tag[v].line].dir != DirI
  end;

invariant "at most one tracker and one table entry per line"
  (forall a: TrackerId do forall b: TrackerId do
     (a != b & trk[a].valid & trk[b].valid) -> trk[a].line != trk[b].line
   end end) &
  (forall a: EntryId do forall b: EntryId do
     (a != b & tbl[a].valid & tbl[b].valid) -> tbl[a].line != tbl[b].line
   end end);

invariant "a waiting tracker waits on a live entry of its line"
  forall t: TrackerId do
    (trk[t].valid & trk[t].waiting) ->
      (tbl[trk[t].wait_entry].valid & tbl[trk[t].wait_entry].line = trk[t].line)
  end;

invariant "no request while the line's writeback is pending"
  forall t: TrackerId do
    (trk[t].valid & trk[t].issued) -> !PendingEntry(trk[t].line)
  end;

invariant "one way per line"
  forall a: Way do forall b: Way do
    (a != b & tag[a].state != StI & tag[b].state != StI) -> tag[a].line != tag[b].line
  end end;


invariant "a dirty entry without its data is about to get it"
  forall e: EntryId do
    (tbl[e].valid & tbl[e].dirty & !tbl[e].data_in) ->
      ((victim.valid & victim.entry = e) |
       (s3.kind != OpNone & s3.act = ActMiss & s3.victim & s3.entry = e) |
       (s4.kind != OpNone & s4.act = ActMiss & s4.victim & s4.entry = e))
  end;

cover "a miss waits for its line's writeback"
  exists t: TrackerId do trk[t].valid & trk[t].waiting end;

cover "a snoop meets a dirty entry before its data"
  s2.kind = OpSnoop &
   exists e: EntryId do
     tbl[e].valid & !tbl[e].acked & tbl[e].line = s2.line & tbl[e].dirty &
     !tbl[e].snooped & !tbl[e].data_in
   end;

cover "a snoop meets a granted fill"
  s2.kind = OpSnoop &
  exists t: TrackerId do trk[t].valid & trk[t].line = s2.line & trk[t].go end;

cover "an entry retires after a snoop took its data"
  exists e: EntryId do tbl[e].valid & tbl[e].snooped & tbl[e].acked end;

-- the stages and the victim register empty by themselves, so only what can wait is checked
function Quiet(): boolean;
begin
  return replay.count = 0 & !snoopq.valid &
         (forall t: TrackerId do !trk[t].valid end) &
         (forall e: EntryId do !tbl[e].valid end);
end;

liveness "trackers, table and queues can always drain" Quiet();

typedef enum int {
  SourceSnpReserved,
  SourceRspReserved,
  SourceHbmRead,
  SourceHbmWrite,
  SourceRegionAck,
  SourceUnexpGo,
  SourceUnexpWback,
  SourceUnexpData
} err_source_e;

// one error of a trial, aimed at a record cycle relative to the trial's aim
typedef struct {
  err_source_e kind;
  int offset;
  line_t line;
  int tag;
  longint planned;
} err_event_t;

// what a cluster beat runs into, as the interface specification orders the checks
typedef enum int {
  BeatOkay,
  BeatNoAccess,
  BeatIllegal,
  BeatForeign,
  BeatGoErr,
  BeatHbmRead
} err_beat_e;

// a message or response at the device ports, by the cycle in which it was valid there
typedef enum int {
  PortRsp,
  PortFdat,
  PortSnpReserved,
  PortHbmReadErr,
  PortHbmWriteErr,
  PortHbmRead,
  PortLineRequest
} err_port_e;

typedef struct {
  longint cycle;
  realtime when;
  err_port_e kind;
  int op;
  int tag;
  bit err;
  line_t line;
} err_port_event_t;

virtual class chc_err_test extends chc_own_test;

  localparam longint Held = 64'h7fff_ffff_ffff_ffff;

  // irq_o rises in home cycles, sampled at the falling edge, and GO_ERR at each device port
  longint irq_rises[Devices][$];
  int unsigned go_errs[Devices];
  int unsigned go_err_meets[Devices];
  bit irq_before[Devices];
  bit edges_watched;

  // port events, and the cycle until which each tracker and table entry counts as busy
  err_port_event_t port_events[Devices][$];
  longint tracker_busy[Devices][Trackers];
  longint entry_busy[Devices][TableEntries];

  function new(chc_bhome home, string name);
    super.new(home, name);
  endfunction

  // the values at a rising edge belong to the cycle that the falling edge after it numbers less one
  task watch_edges();
    err_port_event_t seen[Devices][$];
    forever begin
      @(posedge home.vif[0].clk_i);
      for (int dev = 0; dev < Devices; dev++) begin
        seen[dev].delete();
        if (home.vif[dev].rsp_valid === 1'b1 && home.vif[dev].rsp_msg.op == RspGoErr) begin
          go_errs[dev]++;
          if (home.hbm_vif.r_valid[dev] === 1'b1 && home.hbm_vif.r_ready[dev] === 1'b1 &&
              home.hbm_vif.r[dev].resp != RespOkay)
            go_err_meets[dev]++;
        end
        sample_port(dev, seen[dev]);
      end
      @(negedge home.vif[0].clk_i);
      for (int dev = 0; dev < Devices; dev++) begin
        bit level = home.vif[dev].irq === 1'b1;
        if (level && !irq_before[dev]) irq_rises[dev].push_back(home.cycle());
        irq_before[dev] = level;
        foreach (seen[dev][i]) begin
          seen[dev][i].cycle = home.cycle() - 1;
          port_events[dev].push_back(seen[dev][i]);
          note_busy(dev, seen[dev][i]);
        end
      end
    end
  endtask

  function err_port_event_t empty_event();
    err_port_event_t ev;
    ev.cycle = 0;
    ev.when = $realtime;
    ev.kind = PortRsp;
    ev.op = 0;
    ev.tag = 0;
    ev.err = 1'b0;
    ev.line = '0;
    return ev;
  endfunction

  function void sample_port(int dev, ref err_port_event_t seen[$]);
    virtual chc_link_if vif = home.vif[dev];
    err_port_event_t ev;
    ev = empty_event();
    if (vif.rsp_valid === 1'b1) begin
      ev.kind = PortRsp;
      ev.op   = int'(vif.rsp_msg.op);
      ev.tag  = int'(vif.rsp_msg.tag);
      ev.err  = vif.rsp_msg.err;
      seen.push_back(ev);
    end
    if (vif.fdat_valid === 1'b1) begin
      ev.kind = PortFdat;
      ev.tag  = int'(vif.fdat_msg.tag);
      seen.push_back(ev);
    end
    if (vif.snp_valid === 1'b1 && vif.snp_msg.op == 2'd3) begin
      ev.kind = PortSnpReserved;
      seen.push_back(ev);
    end
    if (home.hbm_vif.r_valid[dev] === 1'b1 && home.hbm_vif.r_ready[dev] === 1'b1) begin
      ev.kind = PortHbmReadErr;
      ev.tag  = int'(home.hbm_vif.r[dev].id);
      ev.err  = home.hbm_vif.r[dev].resp inside {RespSlvErr, RespDecErr};
      seen.push_back(ev);
    end
    if (home.hbm_vif.b_valid[dev] === 1'b1 && home.hbm_vif.b_ready[dev] === 1'b1) begin
      ev.kind = PortHbmWriteErr;
      ev.tag  = int'(home.hbm_vif.b[dev].id);
      ev.err  = home.hbm_vif.b[dev].resp inside {RespSlvErr, RespDecErr};
      seen.push_back(ev);
    end

    // requests open a tracker or an entry, which stays busy until long after its answer
    if (vif.link_active === 1'b1 && vif.req_valid === 1'b1) begin
      int tag = int'(vif.req_msg.tag);
      if (vif.req_msg.op inside {ReqRdShared, ReqRdOwn}) begin
        tracker_busy[dev][tag] = Held;
        ev = empty_event();
        ev.kind = PortLineRequest;
        ev.tag = tag;
        ev.line = vif.req_msg.addr;
        seen.push_back(ev);
      end
      if (vif.req_msg.op inside {ReqCleanEvict, ReqDirtyEvict}) entry_busy[dev][tag] = Held;
    end
    if (home.hbm_vif.ar_valid[dev] === 1'b1 && home.hbm_vif.ar_ready[dev] === 1'b1) begin
      tracker_busy[dev][int'(home.hbm_vif.ar[dev].id)] = Held;
      ev = empty_event();
      ev.kind = PortHbmRead;
      ev.tag = int'(home.hbm_vif.ar[dev].id);
      ev.line = line_of(home.hbm_vif.ar[dev].addr);
      seen.push_back(ev);
    end
    if (home.hbm_vif.aw_valid[dev] === 1'b1 && home.hbm_vif.aw_ready[dev] === 1'b1)
      entry_busy[dev][int'(home.hbm_vif.aw[dev].id)] = Held;
  endfunction

  function void note_busy(int dev, err_port_event_t ev);
    longint busy_end = ev.cycle + 300;
    case (ev.kind)
      PortRsp: begin
        if (ev.op inside {RspGo, RspGoErr}) tracker_busy[dev][ev.tag] = busy_end;
        if (ev.op == RspWbAck) entry_busy[dev][ev.tag] = busy_end;
      end
      PortFdat: tracker_busy[dev][ev.tag] = busy_end;
      PortHbmReadErr: tracker_busy[dev][ev.tag] = busy_end;
      PortHbmWriteErr: entry_busy[dev][ev.tag] = busy_end;
      default: ;
    endcase
  endfunction

  // a tracker or table entry that has been idle for a while
  function int free_tag(int dev, bit entry);
    int free[$];
    for (int i = 0; i < Trackers; i++) begin
      longint busy_end = entry ? entry_busy[dev][i] : tracker_busy[dev][i];
      if (busy_end < home.cycle()) free.push_back(i);
    end
    if (free.size() == 0) begin
      fail($sformatf("instance %0d has no idle %s", dev, entry ? "table entry" : "tracker"));
      return 0;
    end
    return free[$urandom_range(free.size()-1)];
  endfunction

  // the first event of a kind at or after a cycle, -1 when there is none
  function longint port_cycle(int dev, err_port_e kind, int op, int tag, longint from);
    foreach (port_events[dev][i]) begin
      err_port_event_t ev = port_events[dev][i];
      if (ev.cycle < from || ev.kind != kind) continue;
      if (op >= 0 && ev.op != op) continue;
      if (tag >= 0 && ev.tag != tag) continue;
      if (kind inside {PortHbmReadErr, PortHbmWriteErr} && !ev.err) continue;
      return ev.cycle;
    end
    return -1;
  endfunction

  // a message of the test's own, placed in the queue by its due cycle
  function void place_rsp(int dev, rsp_msg_t msg, longint due, bit stray);
    home_out_rsp_t entry;
    int at = home.link[dev].rsp_q.size();
    entry.msg   = msg;
    entry.due   = due;
    entry.seq   = ++home.link[dev].rsp_seq_queued;
    entry.stray = stray;
    foreach (home.link[dev].rsp_q[i]) begin
      if (home.link[dev].rsp_q[i].due > due) begin
        at = i;
        break;
      end
    end
    home.link[dev].rsp_q.insert(at, entry);
    if (home.link[dev].last_rsp_due < due) home.link[dev].last_rsp_due = due;
  endfunction

  function void place_fdat(int dev, dat_msg_t msg, longint due);
    home_out_dat_t entry;
    int at = home.link[dev].fdat_q.size();
    entry.msg = msg;
    entry.due = due;
    foreach (home.link[dev].fdat_q[i]) begin
      if (home.link[dev].fdat_q[i].due > due) begin
        at = i;
        break;
      end
    end
    home.link[dev].fdat_q.insert(at, entry);
    if (home.link[dev].last_fdat_due < due) home.link[dev].last_fdat_due = due;
  endfunction

  // a held answer moved to its new due cycle, behind the messages due before it
  function void move_rsp(int dev, int index, longint due);
    home_out_rsp_t entry = home.link[dev].rsp_q[index];
    home.link[dev].rsp_q.delete(index);
    place_rsp(dev, entry.msg, due, entry.stray);
  endfunction

  task start_edges();
    start_watch();
    if (edges_watched) return;
    edges_watched = 1;
    fork
      watch_edges();
    join_none
  endtask

  function longint rise_after(int dev, longint from);
    for (int i = 0; i < irq_rises[dev].size(); i++)
    if (irq_rises[dev][i] >= from) return irq_rises[dev][i];
    return -1;
  endfunction

  function bit hbm_read_pending(int dev, line_t line);
    for (int i = 0; i < home.hbm.r_pending[dev].size(); i++)
    if (home.hbm.r_pending[dev][i].line == line) return 1;
    return 0;
  endfunction

  task wait_until(longint cycle);
    while (home.cycle() < cycle) home.wait_cycles(1);
  endtask

  task check_errors(int dev, logic [ApbDataWidth-1:0] status, int cause, addr_t addr, string what);
    expect_reg(dev, RegErrStatus, status, what);
    expect_reg(dev, RegErrFirst, 32'(cause), what);
    expect_reg(dev, RegErrAddrLo, addr[31:0], what);
    expect_reg(dev, RegErrAddrHi, 32'(addr[47:32]), what);
  endtask

  // polls a running flip to its end and returns FLIP_STATUS
  task wait_flip(int dev, output logic [ApbDataWidth-1:0] status);
    int polls = 0;
    do begin
      reg_read(dev, RegFlipStatus, status);
      polls++;
    end while (status[0] && polls < 20000);
    if (status[0]) fail($sformatf("instance %0d flip never ended", dev));
  endtask

  task clear_all(int dev);
    reg_write(dev, RegErrStatus, '1);
    reg_write(dev, RegIrqStatus, '1);
    home.wait_cycles(3);
  endtask

endclass

// ERR_FIRST and ERR_ADDR when errors of different causes are recorded in one cycle
class chc_test_err_first_cause extends chc_err_test;

  int dev;
  int other;
  owner_t code;
  region_t local_region;
  region_t claimed;
  int next_set;
  int next_read;
  int latency[err_source_e];
  int unsigned collisions;
  int unsigned trials_on_time;
  int unsigned latency_checks;

  err_event_t events[$];
  bit read_done[$];
  bit read_err[$];
  bit write_done[$];
  bit write_err[$];

  function new(chc_bhome home);
    super.new(home, "err_first_cause");
  endfunction

  static function int cause_of(err_source_e kind);
    case (kind)
      SourceHbmRead: return CauseHbmRead;
      SourceHbmWrite: return CauseHbmWrite;
      SourceRegionAck: return CauseRegionAck;
      default: return CauseProtocol;
    endcase
  endfunction

  static function logic [ApbDataWidth-1:0] status_of(err_source_e kind);
    case (kind)
      SourceHbmRead: return ErrHbmRead;
      SourceHbmWrite: return ErrHbmWrite;
      SourceRegionAck: return ErrRegionAck;
      SourceUnexpGo: return ErrProtocol | ErrUnexpGo;
      SourceUnexpWback: return ErrProtocol | ErrUnexpWback;
      SourceUnexpData: return ErrProtocol | ErrUnexpData;
      default: return ErrProtocol | ErrReservedOp;
    endcase
  endfunction

  // the cycle after the port event in which each error is recorded
  static function int table_latency(err_source_e kind);
    return kind inside {SourceUnexpGo, SourceUnexpWback, SourceUnexpData} ? 2 : 1;
  endfunction

  // the cycle in which the event of a trial was valid at the ports
  function longint seen_at(err_event_t ev, longint from);
    case (ev.kind)
      SourceSnpReserved: return port_cycle(dev, PortSnpReserved, -1, -1, from);
      SourceRspReserved: begin
        for (int op = 4; op < 8; op++) begin
          longint cycle = port_cycle(dev, PortRsp, op, -1, from);
          if (cycle >= 0) return cycle;
        end
        return -1;
      end
      SourceHbmRead: return port_cycle(dev, PortHbmReadErr, -1, -1, from);
      SourceHbmWrite: return port_cycle(dev, PortHbmWriteErr, -1, -1, from);
      SourceRegionAck: return port_cycle(dev, PortRsp, int'(RspRegionAck), -1, from);
      SourceUnexpGo: begin
        longint go = port_cycle(dev, PortRsp, int'(RspGo), ev.tag, from);
        return go >= 0 ? go : port_cycle(dev, PortRsp, int'(RspGoErr), ev.tag, from);
      end
      SourceUnexpWback: return port_cycle(dev, PortRsp, int'(RspWbAck), ev.tag, from);
      default: return port_cycle(dev, PortFdat, -1, ev.tag, from);
    endcase
  endfunction

  function addr_t address_of(err_event_t ev);
    case (ev.kind)
      SourceHbmRead, SourceHbmWrite: return {ev.line, 6'b0};
      SourceRegionAck: return region_base(claimed);
      default: return '0;
    endcase
  endfunction

  // sources

  task prepare(int k);
    int waited = 0;
    case (events[k].kind)
      SourceHbmRead: begin
        addr_t addr = region_addr(local_region, 3 + 8 * next_read++);
        line_t line = line_of(addr);
        events[k].line = line;
        home.hbm.fail_next_read(line, RespSlvErr);
        home.hbm.read_release[line] = Held;
        read_done[k] = 0;
        fork
          begin
            automatic int slot = k;
            data_t data;
            bit err;
            cluster.read_line(dev, addr, data, err);
            read_err[slot]  = err;
            read_done[slot] = 1;
          end
        join_none
        while (!hbm_read_pending(dev, line) && waited++ < 2000) home.wait_cycles(1);
        if (!hbm_read_pending(dev, line)) fail($sformatf("no hbm read of line %h", line));
      end
      SourceHbmWrite: prepare_eviction(k);
      SourceRegionAck: begin
        int index;
        start_flip(dev, claimed, code);
        do begin
          home.wait_cycles(1);
          index = region_ack_index();
        end while (index < 0 &&
        waited++
        < 5000);
        if (index < 0) fail("the home never answered the claim");
        else home.link[dev].rsp_q[index].due = Held;
      end
      default: ;
    endcase
  endtask

  function int region_ack_index();
    foreach (home.link[dev].rsp_q[i]) if (home.link[dev].rsp_q[i].msg.op == RspRegionAck) return i;
    return -1;
  endfunction

  // sixteen dirty local lines fill one set, and a seventeenth write evicts one of them to hbm
  task prepare_eviction(int k);
    int set = next_set++;
    line_t lines[$];
    int waited = 0;
    line_t victim;
    bit found = 0;
    for (int w = 0; w < Ways; w++)
      lines.push_back(line_of(region_addr(local_region, set * 4 + w * 1024)));
    fork
      begin
        foreach (lines[w]) begin
          automatic addr_t addr = {lines[w], 6'b0};
          fork
            cluster_write(dev, addr, random_data(), '1);
          join_none
        end
        wait fork;
      end
    join
    foreach (lines[w]) begin
      home.hbm.fail_next_write(lines[w], RespSlvErr);
      home.hbm.write_release[lines[w]] = Held;
    end
    write_done[k] = 0;
    fork
      begin
        automatic int slot = k;
        automatic addr_t addr = region_addr(local_region, set * 4 + Ways * 1024);
        bit err;
        cluster.write_line(dev, addr, random_data(), '1, err);
        write_err[slot]  = err;
        write_done[slot] = 1;
      end
    join_none
    while (!found &&
    waited++
    < 3000) begin
      home.wait_cycles(1);
      for (int i = 0; i < home.hbm.b_pending[dev].size(); i++) begin
        foreach (lines[w]) begin
          if (home.hbm.b_pending[dev][i].line == lines[w]) begin
            victim = lines[w];
            found  = 1;
          end
        end
      end
    end
    if (!found) begin
      fail($sformatf("no eviction from set %0d of region %0d", set, local_region));
      return;
    end
    foreach (lines[w]) begin
      if (lines[w] == victim) continue;
      if (home.hbm.write_faults.exists(lines[w])) home.hbm.write_faults.delete(lines[w]);
      home.hbm.write_release.delete(lines[w]);
    end
    events[k].line = victim;
  endtask

  // the home or hbm drives the error toward the port in the given cycle
  function void schedule(int k, longint cycle);
    events[k].planned = cycle;
    case (events[k].kind)
      SourceHbmRead:  home.hbm.read_release[events[k].line] = cycle;
      SourceHbmWrite: home.hbm.write_release[events[k].line] = cycle;
      SourceRegionAck: begin
        int index = region_ack_index();
        if (index >= 0) move_rsp(dev, index, cycle);
      end
      SourceSnpReserved: begin
        snp_msg_t msg;
        msg.op   = snp_op_e'(2'd3);
        msg.addr = line_of(host_line(30000));
        msg.tag  = home.link[dev].alloc_tag();
        home.link[dev].queue_snp(msg, cycle - longint'(home.cfg.latency_out()));
      end
      SourceRspReserved: begin
        rsp_msg_t msg;
        msg.op = rsp_op_e'(3'(4 + $urandom_range(3)));
        msg.grant = GrantS;
        msg.err = 1'b0;
        msg.tag = 6'($urandom);
        place_rsp(dev, msg, cycle, 1'b0);
      end

      // a GO or GO_ERR for an idle tracker, a WbAck for an idle entry, a beat for an idle tracker
      SourceUnexpGo, SourceUnexpWback: begin
        rsp_msg_t msg;
        bit wback = events[k].kind == SourceUnexpWback;
        events[k].tag = free_tag(dev, wback);
        msg.op = wback ? RspWbAck : ($urandom_range(1) ? RspGo : RspGoErr);
        msg.grant = grant_e'($urandom_range(1));
        msg.err = 1'b0;
        msg.tag = 6'(events[k].tag);
        place_rsp(dev, msg, cycle, 1'b1);
      end
      SourceUnexpData: begin
        dat_msg_t msg;
        events[k].tag = free_tag(dev, 1'b0);
        msg.tag = 6'(events[k].tag);
        msg.data = random_data();
        place_fdat(dev, msg, cycle);
      end
      default: ;
    endcase
  endfunction

  task finish(int k);
    int waited = 0;
    case (events[k].kind)
      SourceHbmRead: begin
        while (!read_done[k] && waited++ < 3000) home.wait_cycles(1);
        if (!read_done[k]) fail($sformatf("read of line %h never completed", events[k].line));
        else if (!read_err[k])
          fail($sformatf("read of line %h not answered SLVERR after its hbm error", events[k].line
               ));
        home.hbm.read_release.delete(events[k].line);
      end
      SourceHbmWrite: begin
        line_t lost[$];
        while (!write_done[k] && waited++ < 3000) home.wait_cycles(1);
        if (!write_done[k] || write_err[k]) fail("the write that evicted a line failed");
        home.hbm.write_release.delete(events[k].line);
        lost.push_back(events[k].line);
        home.lines_lost(dev, lost);
      end
      SourceRegionAck: begin
        logic [ApbDataWidth-1:0] status;
        wait_flip(dev, status);
        if (status[2:1] != 2'b10)
          fail($sformatf(
               "claim of region %0d ended with status %h, expected a refusal", claimed, status));
        expect_owner(dev, claimed, OwnerHome, "after a refused claim");
      end
      default: ;
    endcase
  endtask

  // one trial: every event aimed at its record cycle, then the registers read
  task trial(string what, err_event_t plan[$], bit calibrating = 0);
    longint port_seen = -1;
    longint aim;
    longint start;
    longint rise;
    int most = 0;
    int first = 0;
    int earliest;
    logic [ApbDataWidth-1:0] status = '0;
    int cause;
    addr_t addr;
    int together = 0;

    events = plan;
    read_done.delete();
    read_err.delete();
    write_done.delete();
    write_err.delete();
    foreach (events[k]) begin
      read_done.push_back(0);
      read_err.push_back(0);
      write_done.push_back(0);
      write_err.push_back(0);
    end
    clear_all(dev);
    if (home.vif[dev].irq !== 1'b0) fail($sformatf("%s: irq_o high before the trial", what));

    // the region message first, because a flip waits for reads that are open when it starts
    foreach (events[k]) if (events[k].kind == SourceRegionAck) prepare(k);
    foreach (events[k]) if (events[k].kind != SourceRegionAck) prepare(k);

    foreach (events[k]) if (latency[events[k].kind] > most) most = latency[events[k].kind];
    start = home.cycle();
    aim   = start + 60;
    foreach (events[k]) schedule(k, aim + most - latency[events[k].kind] + events[k].offset);
    wait_until(aim + most + 80);
    rise = rise_after(dev, start);

    earliest = events[0].offset;
    foreach (events[k]) begin
      status |= status_of(events[k].kind);
      if (events[k].offset < earliest) earliest = events[k].offset;
    end
    cause = 99;
    foreach (events[k]) begin
      if (events[k].offset != earliest) continue;
      together++;
      if (cause_of(events[k].kind) < cause) begin
        cause = cause_of(events[k].kind);
        first = k;
      end
    end
    addr = address_of(events[first]);

    // an event off its planned cycle at the ports spoils the aim, whatever the block did
    foreach (events[k]) begin
      longint seen = seen_at(events[k], start);
      if (seen != events[k].planned)
        fail($sformatf(
             "%s: %s at the ports in cycle %0d, planned for %0d",
             what,
             events[k].kind.name(),
             seen,
             events[k].planned
             ));
      if (k == 0) port_seen = seen;
    end

    if (calibrating) begin
      if (rise < 0 || port_seen < 0) fail($sformatf("%s: irq_o never rose", what));
      else measured = int'(rise - port_seen) - 1;
    end else if (rise != aim + most + earliest) begin
      fail($sformatf("%s: irq_o rose in cycle %0d, aimed at %0d", what, rise, aim + most + earliest
           ));
    end else begin
      trials_on_time++;
      if (together > 1) collisions++;
    end
    $display("%s: %s, irq_o at %0d, aim %0d", name, what, rise - aim, most + earliest);
    check_errors(dev, status, cause, addr, what);
    expect_reg(dev, RegIrqStatus, status[3] ? IrqError | IrqFlipDone : IrqError, what);
    foreach (events[k]) finish(k);
  endtask

  int measured;

  function err_event_t event_of(err_source_e kind, int offset);
    err_event_t ev;
    ev.kind = kind;
    ev.offset = offset;
    ev.line = '0;
    ev.tag = 0;
    ev.planned = 0;
    return ev;
  endfunction

  // each cause alone, twice: the cycle in which it is recorded must be the one of the table
  task calibrate(err_source_e kind);
    err_event_t plan[$];
    int expected = table_latency(kind);
    plan.push_back(event_of(kind, 0));
    latency[kind] = expected + 1;
    for (int round = 0; round < 2; round++) begin
      measured = -1;
      trial($sformatf("%s alone", kind.name()), plan, 1'b1);
      $display("%s: %s recorded in t+%0d, the table gives t+%0d", name, kind.name(), measured,
               expected);
      if (measured != expected)
        fail($sformatf(
             "%s recorded in t+%0d, the table gives t+%0d", kind.name(), measured, expected));
      else latency_checks++;
    end
  endtask

  task pair(err_source_e first, err_source_e second);
    for (int offset = -1; offset <= 1; offset++) begin
      err_event_t plan[$];
      plan.push_back(event_of(first, 0));
      plan.push_back(event_of(second, offset));
      trial($sformatf("%s with %s %0d cycles later", first.name(), second.name(), offset), plan);
    end
  endtask

  task body();
    own_flip_result_t result;
    err_event_t plan[$];
    int unsigned expected;
    dev = $urandom_range(Devices - 1);
    other = (dev + 1 + $urandom_range(Devices - 2)) % Devices;
    code = owner_of_instance(inst_id_t'(dev));
    local_region = region_t'(100 + 2 * $urandom_range(100));
    claimed = local_region + 10'd1;
    next_set = 8;
    next_read = 0;

    $display("%s: instance %0d, local region %0d, region %0d claimed by instance %0d", name, dev,
             local_region, claimed, other);
    start_edges();
    flip(dev, local_region, code, 1'b0, result);
    flip(other, claimed, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    reg_write(dev, RegIrqEnable, IrqError);

    calibrate(SourceSnpReserved);
    calibrate(SourceRspReserved);
    calibrate(SourceHbmRead);
    calibrate(SourceHbmWrite);
    calibrate(SourceRegionAck);
    calibrate(SourceUnexpGo);
    calibrate(SourceUnexpWback);
    calibrate(SourceUnexpData);
    if (latency_checks != 16)
      fail($sformatf("%0d of 16 recording cycles measured", latency_checks));

    pair(SourceSnpReserved, SourceRegionAck);
    pair(SourceHbmRead, SourceHbmWrite);
    pair(SourceRspReserved, SourceHbmRead);
    pair(SourceHbmWrite, SourceRegionAck);
    pair(SourceSnpReserved, SourceHbmWrite);
    pair(SourceUnexpGo, SourceHbmRead);
    pair(SourceUnexpWback, SourceHbmWrite);
    pair(SourceUnexpData, SourceRegionAck);
    pair(SourceUnexpData, SourceHbmRead);

    plan = '{event_of(SourceHbmRead, 0), event_of(SourceHbmWrite, 0), event_of(SourceRegionAck, 0)};
    trial("hbm read, hbm write and RegionAck together", plan);
    plan = '{
        event_of(SourceRegionAck, 0),
        event_of(SourceHbmWrite, 0),
        event_of(SourceHbmRead, 0),
        event_of(SourceSnpReserved, 0)
    };
    trial("all four causes together", plan);
    plan = '{
        event_of(SourceHbmWrite, 0),
        event_of(SourceRegionAck, 0),
        event_of(SourceHbmRead, 1),
        event_of(SourceSnpReserved, 1)
    };
    trial("hbm write and RegionAck, a cycle before the others", plan);
    plan = '{
        event_of(SourceUnexpGo, 0),
        event_of(SourceUnexpData, 0),
        event_of(SourceHbmRead, 0),
        event_of(SourceHbmWrite, 0),
        event_of(SourceRegionAck, 0)
    };
    trial("unexpected GO and data with hbm read, hbm write and RegionAck", plan);
    plan = '{
        event_of(SourceHbmWrite, 0),
        event_of(SourceRegionAck, 0),
        event_of(SourceUnexpData, 1),
        event_of(SourceSnpReserved, 1)
    };
    trial("hbm write and RegionAck, a cycle before unexpected data", plan);

    // nine pairs at offset 0 and five trials of three to five causes
    expected = 9 + 5;
    $display("%s: %0d trials on their aimed cycle, %0d collisions in one cycle", name,
             trials_on_time, collisions);
    if (collisions != expected)
      fail($sformatf("%0d of %0d collisions reached their cycle", collisions, expected));

    reg_write(dev, RegIrqEnable, '0);
    clear_all(dev);
    flip(dev, local_region, OwnerHome, 1'b0, result);
    flip(other, claimed, OwnerHome, 1'b0, result);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// bursts whose beats meet the SLVERR causes of the regions set up by the test
virtual class chc_err_burst_test extends chc_err_test;

  int dev;
  int other;
  owner_t code;
  region_t home_region;
  region_t foreign;
  region_t refused;
  region_t local_region;
  bit faults[line_t];
  int unsigned mixed_bursts;
  int unsigned cause_count[err_beat_e];
  data_t last_data[$];
  line_t burst_lines[$];

  function new(chc_bhome home, string name);
    super.new(home, name);
  endfunction

  function err_beat_e beat_cause(bit write, bit illegal, line_t line, strb_t strb);
    region_t region = line_region(line);
    bit inside_window = line_in_window(line, home.cfg.hbm_base);
    if (illegal) return BeatIllegal;
    if (inside_window && region == foreign) return BeatForeign;
    if (write && strb == '0) return BeatNoAccess;
    if (inside_window && region == refused) return BeatGoErr;
    if (faults.exists(line)) return BeatHbmRead;
    return BeatOkay;
  endfunction

  static function bit is_error(err_beat_e cause);
    return cause inside {BeatIllegal, BeatForeign, BeatGoErr, BeatHbmRead};
  endfunction

  function axi_ax_t ax_of(axi_id_t id, addr_t addr, int len, int size, int burst, bit lock = 0);
    axi_ax_t ax;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = axi_burst_e'(burst);
    ax.lock = lock;
    ax.cache = 4'b0011;
    ax.prot = 3'b000;
    return ax;
  endfunction

  // beat addresses of a legal burst by the AXI4 rules, all at the start for an illegal one
  function void beat_lines(axi_ax_t ax, bit illegal, output line_t lines[$]);
    longint unsigned bytes = longint'(1) << ax.size;
    longint unsigned start = longint'(ax.addr);
    longint unsigned aligned = start & ~(bytes - 1);
    longint unsigned span = bytes * (longint'(ax.len) + 1);
    longint unsigned low = start & ~(span - 1);
    lines.delete();
    for (int n = 0; n <= int'(ax.len); n++) begin
      longint unsigned a = start;
      if (!illegal) begin
        case (ax.burst)
          2'd0: a = start;
          2'd2: begin
            a = aligned + n * bytes;
            if (a >= low + span) a -= span;
          end
          default: a = n == 0 ? start : aligned + n * bytes;
        endcase
      end
      lines.push_back(line_t'(a >> LineOffsetWidth));
    end
  endfunction

  task start_burst_of(string what, bit write, axi_ax_t ax, bit illegal, strb_t strb[$],
                      output int handle, output bit expected[$]);
    line_t lines[$];
    data_t data[$];
    err_beat_e causes[err_beat_e];
    beat_lines(ax, illegal, lines);
    expected.delete();
    foreach (lines[n]) begin
      err_beat_e cause = beat_cause(write, illegal, lines[n], write ? strb[n] : '1);
      // a later read beat of the line waits for the failed one, then misses without the fault
      if (!write && cause == BeatHbmRead)
        for (int m = 0; m < n; m++) if (lines[m] == lines[n]) cause = BeatOkay;
      expected.push_back(is_error(cause));
      causes[cause] = cause;
      if (cause_count.exists(cause)) cause_count[cause]++;
      else cause_count[cause] = 1;
      data.push_back(random_data());
    end
    if (causes.num() > 1) mixed_bursts++;
    last_data = data;
    burst_lines = lines;
    handle = cluster.start_axi(dev, write, ax, illegal, data, strb, expected);
  endtask

  task check_burst(string what, bit write, int handle, bit expected[$], int limit = 5000);
    bit done;
    realtime accepted;
    axi_resp_e resp[$];
    data_t rdata[$];
    realtime times[$];
    int waited = 0;
    do begin
      cluster.axi_result(handle, done, accepted, resp, rdata, times);
      if (!done) home.wait_cycles(1);
    end while (!done &&
    waited++
    < limit);
    if (!done) begin
      fail($sformatf("%s: burst never completed", what));
      return;
    end
    if (write) begin
      bit any = 0;
      foreach (expected[n]) any |= expected[n];
      if (resp.size() != 1 || resp[0] != (any ? RespSlvErr : RespOkay))
        fail($sformatf("%s: B %s, expected %s", what, resp[0].name(), any ? "SLVERR" : "OKAY"));
    end else begin
      if (resp.size() != expected.size())
        fail($sformatf("%s: %0d R beats for %0d", what, resp.size(), expected.size()));
      foreach (resp[n]) begin
        if (n >= expected.size()) break;
        if (resp[n] != (expected[n] ? RespSlvErr : RespOkay))
          fail($sformatf(
               "%s: R beat %0d %s, expected %s",
               what,
               n,
               resp[n].name(),
               expected[n] ? "SLVERR" : "OKAY"
               ));
        if (resp[n] == RespSlvErr && rdata[n] !== '0)
          fail($sformatf("%s: R beat %0d SLVERR with data", what, n));
      end
    end
  endtask

  task burst(string what, bit write, axi_ax_t ax, bit illegal, strb_t strb[$]);
    int handle;
    bit expected[$];
    start_burst_of(what, write, ax, illegal, strb, handle, expected);
    check_burst(what, write, handle, expected);
  endtask

  function addr_t last_lines(region_t region, int count);
    return region_base(region + 10'd1) - addr_t'(count * 64);
  endfunction

  function void arm_fault(addr_t addr);
    faults[line_of(addr)] = 1;
    home.hbm.fail_next_read(line_of(addr), RespSlvErr);
  endfunction

  // a fault is used once, by the miss that reads its line
  function void fault_used(addr_t addr);
    if (home.hbm.read_faults.exists(line_of(addr)))
      fail($sformatf("hbm fault of line %h never taken", line_of(addr)));
    faults.delete(line_of(addr));
  endfunction

  function bit requested(line_t line);
    for (int i = 0; i < line_requests[dev].size(); i++)
    if (line_requests[dev][i].line == line) return 1;
    for (int i = 0; i < hbm_reads[dev].size(); i++) if (hbm_reads[dev][i].line == line) return 1;
    return 0;
  endfunction

  // a home region, then one foreign (owned by the other instance), one that the home refuses
  // (claimed by the other instance while this one's table still says home) and a local one
  task setup_regions(region_t base);
    own_flip_result_t result;
    dev = $urandom_range(Devices - 1);
    other = (dev + 1 + $urandom_range(Devices - 2)) % Devices;
    code = owner_of_instance(inst_id_t'(dev));
    home_region = base;
    foreign = home_region + 10'd1;
    refused = home_region + 10'd2;
    local_region = home_region + 10'd3;
    $display(
        "%s: instance %0d, regions %0d home, %0d foreign (instance %0d), %0d claimed, %0d local",
        name, dev, home_region, foreign, other, refused, local_region);
    start_edges();
    flip(dev, foreign, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    flip(other, refused, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    flip(dev, local_region, code, 1'b0, result);
    clear_all(dev);
  endtask

  task restore_regions();
    own_flip_result_t result;
    reg_write(dev, RegErrStatus, '1);
    reg_write(dev, RegIrqStatus, '1);
    flip(dev, local_region, OwnerHome, 1'b0, result);
    flip(dev, foreign, OwnerHome, 1'b0, result);
    flip(other, refused, OwnerHome, 1'b0, result);
  endtask

endclass

// beats of one burst, and R and B of different IDs, that meet several SLVERR causes
class chc_test_err_burst_causes extends chc_err_burst_test;

  function new(chc_bhome home);
    super.new(home, "err_burst_causes");
  endfunction

  // R and B held at the port until every burst has its responses, then taken in the same cycles
  task responses_together(string what, axi_ax_t reads[$], axi_ax_t writes[$], output int meets);
    int handles[$];
    bit expected[$][$];
    bit is_write[$];
    realtime error_r[$];
    realtime error_b[$];
    strb_t strb[$];
    meets = 0;
    cluster.set_ready(dev, 0, 0);
    foreach (reads[i]) begin
      int handle;
      bit exp[$];
      start_burst_of(what, 1'b0, reads[i], 1'b0, strb, handle, exp);
      handles.push_back(handle);
      expected.push_back(exp);
      is_write.push_back(0);
    end
    foreach (writes[i]) begin
      int handle;
      bit exp[$];
      strb.delete();
      for (int n = 0; n <= int'(writes[i].len); n++) strb.push_back(random_strb() | 1);
      start_burst_of(what, 1'b1, writes[i], 1'b0, strb, handle, exp);
      handles.push_back(handle);
      expected.push_back(exp);
      is_write.push_back(1);
    end
    home.wait_cycles(400);
    cluster.set_ready(dev, 100, 100);
    foreach (handles[i]) begin
      bit done;
      realtime accepted;
      axi_resp_e resp[$];
      data_t rdata[$];
      realtime times[$];
      check_burst(what, is_write[i], handles[i], expected[i]);
      cluster.axi_result(handles[i], done, accepted, resp, rdata, times);
      foreach (resp[n]) begin
        if (resp[n] != RespSlvErr) continue;
        if (is_write[i]) error_b.push_back(times[n]);
        else error_r.push_back(times[n]);
      end
    end
    foreach (error_r[i]) foreach (error_b[j]) if (error_r[i] == error_b[j]) meets++;
    $display("%s: %s, %0d cycles with SLVERR on R and on B", name, what, meets);
  endtask

  task body();
    own_flip_result_t result;
    logic [ApbDataWidth-1:0] status;
    strb_t strb[$];
    int meets;
    int total_meets = 0;
    int handle;
    bit expected[$];
    int held;
    bit held_expected[$];
    int passing;
    bit passing_expected[$];
    realtime last_busy = -1;
    int polls = 0;
    bit done;
    realtime accepted;
    axi_resp_e resp[$];
    data_t rdata[$];
    realtime times[$];
    addr_t fault_addr;
    line_t untouched;
    axi_ax_t reads[$];
    axi_ax_t writes[$];
    axi_id_t waiting_ids[$] = '{17, 18, 19};
    int waiting[$];
    bit waiting_expected[$][$];
    data_t line_data;

    dev = $urandom_range(Devices - 1);
    other = (dev + 1 + $urandom_range(Devices - 2)) % Devices;
    code = owner_of_instance(inst_id_t'(dev));
    home_region = region_t'(200 + 5 * $urandom_range(100));
    foreign = home_region + 10'd1;
    refused = home_region + 10'd2;
    local_region = home_region + 10'd3;

    $display(
        "%s: instance %0d, regions %0d home, %0d foreign (instance %0d), %0d claimed, %0d local",
        name, dev, home_region, foreign, other, refused, local_region);
    start_edges();
    flip(dev, foreign, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    flip(other, refused, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    flip(dev, local_region, code, 1'b0, result);
    clear_all(dev);
    slow_home(30);

    // GO_ERR alone is answered on the port and records nothing
    strb.delete();
    burst("read into a claimed region", 1'b0, ax_of(1, region_base(refused), 1, 6, 1), 1'b0, strb);
    expect_reg(dev, RegErrStatus, '0, "after GO_ERR");
    expect_reg(dev, RegIrqStatus, '0, "after GO_ERR");

    // reads that cross region boundaries
    burst("read from a home region into a foreign one", 1'b0, ax_of(
          2, last_lines(home_region, 2), 3, 6, 1), 1'b0, strb);
    burst("read from a foreign region into a claimed one", 1'b0, ax_of(
          3, last_lines(foreign, 2), 3, 6, 1), 1'b0, strb);
    fault_addr = region_base(local_region);
    arm_fault(fault_addr);
    burst("read from a claimed region into a failing local line", 1'b0, ax_of(
          4, last_lines(refused, 2), 2, 6, 1), 1'b0, strb);
    fault_used(fault_addr);
    check_errors(dev, ErrHbmRead, CauseHbmRead, fault_addr, "read with GO_ERR and an hbm error");

    // write beats that straddle causes, zero strobes among them
    fault_addr = region_base(local_region) + 64;
    arm_fault(fault_addr);
    strb = '{'0, '1, random_strb() | 1, '1};
    burst("write from a claimed region into local lines", 1'b1, ax_of(
          5, last_lines(refused, 2), 3, 6, 1), 1'b0, strb);
    fault_used(fault_addr);
    strb = '{'1, random_strb() | 1, '0, '0};
    burst("write from a home region into a foreign one", 1'b1, ax_of(
          6, last_lines(home_region, 2), 3, 6, 1), 1'b0, strb);
    strb = '{'0, '0};
    strb.delete();
    burst("home lines of a write answered SLVERR", 1'b0, ax_of(
          6, last_lines(home_region, 2), 1, 6, 1), 1'b0, strb);
    burst("local lines of a write answered SLVERR", 1'b0, ax_of(
          5, region_base(local_region), 0, 6, 1), 1'b0, strb);
    strb = '{'0, '0};
    burst("write without strobes to a claimed region", 1'b1, ax_of(
          7, region_base(refused) + 4096, 1, 6, 1), 1'b0, strb);
    burst("write without strobes to a foreign region", 1'b1, ax_of(
          8, region_base(foreign) + 4096, 1, 6, 1), 1'b0, strb);

    // several beats waiting on one failing miss
    fault_addr = region_base(local_region) + 8192;
    arm_fault(fault_addr);
    home.hbm.read_release[line_of(fault_addr)] = Held;
    strb.delete();
    waiting.delete();
    waiting_expected.delete();
    foreach (waiting_ids[i]) begin
      start_burst_of("read of a failing line", 1'b0, ax_of(waiting_ids[i], fault_addr, 0, 6, 1),
                     1'b0, strb, handle, expected);
      waiting.push_back(handle);
      waiting_expected.push_back(expected);
    end
    strb = '{'1};
    start_burst_of("write to a failing line", 1'b1, ax_of(10, fault_addr, 0, 6, 1), 1'b0, strb,
                   held, held_expected);
    home.wait_cycles(100);
    if (!hbm_read_pending(dev, line_of(fault_addr)))
      fail("reads of a failing line: the hbm read never came");
    foreach (waiting[i]) begin
      cluster.axi_result(waiting[i], done, accepted, resp, rdata, times);
      if (accepted < 0) fail($sformatf("read of a failing line, id %0d not taken", waiting_ids[i]));
    end
    home.hbm.read_release[line_of(fault_addr)] = home.cycle();
    foreach (waiting[i])
      check_burst($sformatf("read of a failing line, id %0d", waiting_ids[i]), 1'b0, waiting[i],
                  waiting_expected[i]);
    check_burst("write to a failing line", 1'b1, held, held_expected);
    home.hbm.read_release.delete(line_of(fault_addr));
    fault_used(fault_addr);

    // a fixed read of one id: beats 1 and 2 follow the failed beat 0 and miss again
    fault_addr = region_base(local_region) + 8192 + 64;
    arm_fault(fault_addr);
    home.hbm.read_release[line_of(fault_addr)] = Held;
    strb.delete();
    start_burst_of("fixed read of a failing line", 1'b0, ax_of(9, fault_addr, 2, 6, 0), 1'b0, strb,
                   handle, expected);
    home.wait_cycles(100);
    home.hbm.read_release[line_of(fault_addr)] = home.cycle();
    check_burst("fixed read of a failing line", 1'b0, handle, expected);
    cluster.axi_result(handle, done, accepted, resp, rdata, times);
    line_data = home.mem_peek(line_of(fault_addr));
    for (int n = 1; n < rdata.size(); n++)
      if (rdata[n] !== line_data)
        fail($sformatf(
             "fixed read of a failing line: R beat %0d data %h, expected %h",
             n,
             rdata[n][63:0],
             line_data[63:0]
             ));
    home.hbm.read_release.delete(line_of(fault_addr));
    fault_used(fault_addr);
    strb.delete();
    burst("fixed read of a claimed line", 1'b0, ax_of(11, region_base(refused) + 8192, 2, 6, 0),
          1'b0, strb);

    // illegal bursts make no access, whatever else their lines would meet
    clear_all(dev);
    fault_addr = region_base(local_region) + 12288;
    arm_fault(fault_addr);
    burst("burst type 3 into a foreign region", 1'b0, ax_of(12, region_base(foreign) + 64, 1, 6, 3),
          1'b1, strb);
    untouched = line_of(region_base(refused) + 12288);
    burst("size 7 read of a claimed line", 1'b0, ax_of(13, {untouched, 6'b0}, 0, 7, 1), 1'b1, strb);
    burst("three-beat wrap of a failing local line", 1'b0, ax_of(14, fault_addr, 2, 6, 2), 1'b1,
          strb);
    strb = '{'0, '0, '0, '0};
    burst("misaligned wrap without strobes to a claimed line", 1'b1, ax_of(
          15, region_base(refused) + 16384 + 1, 3, 2, 2), 1'b1, strb);
    strb = '{'1, '1};
    burst("burst type 3 write to a home line", 1'b1, ax_of(
          16, region_base(home_region) + 16384, 1, 6, 3), 1'b1, strb);
    strb.delete();
    home.wait_cycles(50);
    if (requested(untouched) || requested(line_of(fault_addr)))
      fail("an illegal burst reached the link or hbm");
    if (!home.hbm.read_faults.exists(line_of(fault_addr)))
      fail("an illegal burst took the hbm fault of its line");
    home.hbm.read_faults.delete(line_of(fault_addr));
    faults.delete(line_of(fault_addr));
    check_errors(dev, '0, CauseHbmRead, region_base(local_region), "after illegal bursts only");
    cluster_read_expect(dev, region_base(home_region) + 16384, home.mem_peek(
                        line_of(region_base(home_region) + 16384)), "line of an illegal write");

    // R and B of different IDs, answered SLVERR in the same cycles
    fault_addr = region_base(local_region) + 20480;
    arm_fault(fault_addr);
    reads = '{
        ax_of(20, region_base(refused) + 20480, 1, 6, 1),
        ax_of(21, fault_addr, 0, 6, 1),
        ax_of(22, region_base(foreign) + 20480, 2, 6, 1)
    };
    writes = '{
        ax_of(23, region_base(refused) + 24576, 0, 6, 1),
        ax_of(24, region_base(foreign) + 24576, 1, 6, 1),
        ax_of(25, region_base(refused) + 28672, 0, 6, 1)
    };
    responses_together("errors only", reads, writes, meets);
    total_meets += meets;
    fault_used(fault_addr);
    fault_addr = region_base(local_region) + 32768;
    arm_fault(fault_addr);
    reads = '{
        ax_of(30, region_base(home_region) + 32768, 1, 6, 1),
        ax_of(31, fault_addr, 0, 6, 1),
        ax_of(32, region_base(refused) + 32768, 0, 6, 1)
    };
    writes = '{
        ax_of(33, region_base(home_region) + 36864, 0, 6, 1),
        ax_of(34, region_base(foreign) + 36864, 0, 6, 1),
        ax_of(35, last_lines(refused, 1), 1, 6, 1)
    };
    responses_together("errors and OKAY", reads, writes, meets);
    total_meets += meets;
    fault_used(fault_addr);
    if (total_meets == 0) fail("SLVERR never met on R and B in one cycle");

    // GO_ERR and a failing hbm read that reach the trackers in one cycle, or a few cycles apart
    for (int offset = -2; offset <= 2; offset++) begin
      addr_t step = addr_t'((offset + 2) * 64);
      addr_t refused_addr = region_base(refused) + 49152 + step;
      longint meet;
      int index = -1;
      int waited = 0;
      fault_addr = region_base(local_region) + 49152 + step;
      arm_fault(fault_addr);
      home.hbm.read_release[line_of(fault_addr)] = Held;
      start_burst_of("read of a claimed line", 1'b0, ax_of(50, refused_addr, 0, 6, 1), 1'b0, strb,
                     handle, expected);
      start_burst_of("read of a failing line", 1'b0, ax_of(51, fault_addr, 0, 6, 1), 1'b0, strb,
                     held, held_expected);
      while ((index < 0 || !hbm_read_pending(
          dev, line_of(fault_addr)
      )) &&
      waited++
      < 2000) begin
        home.wait_cycles(1);
        index = -1;
        for (int i = 0; i < home.link[dev].rsp_q.size(); i++)
        if (home.link[dev].rsp_q[i].msg.op == RspGoErr) index = i;
        if (index >= 0) home.link[dev].rsp_q[index].due = Held;
      end
      if (index < 0 || !hbm_read_pending(dev, line_of(fault_addr))) begin
        fail("GO_ERR or the failing hbm read never came");
        break;
      end
      meet = home.cycle() + 20;
      home.link[dev].rsp_q[index].due = meet;
      home.hbm.read_release[line_of(fault_addr)] = meet + offset;
      check_burst("read of a claimed line", 1'b0, handle, expected);
      check_burst("read of a failing line", 1'b0, held, held_expected);
      home.hbm.read_release.delete(line_of(fault_addr));
      fault_used(fault_addr);
    end
    if (go_err_meets[dev] == 0) fail("GO_ERR never met a failing hbm read at the ports");

    // a flip holds an illegal burst that starts in its region, and only that one
    restore_home();
    start_flip(dev, home_region, OwnerHome);
    start_burst_of("illegal read of another region during a flip", 1'b0, ax_of(
                   40, region_base(foreign) + 40960, 1, 6, 3), 1'b1, strb, passing,
                   passing_expected);
    start_burst_of("illegal read of the flipped region", 1'b0, ax_of(
                   41, region_base(home_region) + 40960, 1, 6, 3), 1'b1, strb, held, held_expected);
    do begin
      realtime polled;
      polls++;
      reg_read(dev, RegFlipStatus, status);
      polled = access_time[dev];
      cluster.axi_result(held, done, accepted, resp, rdata, times);
      if (status[0] && accepted >= 0 && accepted < polled - 6.0)
        fail("a burst that starts in the flipped region was taken during the flip");
      if (status[0]) last_busy = polled;
    end while (status[0] && polls < 20000);
    check_burst("illegal read of another region during a flip", 1'b0, passing, passing_expected);
    check_burst("illegal read of the flipped region", 1'b0, held, held_expected);
    cluster.axi_result(passing, done, accepted, resp, rdata, times);
    if (last_busy < 0 || times.size() == 0 || times[$] > last_busy)
      fail("an illegal burst of another region waited for the flip");
    if (status[2:1] != 2'b01) fail($sformatf("flip ended with status %h", status));
    $display("%s: %0d bursts with mixed causes, %0d cycles with SLVERR on R and B, GO_ERR %0d",
             name, mixed_bursts, total_meets, go_errs[dev]);
    $display("%s: %0d cycles with GO_ERR and an hbm read error at the ports", name,
             go_err_meets[dev]);
    foreach (cause_count[c]) $display("%s: %0d beats %s", name, cause_count[c], c.name());
    if (mixed_bursts < 6) fail($sformatf("only %0d bursts with mixed causes", mixed_bursts));
    if (go_errs[dev] == 0) fail("no GO_ERR reached the instance");
    for (int c = BeatOkay; c <= BeatHbmRead; c++)
      if (!cause_count.exists(err_beat_e'(c)))
        fail($sformatf("no beat of kind %s", err_beat_e'(c)));

    reg_write(dev, RegErrStatus, '1);
    reg_write(dev, RegIrqStatus, '1);
    flip(dev, local_region, OwnerHome, 1'b0, result);
    flip(dev, foreign, OwnerHome, 1'b0, result);
    flip(other, refused, OwnerHome, 1'b0, result);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// register accesses that meet a running flip, a pending error or the end of a flip
class chc_test_err_apb_flip extends chc_err_test;

  int dev;
  int unsigned refusals_while_busy;

  function new(chc_bhome home);
    super.new(home, "err_apb_flip");
  endfunction

  // one transfer whose setup phase follows the falling edge of the given home cycle
  task apb_at(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] wdata, longint setup,
              output bit slverr, output bit irq_setup, output bit irq_access, output bit irq_after);
    virtual chc_link_if vif = home.vif[dev];
    while (home.apb_busy[dev]) @(posedge vif.clk_i);
    home.apb_busy[dev] = 1;
    @(negedge vif.clk_i);
    while (home.cycle() < setup) @(negedge vif.clk_i);
    if (home.cycle() != setup) fail($sformatf("setup phase aimed at cycle %0d came late", setup));
    vif.apb_psel = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b1;
    vif.apb_paddr = addr;
    vif.apb_pwdata = wdata;
    vif.apb_pstrb = 4'hf;
    irq_setup = vif.irq === 1'b1;
    @(negedge vif.clk_i);
    vif.apb_penable = 1'b1;
    irq_access = vif.irq === 1'b1;
    @(posedge vif.clk_i);
    if (vif.apb_pready !== 1'b1) fail("wait state in an aimed transfer");
    slverr = vif.apb_pslverr === 1'b1;
    @(negedge vif.clk_i);
    irq_after = vif.irq === 1'b1;
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    home.apb_busy[dev] = 0;
  endtask

  task refused_while_busy(bit write, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] wdata,
                          logic [3:0] strb, string what);
    logic [ApbDataWidth-1:0] status;
    expect_refused(dev, write, addr, wdata, strb, what);
    reg_read(dev, RegFlipStatus, status);
    if (status[0]) refusals_while_busy++;
  endtask

  task body();
    region_t region = region_t'(400 + $urandom_range(100));
    region_t claimed = region + 10'd50;
    int other;
    owner_t code;
    own_flip_result_t result;
    logic [ApbDataWidth-1:0] status;
    logic [ApbDataWidth-1:0] ctrl;
    logic [ApbDataWidth-1:0] start_word;
    bit read_done = 0;
    longint duration[2];
    int start_meets = 0;
    int clear_meets = 0;
    int starts_refused = 0;
    int starts_taken = 0;

    dev = $urandom_range(Devices - 1);
    other = (dev + 1 + $urandom_range(Devices - 2)) % Devices;
    code = owner_of_instance(inst_id_t'(dev));
    start_word = FlipStart | 32'(region);
    $display("%s: instance %0d, region %0d, region %0d claimed by instance %0d", name, dev, region,
             claimed, other);
    start_edges();
    while (home.vif[dev].link_active !== 1'b1) home.wait_cycles(1);
    clear_all(dev);

    // a flip held in its drain step by a slow read of another region
    slow_home(250);
    fork
      begin
        data_t data;
        cluster_read(dev, host_line(50000), data);
        read_done = 1;
      end
    join_none
    home.wait_cycles(20);
    start_flip(dev, region, OwnerHome);
    refused_while_busy(1'b0, 12'h01C, '0, 4'h0, "unmapped read during a flip");
    refused_while_busy(1'b1, 12'h01D, '1, 4'hf, "misaligned unmapped write during a flip");
    refused_while_busy(1'b1, 12'h42E, '1, 4'hf, "unmapped write at a misaligned offset");
    refused_while_busy(1'b1, RegFlipCtrl + 12'h3, FlipStart | 32'h0005_0000 | 32'(region + 10'd1),
                       4'hf, "misaligned start during a flip");
    expect_reg(dev, RegFlipCtrl, 32'(region), "FLIP_CTRL after a refused start");
    refused_while_busy(1'b1, RegFlipCtrl, FlipStart | 32'h0002_0000 | 32'(region + 10'd2), 4'hf,
                       "start during a flip with owner 2");
    expect_reg(dev, RegFlipCtrl, 32'(region), "FLIP_CTRL after a start with two faults");
    reg_write(dev, RegFlipCtrl + 12'h1, 32'h0001_0000 | 32'(region + 10'd3), 4'b0111);
    expect_reg(dev, RegFlipCtrl, 32'h0001_0000 | 32'(region + 10'd3),
               "FLIP_CTRL written during a flip");
    refused_while_busy(1'b1, RegFlipCtrl, FlipStart, 4'b1000, "start by byte 3 with owner 1 held");
    expect_reg(dev, RegFlipCtrl, 32'h0001_0000 | 32'(region + 10'd3), "FLIP_CTRL after byte 3");
    reg_write(dev, RegFlipStatus + 12'h2, '1);
    reg_read(dev, RegFlipStatus, status);
    if (status[0] !== 1'b1 || status[6:4] != 3'd2)
      fail($sformatf("flip left its drain step during the refusals (status %h)", status));
    expect_reg(dev, RegErrStatus, '0, "refusals during a flip");
    expect_reg(dev, RegIrqStatus, '0, "refusals during a flip");
    if (refusals_while_busy != 6)
      fail($sformatf("%0d of 6 refusals met the running flip", refusals_while_busy));
    restore_home();
    while (!read_done) home.wait_cycles(1);
    wait_flip(dev, status);
    if (status[2:1] != 2'b01) fail($sformatf("flip ended with status %h", status));
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart, 4'b1000, "start with owner 1 held");
    expect_reg(dev, RegFlipStatus, status, "FLIP_STATUS after a refused start");
    reg_write(dev, RegFlipCtrl, 32'(region));

    // a refused claim while a protocol error is pending
    flip(other, claimed, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    clear_all(dev);
    reg_write(dev, RegIrqEnable, IrqError);
    begin
      rsp_msg_t msg;
      msg.op = rsp_op_e'(3'd6);
      msg.grant = GrantS;
      msg.err = 1'b0;
      msg.tag = 6'($urandom);
      void'(home.link[dev].queue_rsp(msg, '0, 1'b0, home.cycle()));
    end
    home.wait_cycles(int'(home.cfg.latency_out()) + 20);
    check_errors(dev, ErrProtocol | ErrReservedOp, CauseProtocol, '0, "reserved RSP opcode");
    start_flip(dev, claimed, code);
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart | (32'(code) << 16) | 32'(claimed), 4'hf,
                   "second start with an error pending");
    expect_reg(dev, RegErrStatus, ErrProtocol | ErrReservedOp, "PSLVERR with an error pending");
    wait_flip(dev, status);
    if (status[2:1] != 2'b10) fail($sformatf("claim ended with status %h, expected ERROR", status));
    check_errors(dev, ErrProtocol | ErrReservedOp | ErrRegionAck, CauseProtocol, '0,
                 "refused claim after a protocol error");
    expect_reg(dev, RegIrqStatus, IrqError | IrqFlipDone, "refused claim after a protocol error");
    reg_write(dev, RegIrqStatus, '1);
    reg_write(dev, RegErrStatus, ErrProtocol);
    home.wait_cycles(3);
    if (home.vif[dev].irq !== 1'b0) fail("irq_o high after the clear");
    flip(dev, claimed, code, 1'b1, result);
    check_errors(dev, ErrReservedOp | ErrRegionAck, CauseProtocol, '0,
                 "second refused claim with REGION_ACK set");
    expect_reg(dev, RegIrqStatus, IrqError | IrqFlipDone, "second refused claim");
    home.wait_cycles(3);
    if (home.vif[dev].irq !== 1'b1) fail("irq_o low after an error whose status bit was set");
    clear_all(dev);
    flip(dev, claimed, code, 1'b1, result);
    check_errors(dev, ErrRegionAck, CauseRegionAck, region_base(claimed), "refused claim alone");
    reg_write(dev, RegIrqEnable, '0);
    clear_all(dev);

    // the length of a flip of an idle region, from its setup phase to irq_o
    reg_write(dev, RegIrqEnable, IrqFlipDone);
    for (int round = 0; round < 2; round++) begin
      bit slverr;
      bit irq_setup;
      bit irq_access;
      bit irq_after;
      longint setup = home.cycle() + 4;
      apb_at(RegFlipCtrl, start_word, setup, slverr, irq_setup, irq_access, irq_after);
      if (slverr) fail("flip start refused");
      wait_flip(dev, status);
      duration[round] = rise_after(dev, setup) - setup;
      reg_write(dev, RegIrqStatus, '1);
      home.wait_cycles(3);
    end
    $display("%s: a flip of an idle region raises irq_o %0d and %0d cycles after its setup phase",
             name, duration[0], duration[1]);
    if (duration[0] != duration[1] || duration[0] <= 0)
      fail($sformatf("flip lengths %0d and %0d", duration[0], duration[1]));

    // a start whose setup phase meets the end of the running flip
    for (int offset = -3; offset <= 2; offset++) begin
      bit slverr;
      bit irq_setup;
      bit irq_access;
      bit irq_after;
      longint setup = home.cycle() + 4;
      apb_at(RegFlipCtrl, start_word, setup, slverr, irq_setup, irq_access, irq_after);
      if (slverr) fail("first start refused");
      apb_at(RegFlipCtrl, start_word, setup + duration[0] + offset, slverr, irq_setup, irq_access,
             irq_after);
      if (slverr != !irq_setup)
        fail($sformatf(
             "start %0d cycles from the end of a flip: PSLVERR %0d with BUSY %0d",
             offset,
             slverr,
             !irq_setup
             ));
      if (irq_setup && rise_after(dev, setup) == setup + duration[0] + offset) start_meets++;
      if (!irq_setup && rise_after(dev, setup) == setup + duration[0] + offset + 1) start_meets++;
      if (slverr) starts_refused++;
      else starts_taken++;
      wait_flip(dev, status);
      if (status[2:1] != 2'b01) fail($sformatf("flip ended with status %h", status));
      reg_write(dev, RegIrqStatus, '1);
      home.wait_cycles(3);
    end

    // a clear of FLIP_DONE whose access phase meets the end of the flip
    for (int offset = -3; offset <= 2; offset++) begin
      bit slverr;
      bit irq_setup;
      bit irq_access;
      bit irq_after;
      longint setup = home.cycle() + 4;
      logic [ApbDataWidth-1:0] irq_status;
      apb_at(RegFlipCtrl, start_word, setup, slverr, irq_setup, irq_access, irq_after);
      if (slverr) fail("flip start refused");
      apb_at(RegIrqStatus, IrqFlipDone, setup + duration[0] + offset - 1, slverr, irq_setup,
             irq_access, irq_after);
      if (slverr) fail("IRQ_STATUS write refused");
      wait_flip(dev, status);
      reg_read(dev, RegIrqStatus, irq_status);
      if (irq_status[0] !== !irq_access)
        fail($sformatf(
             "clear %0d cycles from a flip end: FLIP_DONE %0d, irq_o %0d in the access phase",
             offset,
             irq_status[0],
             irq_access
             ));
      if (!irq_access && irq_after) clear_meets++;
      reg_write(dev, RegIrqStatus, '1);
      home.wait_cycles(3);
    end
    $display(
        "%s: starts refused %0d taken %0d, %0d starts and %0d clears in the cycle a flip ended",
        name, starts_refused, starts_taken, start_meets, clear_meets);
    if (start_meets != 2) fail($sformatf("%0d of 2 starts met the end of a flip", start_meets));
    if (clear_meets != 1) fail($sformatf("%0d of 1 clears met the end of a flip", clear_meets));

    reg_write(dev, RegIrqEnable, '0);
    clear_all(dev);
    flip(other, claimed, OwnerHome, 1'b0, result);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// ERR_ADDR of each cause: the line of an hbm error, the region of a refused RegionAck, zero for a
// protocol error, and no change while an earlier error is held
class chc_test_err_addr extends chc_err_burst_test;

  int unsigned checked;

  function new(chc_bhome home);
    super.new(home, "err_addr");
  endfunction

  task wait_recorded(string what);
    int waited = 0;
    logic [ApbDataWidth-1:0] status;
    do begin
      home.wait_cycles(4);
      reg_read(dev, RegIrqStatus, status);
    end while (!status[1] &&
    waited++
    < 500);
    if (!status[1]) fail($sformatf("%s: no error recorded", what));
  endtask

  task expect_first(logic [ApbDataWidth-1:0] status, int cause, addr_t addr, string what);
    check_errors(dev, status, cause, addr, what);
    checked++;
  endtask

  // one narrow or unaligned access whose miss fails at hbm
  task hbm_read_error(string what, bit write, axi_ax_t ax, addr_t failing);
    strb_t strb[$];
    arm_fault(failing);
    if (write) for (int n = 0; n <= int'(ax.len); n++) strb.push_back(random_strb() | 1);
    burst(what, write, ax, 1'b0, strb);
    fault_used(failing);
    wait_recorded(what);
  endtask

  task protocol_error(int kind);
    rsp_msg_t msg;
    msg.grant = GrantS;
    msg.err   = 1'b0;
    msg.tag   = 6'($urandom);
    case (kind)
      0: begin
        msg.op = rsp_op_e'(3'(4 + $urandom_range(3)));
        place_rsp(dev, msg, home.cycle() + 2, 1'b0);
      end
      1: begin
        snp_msg_t snp;
        snp.op   = snp_op_e'(2'd3);
        snp.addr = line_of(region_base(home_region) + 64);
        snp.tag  = home.link[dev].alloc_tag();
        home.link[dev].queue_snp(snp, home.cycle());
      end
      2: begin
        msg.op  = RspRegionAck;
        msg.err = 1'($urandom);
        place_rsp(dev, msg, home.cycle() + 2, 1'b0);
      end
      3: begin
        msg.op  = RspGo;
        msg.tag = 6'(free_tag(dev, 1'b0));
        place_rsp(dev, msg, home.cycle() + 2, 1'b1);
      end
      4: begin
        msg.op  = RspWbAck;
        msg.tag = 6'(free_tag(dev, 1'b1));
        place_rsp(dev, msg, home.cycle() + 2, 1'b1);
      end
      default: begin
        dat_msg_t beat;
        beat.tag  = 6'(free_tag(dev, 1'b0));
        beat.data = random_data();
        place_fdat(dev, beat, home.cycle() + 2);
      end
    endcase
    wait_recorded($sformatf("protocol error %0d", kind));
  endtask

  task body();
    own_flip_result_t result;
    logic [ApbDataWidth-1:0] status;
    region_t high;
    addr_t failing;
    addr_t written[$];
    line_t lost[$];
    int index = 0;

    setup_regions(region_t'(100 + 5 * $urandom_range(100)));
    $display("%s: window base %h", name, home.cfg.hbm_base);

    // hbm read errors: a byte read, a burst that crosses into the failing line, a partial write
    failing = region_addr(local_region, 100);
    hbm_read_error("byte read at offset 43", 1'b0, ax_of(1, failing + 43, 0, 0, 1), failing);
    expect_first(ErrHbmRead, CauseHbmRead, failing, "byte read at offset 43");
    clear_all(dev);
    failing = region_addr(local_region, 201);
    hbm_read_error("incr burst into the failing line", 1'b0, ax_of(2, failing - 64 + 48, 7, 4, 1),
                   failing);
    expect_first(ErrHbmRead, CauseHbmRead, failing, "incr burst into the failing line");
    clear_all(dev);
    failing = region_addr(local_region, 302);
    hbm_read_error("write of the last byte", 1'b1, ax_of(3, failing + 63, 0, 0, 1), failing);
    expect_first(ErrHbmRead, CauseHbmRead, failing, "write of the last byte");

    // a protocol error after each of them loads zero
    for (int kind = 0; kind < 6; kind++) begin
      clear_all(dev);
      failing = region_addr(local_region, 400 + kind);
      hbm_read_error("read before a protocol error", 1'b0, ax_of(4, failing + 8, 0, 3, 1), failing);
      clear_all(dev);
      protocol_error(kind);
      reg_read(dev, RegErrStatus, status);
      if (status[3:0] != 4'b0001)
        fail($sformatf("protocol error %0d: ERR_STATUS %h", kind, status));
      expect_reg(dev, RegErrFirst, CauseProtocol, $sformatf("protocol error %0d", kind));
      expect_reg(dev, RegErrAddrLo, '0, $sformatf("protocol error %0d", kind));
      expect_reg(dev, RegErrAddrHi, '0, $sformatf("protocol error %0d", kind));
      checked++;
    end

    // with PROTOCOL still set, an hbm error is not first and leaves the address at zero
    reg_write(dev, RegErrStatus, 32'h0000_1f00);
    failing = region_addr(local_region, 500);
    hbm_read_error("read while a protocol error is held", 1'b0, ax_of(5, failing, 0, 6, 1),
                   failing);
    reg_read(dev, RegErrStatus, status);
    if (status[3:0] != 4'b0011) fail($sformatf("two held errors: ERR_STATUS %h", status));
    expect_reg(dev, RegErrFirst, CauseProtocol, "hbm error behind a protocol error");
    expect_reg(dev, RegErrAddrLo, '0, "hbm error behind a protocol error");
    expect_reg(dev, RegErrAddrHi, '0, "hbm error behind a protocol error");
    checked++;

    // an hbm write error: dirty local lines written back by a flip to the same owner
    clear_all(dev);
    for (int w = 0; w < 3; w++) begin
      addr_t addr = region_addr(local_region, 600 + 7 * w) + addr_t'($urandom_range(63));
      cluster_write(dev, addr, random_data(), random_strb() | 1);
      written.push_back({line_of(addr), 6'b0});
    end
    home.hbm.fail_next_write(line_of(written[1]), RespDecErr);
    flip(dev, local_region, code, 1'b0, result);
    if (home.hbm.write_faults.exists(line_of(written[1])))
      fail("the flip never wrote the failing line");
    lost.push_back(line_of(written[1]));
    home.lines_lost(dev, lost);
    expect_first(ErrHbmWrite, CauseHbmWrite, written[1], "hbm write error in a flip");
    if (result.count[15:0] != 16'd3)
      fail($sformatf("flip wrote back %0d lines, expected 3", result.count[15:0]));

    // a refused claim of a region with all index bits set
    clear_all(dev);
    high = 10'h3ff - 10'($urandom_range(3));
    flip(other, high, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    flip(dev, high, code, 1'b1, result);
    expect_first(ErrRegionAck, CauseRegionAck, region_base(high), "refused claim");
    expect_reg(dev, RegIrqStatus, IrqError | IrqFlipDone, "refused claim");
    flip(other, high, OwnerHome, 1'b0, result);

    $display("%s: %0d first-error addresses checked", name, checked);
    if (checked != 12) fail($sformatf("%0d of 12 address checks ran", checked));
    restore_regions();
    wait_quiet();
    home.print_stats();
  endtask

endclass

// exclusive reads and writes meet every SLVERR cause and are answered as normal accesses
class chc_test_err_exclusive extends chc_err_burst_test;

  int unsigned exclusive_beats;

  function new(chc_bhome home);
    super.new(home, "err_exclusive");
  endfunction

  // an exclusive write whose OKAY beats must then read back merged into the lines as they were
  task write_and_check(string what, axi_ax_t ax, bit illegal, strb_t strb[$]);
    data_t previous[line_t];
    bit expected_err[$];
    line_t lines[$];
    data_t expected[line_t];
    line_t used[$];
    int handle;
    beat_lines(ax, illegal, lines);

    // a failing line stays out of the cache, so its value is taken from hbm
    foreach (lines[n]) begin
      if (previous.exists(lines[n])) continue;
      if (faults.exists(lines[n])) begin
        previous[lines[n]] = home.mem_peek(lines[n]);
      end else if (beat_cause(1'b0, 1'b0, lines[n], '1) == BeatOkay) begin
        data_t value;
        cluster_read(dev, {lines[n], 6'b0}, value);
        previous[lines[n]] = value;
      end
    end
    start_burst_of(what, 1'b1, ax, illegal, strb, handle, expected_err);
    check_burst(what, 1'b1, handle, expected_err);
    exclusive_beats += expected_err.size();
    foreach (previous[line]) expected[line] = previous[line];
    foreach (burst_lines[n])
      if (!expected_err[n] && expected.exists(burst_lines[n]))
        expected[burst_lines[n]] = chc_merge(expected[burst_lines[n]], last_data[n], strb[n]);
    foreach (faults[line]) if (expected.exists(line)) used.push_back(line);
    foreach (used[i]) fault_used({used[i], 6'b0});
    foreach (expected[line])
      cluster_read_expect(dev, {line, 6'b0}, expected[line], {what, ", read back"});
  endtask

  task read_check(string what, axi_ax_t ax, bit illegal);
    strb_t none[$];
    burst(what, 1'b0, ax, illegal, none);
    exclusive_beats += int'(ax.len) + 1;
  endtask

  task body();
    strb_t strb[$];
    addr_t fault_addr;
    logic [ApbDataWidth-1:0] status;
    int rises;

    setup_regions(region_t'(600 + 5 * $urandom_range(60)));
    reg_write(dev, RegIrqEnable, IrqError);
    rises = irq_rises[dev].size();

    // clean exclusive accesses, a pair on one line and a narrow pair as software issues them
    read_check("exclusive read of a home line", ax_of(1, region_base(home_region), 0, 6, 1, 1),
               1'b0);
    strb = '{'1};
    write_and_check("exclusive write of the same home line", ax_of(
                    1, region_base(home_region), 0, 6, 1, 1), 1'b0, strb);
    read_check("exclusive read of a local line", ax_of(2, region_base(local_region), 1, 6, 1, 1),
               1'b0);
    strb = '{random_strb(), '1};
    write_and_check("exclusive write of local lines", ax_of(2, region_base(local_region), 1, 6, 1, 1
                    ), 1'b0, strb);
    read_check("narrow exclusive read", ax_of(3, region_base(home_region) + 4096 + 8, 0, 2, 1, 1),
               1'b0);
    strb = '{64'h0000_0000_0000_0f00};
    write_and_check("narrow exclusive write", ax_of(
                    3, region_base(home_region) + 4096 + 8, 0, 2, 1, 1), 1'b0, strb);

    // illegal, foreign and GO_ERR beats, alone and beside OKAY beats
    read_check("exclusive burst of type 3", ax_of(4, region_base(home_region) + 8192, 1, 6, 3, 1),
               1'b1);
    strb = '{'1, '1};
    write_and_check("exclusive write burst of type 3", ax_of(
                    4, region_base(home_region) + 8192, 1, 6, 3, 1), 1'b1, strb);
    read_check("exclusive wrap of three beats", ax_of(
               5, region_base(local_region) + 8192, 2, 6, 2, 1), 1'b1);
    read_check("exclusive read of a foreign line", ax_of(6, region_base(foreign), 0, 6, 1, 1),
               1'b0);
    strb = '{'1};
    write_and_check("exclusive write of a foreign line", ax_of(6, region_base(foreign), 0, 6, 1, 1),
                    1'b0, strb);
    read_check("exclusive read answered GO_ERR", ax_of(7, region_base(refused), 0, 6, 1, 1), 1'b0);
    write_and_check("exclusive write answered GO_ERR", ax_of(7, region_base(refused), 0, 6, 1, 1),
                    1'b0, strb);
    read_check("exclusive read from a home region into a foreign one", ax_of(
               8, last_lines(home_region, 2), 3, 6, 1, 1), 1'b0);
    strb = '{'1, random_strb(), '1, '1};
    write_and_check("exclusive write from a claimed region into a local one", ax_of(
                    9, last_lines(refused, 2), 3, 6, 1, 1), 1'b0, strb);

    // none of these records an error
    expect_reg(dev, RegErrStatus, '0, "exclusive accesses without an hbm error");
    expect_reg(dev, RegIrqStatus, '0, "exclusive accesses without an hbm error");
    if (irq_rises[dev].size() != rises) fail("irq_o rose without an error");

    // hbm read errors
    fault_addr = region_base(local_region) + 16384;
    arm_fault(fault_addr);
    read_check("exclusive read of a failing local line", ax_of(10, fault_addr, 0, 6, 1, 1), 1'b0);
    fault_used(fault_addr);
    fault_addr = region_base(local_region) + 20480 + 64;
    arm_fault(fault_addr);
    strb = '{'1, '1, random_strb()};
    write_and_check("exclusive write across a failing local line", ax_of(
                    11, fault_addr - 64, 2, 6, 1, 1), 1'b0, strb);
    reg_read(dev, RegErrStatus, status);
    if (status != ErrHbmRead) fail($sformatf("ERR_STATUS %h after two hbm read errors", status));

    $display("%s: %0d exclusive beats of %0d kinds, GO_ERR %0d", name, exclusive_beats,
             cause_count.num(), go_errs[dev]);
    for (int c = BeatOkay; c <= BeatHbmRead; c++)
      if (c != BeatNoAccess && !cause_count.exists(err_beat_e'(c)))
        fail($sformatf("no exclusive beat of kind %s", err_beat_e'(c)));
    reg_write(dev, RegIrqEnable, '0);
    restore_regions();
    wait_quiet();
    home.print_stats();
  endtask

endclass

// write bursts answered SLVERR on B, whose OKAY beats are written and whose SLVERR beats write
// nothing, and failures on the cluster port and on APB that record no error
class chc_test_err_write_beats extends chc_err_burst_test;

  int unsigned okay_beats_read;
  int unsigned failed_beats_read;

  function new(chc_bhome home);
    super.new(home, "err_write_beats");
  endfunction

  // the value of a line before a burst, from the instance itself or, for a line that it must not
  // reach, from the owner of the region
  task value_of(line_t line, int reader, output data_t value);
    if (faults.exists(line)) value = home.mem_peek(line);
    else cluster_read(reader, {line, 6'b0}, value);
  endtask

  function int reader_of(line_t line);
    region_t region = line_region(line);
    if (line_in_window(line, home.cfg.hbm_base) && (region == foreign || region == refused))
      return other;
    return dev;
  endfunction

  task write_burst(string what, axi_ax_t ax, strb_t strb[$]);
    data_t previous[line_t];
    data_t expected[line_t];
    bit expected_err[$];
    line_t lines[$];
    line_t used[$];
    int handle;
    bit any = 0;
    beat_lines(ax, 1'b0, lines);
    foreach (lines[n]) begin
      data_t value;
      if (previous.exists(lines[n])) continue;
      value_of(lines[n], reader_of(lines[n]), value);
      previous[lines[n]] = value;
    end
    start_burst_of(what, 1'b1, ax, 1'b0, strb, handle, expected_err);
    check_burst(what, 1'b1, handle, expected_err);
    foreach (expected_err[n]) any |= expected_err[n];
    if (!any) fail($sformatf("%s: no beat meets an error", what));
    foreach (previous[line]) expected[line] = previous[line];
    foreach (burst_lines[n]) begin
      if (expected_err[n]) failed_beats_read++;
      else begin
        okay_beats_read++;
        expected[burst_lines[n]] = chc_merge(expected[burst_lines[n]], last_data[n], strb[n]);
      end
    end
    foreach (faults[line]) if (expected.exists(line)) used.push_back(line);
    foreach (used[i]) fault_used({used[i], 6'b0});
    foreach (expected[line])
      cluster_read_expect(reader_of(line), {line, 6'b0}, expected[line], {what, ", read back"});
  endtask

  task body();
    strb_t strb[$];
    addr_t fault_addr;
    logic [ApbDataWidth-1:0] status;
    int rises;
    int handle;
    bit expected[$];
    own_flip_result_t result;

    setup_regions(region_t'(300 + 5 * $urandom_range(60)));

    // the other instance owns the foreign and the claimed region, so it reads their lines
    flip(other, foreign, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    reg_write(dev, RegIrqEnable, IrqError | IrqFlipDone);
    reg_write(dev, RegIrqStatus, '1);
    home.wait_cycles(3);
    rises = irq_rises[dev].size();

    // failures that record nothing: foreign and GO_ERR beats, illegal bursts and PSLVERR
    strb  = '{'1, random_strb(), '1, random_strb()};
    write_burst("write from a home region into a foreign one", ax_of(
                1, last_lines(home_region, 2), 3, 6, 1), strb);
    strb = '{random_strb(), '1, '1, '1};
    write_burst("write from a claimed region into a local one", ax_of(
                2, last_lines(refused, 1), 2, 6, 1), strb);
    strb = '{'1, '1};
    start_burst_of("illegal write", 1'b1, ax_of(3, region_base(home_region) + 4096, 1, 6, 3), 1'b1,
                   strb, handle, expected);
    check_burst("illegal write", 1'b1, handle, expected);
    expect_refused(dev, 1'b0, 12'h0FC, '0, 4'h0, "unmapped read");
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart | 32'h0002_0000 | 32'(home_region), 4'hf,
                   "start with owner 2");
    expect_reg(dev, RegErrStatus, '0, "failures that record nothing");
    expect_reg(dev, RegIrqStatus, '0, "failures that record nothing");
    if (irq_rises[dev].size() != rises) fail("irq_o rose for a failure that records nothing");

    // hbm read errors on one line of a burst
    fault_addr = region_base(local_region) + 8192 + 64;
    arm_fault(fault_addr);
    strb = '{random_strb(), '1, random_strb() | 1};
    write_burst("write across a failing local line", ax_of(4, fault_addr - 64, 2, 6, 1), strb);
    reg_read(dev, RegErrStatus, status);
    if (status != ErrHbmRead) fail($sformatf("ERR_STATUS %h after one hbm read error", status));

    // three beats of a fixed burst join one failing miss, then a read sees the line as before
    fault_addr = region_base(local_region) + 12288;
    arm_fault(fault_addr);
    strb = '{random_strb() | 1, '1, random_strb() | 1};
    write_burst("fixed write of a failing line", ax_of(5, fault_addr, 2, 6, 0), strb);

    // a wrap that crosses from OKAY beats into a failing line within one burst
    fault_addr = region_base(local_region) + 16384 + 64;
    arm_fault(fault_addr);
    strb = '{'1, '1, '1, '1, random_strb(), random_strb(), random_strb(), random_strb()};
    write_burst("wrap of eight 16-byte beats over a failing line", ax_of(6, fault_addr + 16, 7, 4, 2
                ), strb);

    $display("%s: %0d OKAY beats and %0d SLVERR beats read back", name, okay_beats_read,
             failed_beats_read);
    if (okay_beats_read < 8 || failed_beats_read < 8)
      fail($sformatf(
           "only %0d OKAY and %0d SLVERR beats read back", okay_beats_read, failed_beats_read));
    reg_write(dev, RegIrqEnable, '0);
    flip(other, foreign, OwnerHome, 1'b0, result);
    restore_regions();
    wait_quiet();
    home.print_stats();
  endtask

endclass

// FLIP_COUNT counts a line whose hbm write fails in the walk, and not a line of the region that
// another miss evicts as its victim during the flip
class chc_test_err_flip_count extends chc_err_test;

  localparam int Victims = 2;

  function new(chc_bhome home);
    super.new(home, "err_flip_count");
  endfunction

  // lines of one bank and set, 64 KiB apart
  function addr_t set_alias(addr_t first, int index);
    return first + addr_t'(index) * Banks * `CHC_SETS * 64;
  endfunction

  task body();
    int dev = $urandom_range(Devices - 1);
    owner_t code = owner_of_instance(inst_id_t'(dev));
    region_t region = region_t'(700 + $urandom_range(200));
    int set_index = $urandom_range(Banks * `CHC_SETS - 1);
    int dirty = 4 + $urandom_range(4);
    int clean = 3 + $urandom_range(4);
    addr_t full_set[$];
    line_t set_lines[line_t];
    addr_t failing;
    line_t lost[$];
    own_flip_result_t result;
    logic [ApbDataWidth-1:0] status;
    int evicted = 0;
    int waited = 0;
    bit read_done = 0;
    int misses_done = 0;
    int expected_written;

    $display("%s: instance %0d, region %0d, set %0d, %0d dirty and %0d clean lines elsewhere",
             name, dev, region, set_index, dirty, clean);
    start_edges();
    flip(dev, region, code, 1'b0, result);
    clear_all(dev);

    // one set filled with dirty lines of the region, and dirty and clean lines in other sets
    for (int w = 0; w < Ways; w++) begin
      full_set.push_back(set_alias(region_addr(region, set_index), w));
      set_lines[line_of(full_set[w])] = 1;
    end
    foreach (full_set[w]) cluster_write(dev, full_set[w], random_data(), '1);
    for (int i = 0; i < dirty; i++) begin
      addr_t addr = region_addr(region, (set_index + 1 + i) % (Banks * `CHC_SETS));
      cluster_write(dev, addr, random_data(), random_strb() | 1);
      if (i == 1) failing = addr;
    end
    for (int i = 0; i < clean; i++) begin
      data_t data;
      cluster_read(dev, region_addr(region, (set_index + 1 + dirty + i) % (Banks * `CHC_SETS)),
                   data);
    end
    home.hbm.fail_next_write(line_of(failing), RespSlvErr);

    // a slow read of a home line holds the flip in its drain step
    slow_home(250);
    fork
      begin
        data_t data;
        cluster_read(dev, host_line(70000), data);
        read_done = 1;
      end
    join_none
    home.wait_cycles(20);
    start_flip(dev, region, OwnerHome);

    // misses of home lines on the full set evict lines of the region meanwhile
    for (int v = 0; v < Victims; v++) begin
      automatic addr_t addr = set_alias(host_line(set_index), 40 + v);
      fork
        begin
          cluster_write(dev, addr, random_data(), '1);
          misses_done++;
        end
      join_none
    end
    while (evicted < Victims &&
    waited++
    < 400) begin
      @(posedge home.vif[0].clk_i);
      if (home.hbm_vif.aw_valid[dev] === 1'b1 && home.hbm_vif.aw_ready[dev] === 1'b1 &&
          set_lines.exists(
              line_of(home.hbm_vif.aw[dev].addr)
          )) begin
        evicted++;
      end
    end
    reg_read(dev, RegFlipStatus, status);
    $display("%s: %0d lines of the full set evicted by misses, flip status %h", name, evicted,
             status);
    if (evicted != Victims) fail($sformatf("%0d of %0d victims written back", evicted, Victims));
    if (!status[0] || status[6:4] != 3'd2)
      fail($sformatf("the victims left after the drain step (status %h)", status));

    restore_home();
    wait_flip(dev, status);
    if (status[2:1] != 2'b01) fail($sformatf("flip ended with status %h", status));
    else home.instance_owner_changed(dev, region, OwnerHome);
    reg_read(dev, RegFlipCount, result.count);
    if (home.hbm.write_faults.exists(line_of(failing)))
      fail("the walk never wrote the failing line");
    lost.push_back(line_of(failing));
    home.lines_lost(dev, lost);
    expected_written = Ways - Victims + dirty;
    $display("%s: FLIP_COUNT %h, expected %0d written back and %0d invalidated", name,
             result.count, expected_written, clean);
    if (result.count[15:0] != 16'(expected_written) || result.count[31:16] != 16'(clean))
      fail($sformatf(
           "FLIP_COUNT %0d written back and %0d invalidated, expected %0d and %0d",
           result.count[15:0],
           result.count[31:16],
           expected_written,
           clean
           ));
    check_errors(dev, ErrHbmWrite, CauseHbmWrite, {line_of(failing), 6'b0},
                 "walk with a failing write");

    // the lines now belong to the home and read as written, or as memory held them when lost
    foreach (full_set[w]) begin
      data_t data;
      cluster_read(dev, full_set[w], data);
    end
    begin
      data_t data;
      cluster_read(dev, failing, data);
    end
    while ((!read_done || misses_done < Victims) && waited++ < 5000) home.wait_cycles(1);
    if (!read_done || misses_done < Victims) fail("the slow read or the misses never completed");
    clear_all(dev);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// beats of one line that meet its failed miss while it is completed: the joined beats (five at
// most) get SLVERR and come first among the reads and among the writes, and beats that come
// after the failure start a new miss
class chc_test_err_failed_miss extends chc_err_burst_test;

  localparam int MaxJoined = 5;

  typedef struct {
    int handle;
    bit write;
    bit no_strobe;
    data_t data;
    strb_t strb;
  } miss_beat_t;

  miss_beat_t beats[$];
  int unsigned windows[string];
  int unsigned next_id;
  int round_index;

  function new(chc_bhome home);
    super.new(home, "err_failed_miss");
  endfunction

  // a single-beat burst of the whole line; writes share one id, so they apply in AW order
  function void send(line_t line, bit write, bit no_strobe);
    miss_beat_t beat;
    axi_ax_t ax;
    data_t data[$];
    strb_t strb[$];
    bit slverr[$] = '{1'b0};
    axi_id_t id = axi_id_t'(8 + next_id % 40);
    if (write) id = no_strobe ? axi_id_t'(60) : axi_id_t'(50);
    else next_id++;
    ax = ax_of(id, {line, 6'b0}, 0, 6, 1);
    beat.write = write;
    beat.no_strobe = no_strobe;
    beat.data = random_data();
    beat.strb = no_strobe ? '0 : random_strb() | 1;
    data.push_back(beat.data);
    strb.push_back(beat.strb);
    beat.handle = cluster.start_axi(dev, write, ax, 1'b0, data, strb, slverr);
    beats.push_back(beat);
  endfunction

  function bit all_accepted();
    foreach (beats[i]) begin
      bit done;
      realtime accepted;
      axi_resp_e resp[$];
      data_t rdata[$];
      realtime times[$];
      cluster.axi_result(beats[i].handle, done, accepted, resp, rdata, times);
      if (accepted < 0) return 0;
    end
    return 1;
  endfunction

  // the time of the first SLVERR answer of the line, -1 before it
  function realtime first_answer();
    realtime first = -1;
    foreach (beats[i]) begin
      bit done;
      realtime accepted;
      axi_resp_e resp[$];
      data_t rdata[$];
      realtime times[$];
      cluster.axi_result(beats[i].handle, done, accepted, resp, rdata, times);
      if (resp.size() != 0 && resp[0] == RespSlvErr && (first < 0 || times[0] < first))
        first = times[0];
    end
    return first;
  endfunction

  // the failing R beat taken, or the GO_ERR at rsp_valid_i
  function realtime failed_at(longint from, bit go_err);
    foreach (port_events[dev][i]) begin
      err_port_event_t ev = port_events[dev][i];
      if (ev.cycle < from) continue;
      if (go_err && ev.kind == PortRsp && ev.op == int'(RspGoErr)) return ev.when;
      if (!go_err && ev.kind == PortHbmReadErr && ev.err) return ev.when;
    end
    return -1;
  endfunction

  function realtime request_after(line_t line, realtime from);
    if (from < 0) return -1;
    foreach (port_events[dev][i])
    if (port_events[dev][i].kind inside {PortHbmRead, PortLineRequest} &&
          port_events[dev][i].line == line && port_events[dev][i].when > from)
      return port_events[dev][i].when;
    return -1;
  endfunction

  function int go_err_index();
    foreach (home.link[dev].rsp_q[i]) if (home.link[dev].rsp_q[i].msg.op == RspGoErr) return i;
    return -1;
  endfunction

  // source 0 and 1 fail the hbm read with SLVERR or DECERR, source 2 makes the home answer GO_ERR
  task round(int early_reads, int early_writes, bit no_strobe_write, int racing,
             bit hold_answers = 0, int source = 0);
    bit go_err = source == 2;
    line_t line = line_of(
        region_addr(go_err ? home_region : local_region, 4096 + 97 * round_index)
    );
    longint start = home.cycle();
    longint release_cycle;
    data_t expected = home.mem_peek(line);
    int left_reads = early_reads;
    int left_writes = early_writes;
    int waited = 0;
    realtime failed;
    realtime answered;
    realtime requested;
    int joined = 0;
    bit early_okay = 0;
    bit okay_seen[2];
    int index = -1;
    string what = $sformatf(
        "round %0d (%s, %0d reads, %0d writes early, %0d racing%s)",
        round_index,
        go_err ? "GO_ERR" : source == 1 ? "DECERR" : "SLVERR",
        early_reads,
        early_writes,
        racing,
        hold_answers ? ", R and B held" : ""
    );
    beats.delete();
    round_index++;

    // beats that reach the cache long before the failure, in random order. The scoreboard
    // takes SLVERR on a line only through the hbm error hook, so a GO_ERR line is announced there.
    if (go_err) begin
      home.refuse_line[line] = 1;
      foreach (home.observers[i]) home.observers[i].hbm_error(dev, 1'b0, line);
    end else begin
      faults[line] = 1;
      home.hbm.fail_next_read(line, source == 1 ? RespDecErr : RespSlvErr);
      home.hbm.read_release[line] = Held;
    end
    while (left_reads + left_writes > 0) begin
      bit write = left_reads == 0 || (left_writes > 0 && $urandom_range(1));
      send(line, write, 1'b0);
      if (write) left_writes--;
      else left_reads--;
      home.wait_cycles(1);
    end
    if (no_strobe_write) send(line, 1'b1, 1'b1);
    while (!all_accepted() || (go_err ? index < 0 : !hbm_read_pending(
        dev, line
    ))) begin
      if (waited++ > 2000) break;
      home.wait_cycles(1);
      if (go_err) begin
        index = go_err_index();
        if (index >= 0) home.link[dev].rsp_q[index].due = Held;
      end
    end
    if (go_err && index < 0) fail($sformatf("%s: the home never answered GO_ERR", what));
    home.wait_cycles(30);

    // beats accepted around the cycle in which the failing R beat is taken; R and B can be held
    // so that a new request for the line goes out before any answer of the failed miss
    if (hold_answers) cluster.set_ready(dev, 0, 0);
    release_cycle = home.cycle() + 12;
    if (go_err) begin
      index = go_err_index();
      if (index >= 0) move_rsp(dev, index, release_cycle);
      home.refuse_line.delete(line);
    end else begin
      home.hbm.read_release[line] = release_cycle;
    end
    wait_until(release_cycle - 6);
    for (int i = 0; i < racing; i++) begin
      send(line, $urandom_range(1), 1'b0);
      home.wait_cycles(1);
    end

    // beats after an answer of the failed miss, and after a new request for the line
    fork
      begin
        waited = 0;
        while (first_answer() < 0 && waited++ < 2000) home.wait_cycles(1);
        send(line, 1'b0, 1'b0);
        home.wait_cycles(1);
        send(line, 1'b1, 1'b0);
      end
      begin
        int polls = 0;
        while (request_after(
            line, failed_at(start, go_err)
        ) < 0 &&
        polls++
        < 2000)
        home.wait_cycles(1);
        send(line, 1'b0, 1'b0);
        home.wait_cycles(1);
        send(line, 1'b1, 1'b0);
        polls = 0;
        while (!all_accepted() && polls++ < 2000) home.wait_cycles(1);
        cluster.set_ready(dev, 100, 100);
      end
    join
    foreach (beats[i]) begin
      bit done = 0;
      int polls = 0;
      while (!done &&
      polls++
      < 3000) begin
        realtime accepted;
        axi_resp_e resp[$];
        data_t rdata[$];
        realtime times[$];
        cluster.axi_result(beats[i].handle, done, accepted, resp, rdata, times);
        if (!done) home.wait_cycles(1);
      end
      if (!done) fail($sformatf("%s: beat %0d never completed", what, i));
    end
    if (!go_err) begin
      home.hbm.read_release.delete(line);
      fault_used({line, 6'b0});
    end

    failed = failed_at(start, go_err);
    answered = first_answer();
    requested = request_after(line, failed);
    if (failed < 0) begin
      fail($sformatf("%s: the failing R beat was never taken", what));
      return;
    end

    // each beat in its window, and the order among the reads and among the writes
    foreach (beats[i]) begin
      bit done;
      realtime accepted;
      axi_resp_e resp[$];
      data_t rdata[$];
      realtime times[$];
      string window;
      bit slverr;
      cluster.axi_result(beats[i].handle, done, accepted, resp, rdata, times);
      if (resp.size() == 0) continue;
      slverr = resp[0] == RespSlvErr;
      if (resp[0] inside {RespExOkay, RespDecErr})
        fail($sformatf("%s: beat %0d answered %s", what, i, resp[0].name()));
      if (times[0] < failed) window = "answered before the failure";
      else if (beats[i].no_strobe) window = "without strobes";
      else if (answered >= 0 && accepted > answered) window = "after an answer of the failed miss";
      else if (requested >= 0 && accepted > requested) window = "after a new request";
      else if (accepted >= failed) window = "either, after the failure";
      else window = "either, before the failure";
      if (windows.exists(window)) windows[window]++;
      else windows[window] = 1;
      if (slverr && window inside {"answered before the failure", "without strobes",
                                   "after an answer of the failed miss", "after a new request"})
        fail($sformatf(
             "%s: beat %0d (%s) joined the failed miss, window '%s'",
             what,
             i,
             beats[i].write ? "write" : "read",
             window
             ));
      if (beats[i].no_strobe) continue;
      if (slverr) begin
        joined++;
        if (okay_seen[beats[i].write])
          fail($sformatf(
               "%s: %s beat %0d joined the failed miss after one that did not",
               what,
               beats[i].write ? "write" : "read",
               i
               ));
      end else begin
        okay_seen[beats[i].write] = 1;
        if (accepted < failed) early_okay = 1;
        if (beats[i].write) expected = chc_merge(expected, beats[i].data, beats[i].strb);
      end
    end
    $display("%s: %s, %0d beats joined of %0d", name, what, joined, beats.size());
    if (joined < 1 || joined > MaxJoined)
      fail($sformatf("%s: %0d beats answered SLVERR by one failed miss", what, joined));
    if (joined == MaxJoined && early_okay) windows["full list and one more"]++;

    // the joined writes left nothing behind, the others applied in AW order
    cluster_read_expect(dev, {line, 6'b0}, expected, {what, ", read back"});
  endtask

  task body();
    string needed[$] = '{
        "answered before the failure",
        "after an answer of the failed miss",
        "after a new request",
        "either, after the failure",
        "either, before the failure",
        "full list and one more"
    };
    setup_regions(region_t'(150 + 5 * $urandom_range(60)));
    windows["full list and one more"] = 0;

    round(6, 0, 1'b1, 6);
    round(3, 3, 1'b1, 6);
    round(1, 0, 1'b1, 8);
    round(0, 1, 1'b0, 8);
    round(2, 1, 1'b1, 8);
    round(4, 1, 1'b0, 6);
    round(5, 2, 1'b0, 4);
    round(1, 1, 1'b0, 10);
    round(6, 0, 1'b0, 2, 1'b1);
    round(1, 1, 1'b1, 6, 1'b1);
    round(6, 0, 1'b1, 4, 1'b0, 2);
    round(2, 2, 1'b1, 8, 1'b1, 2);
    round(3, 3, 1'b0, 6, 1'b0, 1);
    for (int i = 0; i < 6; i++)
      round($urandom_range(4), $urandom_range(3), 1'($urandom_range(1)), 4 + $urandom_range(6),
            1'($urandom_range(1)), $urandom_range(2));

    foreach (windows[w]) $display("%s: %0d beats in window '%s'", name, windows[w], w);
    foreach (needed[i])
      if (!windows.exists(needed[i]) || windows[needed[i]] == 0)
        fail($sformatf("window '%s' never reached", needed[i]));
    restore_regions();
    wait_quiet();
    home.print_stats();
  endtask

endclass

function automatic chc_home_test chc_err_test_create(string name, chc_bhome home);
  case (name)
    "err_first_cause": begin
      chc_test_err_first_cause t = new(home);
      return t;
    end
    "err_burst_causes": begin
      chc_test_err_burst_causes t = new(home);
      return t;
    end
    "err_apb_flip": begin
      chc_test_err_apb_flip t = new(home);
      return t;
    end
    "err_addr": begin
      chc_test_err_addr t = new(home);
      return t;
    end
    "err_exclusive": begin
      chc_test_err_exclusive t = new(home);
      return t;
    end
    "err_write_beats": begin
      chc_test_err_write_beats t = new(home);
      return t;
    end
    "err_flip_count": begin
      chc_test_err_flip_count t = new(home);
      return t;
    end
    "err_failed_miss": begin
      chc_test_err_failed_miss t = new(home);
      return t;
    end
    default: return null;
  endcase
endfunction

typedef class chc_hbm_model;

class chc_bhome;

  // the one home of the testbench, for the checkers
  static chc_bhome current;

  virtual chc_link_if vif[Devices];
  virtual chc_hbm_if hbm_vif;
  chc_home_cfg cfg;
  chc_mem mem;
  chc_hbm_model hbm;
  chc_bhome_link link[Devices];
  chc_home_observer observers[$];
  chc_cluster_api cluster;

  longint cycle_count;
  int unsigned errors;
  string first_error;

  // directory and line transactions
  dir_entry_t dir[line_t];
  chc_home_txn active[line_t];
  chc_home_txn waiting[line_t][$];

  // regions, NoOwner is the home
  int region_owner[Regions];
  bit region_busy[Regions];
  chc_region_op claims[int];

  // host agent
  line_state_e host_states[line_t];
  data_t host_data[line_t];
  chc_home_txn host_posted[$];
  bit watch_host;
  line_t host_touched[$];

  // GO and WbAck sent by a test on purpose to a free tracker or entry
  bit stray_rsp[Devices];

  // instance resets held by the testbench
  int reset_request[Devices];
  int reset_hold[Devices];

  // a reset armed by a test, timed from a snoop of one line to another device
  typedef enum int {
    AtSnoopSent,
    AtResponseDriven,
    AtResponseSampled,
    AtResponseTaken
  } reset_point_e;
  bit reset_armed;
  reset_point_e reset_point;
  line_t reset_line;
  int reset_target;
  int reset_delay;
  int reset_cycles;
  longint reset_due = -1;
  longint reset_fired_at = -1;

  // snoops that a discarded request still had open when its link fell, by line
  int unsigned open_at_abort[line_t];

  // answers held back, and lines refused, for the race tests
  bit hold_grants[Devices];
  bit hold_wbacks[Devices];
  chc_home_held held_grants[Devices][$];
  chc_home_held held_wbacks[Devices][$];
  bit refuse_line[line_t];

  // statistics
  int unsigned snoop_latencies[$];
  longint unsigned stats[string];
  int unsigned line_evictions[line_t];

  function new(virtual chc_link_if vif[Devices], virtual chc_hbm_if hbm_vif, chc_home_cfg cfg);
    this.vif = vif;
    this.hbm_vif = hbm_vif;
    this.cfg = cfg;
    mem = new(cfg.hbm_base);
    foreach (link[dev]) link[dev] = new(dev, vif[dev], this, cfg);
    foreach (region_owner[r]) region_owner[r] = NoOwner;
    hbm = new(hbm_vif, this);
    current = this;
  endfunction

  // environment hooks

  function void add_observer(chc_home_observer observer);
    observers.push_back(observer);
  endfunction

  function void set_cluster(chc_cluster_api cluster);
    this.cluster = cluster;
  endfunction

  function longint cycle();
    return cycle_count;
  endfunction

  function void report_error(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $error("%s", msg);
    foreach (observers[i]) observers[i].protocol_error(msg);
  endfunction

  function int unsigned error_count();
    return errors;
  endfunction

  function data_t mem_peek(line_t line);
    return mem.read(line);
  endfunction

  function void mem_poke(line_t line, data_t data);
    mem.write(line, data);
  endfunction

  function void set_latency(int cycles);
    cfg.latency = cycles;
    cfg.round_trip = 0;
  endfunction

  function void hold_req_credits(int dev, bit hold);
    link[dev].hold_req = hold;
  endfunction

  function void count(string name);
    if (stats.exists(name)) stats[name]++;
    else stats[name] = 1;
  endfunction

  function int unsigned evictions_of(line_t line);
    return line_evictions.exists(line) ? line_evictions[line] : 0;
  endfunction

  function longint unsigned stat(string name);
    return stats.exists(name) ? stats[name] : 0;
  endfunction

  function void reset_stats();
    stats.delete();
    snoop_latencies.delete();
    foreach (link[dev]) link[dev].clear_counts();
  endfunction

  function void record_snoop_latency(int dev, longint cycles);
    snoop_latencies.push_back(int'(cycles));
  endfunction

  function int unsigned max_snoop_latency();
    int unsigned worst = 0;
    foreach (snoop_latencies[i]) if (snoop_latencies[i] > worst) worst = snoop_latencies[i];
    return worst;
  endfunction

  function void print_stats();
    string line = "";
    foreach (stats[name]) line = {line, $sformatf(" %s=%0d", name, stats[name])};
    $display("home stats:%s", line);
    foreach (link[dev]) begin
      $display("home link %0d: req %0d edat %0d srsp %0d rsp %0d fdat %0d snp %0d", dev,
               link[dev].got_req, link[dev].got_edat, link[dev].got_srsp, link[dev].sent_rsp,
               link[dev].sent_fdat, link[dev].sent_snp);
    end
  endfunction

  // what is still open, for a hung test
  function void dump();
    foreach (active[line]) begin
      $display("home: active %s, %0d snoops pending, %0d waiting", active[line].describe(),
               active[line].pending, waiting.exists(line) ? waiting[line].size() : 0);
    end
    foreach (link[dev]) begin
      $display("home: link %0d %s, %0d snoops open, queued rsp %0d fdat %0d snp %0d in %0d", dev,
               link[dev].active ? "up" : "down", link[dev].snoops.num(), link[dev].rsp_q.size(),
               link[dev].fdat_q.size(), link[dev].snp_q.size(), link[dev].in_q.size());
      foreach (link[dev].snoops[tag]) begin
        $display("home:   snoop tag %0d %s line %h sent %0d", tag, link[dev].snoops[tag].op.name(),
                 link[dev].snoops[tag].line, link[dev].snoops[tag].t_sent);
      end
    end
  endfunction

  // queries for tests and checkers

  function dir_entry_t dir_of(line_t line);
    dir_entry_t entry;
    if (dir.exists(line)) return dir[line];
    entry.owner   = NoOwner;
    entry.sharers = '0;
    return entry;
  endfunction

  function void set_dir(line_t line, dir_entry_t entry);
    if (entry.owner == NoOwner && entry.sharers == '0) dir.delete(line);
    else dir[line] = entry;
  endfunction

  static function bit holds(dir_entry_t entry, int agent);
    return entry.owner == agent || entry.sharers[agent];
  endfunction

  function line_state_e host_state(line_t line);
    return host_states.exists(line) ? host_states[line] : StI;
  endfunction

  function int snoops_outstanding(int dev);
    return link[dev].outstanding_snoops();
  endfunction

  function int req_credits_held_by(int dev);
    return link[dev].req_granted;
  endfunction

  function bit link_up(int dev);
    return link[dev].active;
  endfunction

  function bit idle();
    if (active.num() != 0 || waiting.num() != 0 || host_posted.size() != 0) return 0;
    foreach (link[dev]) if (!link[dev].quiet()) return 0;
    return 1;
  endfunction

  function int owner_of_region(region_t region);
    return region_owner[region];
  endfunction

  // main loop

  task run();
    fork
      hbm.run();
      forever begin
        @(posedge vif[0].clk_i);
        cycle_count++;
        foreach (link[dev]) link[dev].sample(cycle_count);
        @(negedge vif[0].clk_i);
        step();
      end
    join
  endtask

  function void step();
    longint now = cycle_count;

    if (reset_armed && reset_point == AtResponseDriven && response_driven()) begin
      reset_armed = 0;
      reset_due   = now;
    end
    if (reset_armed && reset_point == AtResponseTaken && response_due(now)) begin
      reset_armed = 0;
      reset_due   = now;
    end
    if (reset_due >= 0 && reset_due <= now) begin
      reset_request[reset_target] = reset_cycles;
      reset_due = -1;
      reset_fired_at = now;
      count("armed_reset");
    end

    // resets held by the testbench, asserted here so that nothing is driven into them
    foreach (vif[dev]) begin
      if (reset_hold[dev] > 0) begin
        reset_hold[dev]--;
        if (reset_hold[dev] == 0) vif[dev].rst_n = 1'b1;
      end
      if (reset_request[dev] > 0) begin
        vif[dev].rst_n = 1'b0;
        reset_hold[dev] = reset_request[dev];
        reset_request[dev] = 0;
        foreach (observers[i]) observers[i].instance_reset(dev);
        if (link[dev].active) begin
          link[dev].active = 0;
          link[dev].fell   = 1;
        end
      end
    end

    foreach (link[dev]) begin
      if (link[dev].fell) begin
        link[dev].fell = 0;
        link_down(dev);
      end
      if (link[dev].rose) begin
        link[dev].rose = 0;
        link[dev].grant_initial(now);
      end
    end

    while (host_posted.size() != 0) enqueue(host_posted.pop_front());

    foreach (link[dev]) begin
      while (link[dev].in_q.size() != 0 && link[dev].in_q[0].due <= now) begin
        home_in_t entry = link[dev].in_q.pop_front();
        if (entry.is_req) take_request(dev, entry);
        else take_snoop_response(dev, entry.srsp);
      end
    end

    foreach (link[dev]) link[dev].drive(now);
  endfunction

  // inbound messages

  function void take_request(int dev, home_in_t entry);
    req_msg_t req = entry.req;
    // the line goes through a variable because Verilator 5.052 leaves the bits above a packed
    // field unmasked when the field is passed straight to a constructor
    line_t line = req.addr;
    chc_home_txn txn;
    case (req.op)
      ReqRdShared, ReqRdOwn: begin
        if (line_request_pending(dev, req.addr))
          report_error($sformatf("device %0d: second request for line %h", dev, req.addr));
        txn = new(req.op == ReqRdShared ? TxRdShared : TxRdOwn, dev, line);
        txn.tag = req.tag;
        count(req.op.name());
        enqueue(txn);
      end
      ReqCleanEvict, ReqDirtyEvict: begin
        txn = new(req.op == ReqCleanEvict ? TxCleanEvict : TxDirtyEvict, dev, line);
        txn.tag = req.tag;
        txn.data = entry.edat.data;
        // the data beat was missing, which sampling reported, so only the ack is given
        if (req.op == ReqDirtyEvict && !entry.has_edat) txn.kind = TxCleanEvict;
        count(req.op.name());
        line_evictions[line] = evictions_of(line) + 1;
        enqueue(txn);
      end
      ReqRegionClaim, ReqRegionRelease: begin
        count(req.op.name());
        region_request(dev, req.op == ReqRegionClaim, region_t'(req.addr[RegionWidth-1:0]));
      end
      default: report_error($sformatf("device %0d: reserved REQ opcode %0d", dev, req.op));
    endcase
  endfunction

  // a request discarded at a reset may still collect its snoops when the device asks again
  function bit line_request_pending(int dev, line_t line);
    chc_home_txn txn = active.exists(line) ? active[line] : null;
    if (txn != null && txn.agent == dev && !txn.aborted && txn.kind inside {TxRdShared, TxRdOwn})
      return 1;
    if (waiting.exists(line)) begin
      for (int i = 0; i < waiting[line].size(); i++) begin
        if (waiting[line][i].agent == dev && waiting[line][i].kind inside {TxRdShared, TxRdOwn})
          return 1;
      end
    end
    return 0;
  endfunction

  function void take_snoop_response(int dev, srsp_msg_t srsp);
    chc_home_snoop snoop;
    bit legal;
    if (!link[dev].snoops.exists(int'(srsp.tag))) begin
      report_error($sformatf(
                   "device %0d: snoop response with tag %0d that no snoop carries", dev, srsp.tag));
      return;
    end
    snoop = link[dev].snoops[int'(srsp.tag)];
    link[dev].snoops.delete(int'(srsp.tag));
    case (snoop.op)
      SnpInv:   legal = srsp.op == SrspRspI;
      SnpData:  legal = srsp.op inside {SrspRspI, SrspRspS};
      SnpProbe: legal = srsp.op inside {SrspRspI, SrspRspV};
      default:  legal = 0;
    endcase
    if (!legal) begin
      report_error(
          $sformatf(
          "device %0d: %s answered %s for line %h", dev, snoop.op.name(), srsp.op.name(), snoop.line
          ));
    end
    if (snoop.txn == null) begin
      snoop.answered = 1;
      snoop.answer = srsp.op;
      snoop.has_data = srsp.has_data;
      snoop.data = srsp.data;
      return;
    end
    snoop_done(snoop, srsp.op, srsp.has_data, srsp.data);
  endfunction

  function void snoop_done(chc_home_snoop snoop, srsp_op_e op, bit has_data, data_t data);
    dir_entry_t entry = dir_of(snoop.line);
    int dev = snoop.dev;
    bit owner = entry.owner == dev;
    bit sharer = entry.sharers[dev];

    count({"srsp_", op.name()});
    if (snoop.txn.aborted) count("aborted_srsp");
    if (has_data) begin
      if (owner) begin
        mem.write(snoop.line, data);
        count("snoop_data");
        if (snoop.txn.aborted) count("aborted_snoop_data");
      end else begin
        report_error($sformatf(
                     "device %0d: snoop data for line %h that it does not own", dev, snoop.line));
      end
    end

    case (op)
      SrspRspS: begin
        if (owner) begin
          entry.owner = NoOwner;
          entry.sharers[dev] = 1'b1;
        end else if (!sharer) begin
          report_error($sformatf(
                       "device %0d: RspS for line %h that it does not hold", dev, snoop.line));
        end
      end
      SrspRspV: begin
        if (!owner && !sharer)
          report_error($sformatf(
                       "device %0d: RspV for line %h that it does not hold", dev, snoop.line));
      end
      default: begin
        if (owner) entry.owner = NoOwner;
        entry.sharers[dev] = 1'b0;
      end
    endcase
    set_dir(snoop.line, entry);

    snoop.txn.pending--;
    if (snoop.txn.pending == 0) complete(snoop.txn);
  endfunction

  // line transactions, one at a time per line

  function void enqueue(chc_home_txn txn);
    waiting[txn.line].push_back(txn);
    start_line(txn.line);
  endfunction

  function void start_line(line_t line);
    while (!active.exists(
        line
    ) && waiting.exists(
        line
    )) begin
      chc_home_txn txn = waiting[line].pop_front();
      if (waiting[line].size() == 0) waiting.delete(line);
      active[line] = txn;
      begin_txn(txn);
    end
  endfunction

  function bit region_refuses(line_t line);
    return mem.in_window(line) && region_owner[line_region(line)] != NoOwner;
  endfunction

  function void begin_txn(chc_home_txn txn);
    dir_entry_t entry = dir_of(txn.line);
    int dev = txn.agent;

    if (cfg.trace)
      $display(
          "home %0d: start %s, owner %0d sharers %b",
          cycle_count,
          txn.describe(),
          entry.owner,
          entry.sharers
      );
    case (txn.kind)
      TxRdShared, TxRdOwn: begin
        if (region_refuses(txn.line) || refuse_line.exists(txn.line)) begin
          bit own = region_refuses(txn.line) && region_owner[line_region(txn.line)] == dev;
          if (own && !region_busy[line_region(txn.line)])
            report_error($sformatf(
                         "device %0d: home request for line %h of its own region", dev, txn.line));
          count("go_err");
          if (hold_grants[dev]) hold_answer(dev, txn, RspGoErr, GrantS);
          else void'(send_rsp(dev, RspGoErr, GrantS, 1'b0, txn.tag, txn.line, 1'b1));
          finish(txn);
          return;
        end
        if (txn.kind == TxRdShared) begin
          if (holds(entry, dev))
            report_error($sformatf("device %0d: RdShared for line %h that it holds", dev, txn.line
                         ));
          if (entry.owner == HostAgent) host_downgrade(txn.line);
          else if (entry.owner != NoOwner && entry.owner != dev) snoop(entry.owner, SnpData, txn);
        end else begin
          if (entry.owner == dev)
            report_error($sformatf("device %0d: RdOwn for line %h that it owns", dev, txn.line));
          for (int other = 0; other < Devices; other++) begin
            if (other != dev && holds(entry, other)) snoop(other, SnpInv, txn);
          end
          if (holds(entry, HostAgent)) host_invalidate(txn.line);
        end
        if (txn.pending == 0) complete(txn);
      end

      TxCleanEvict, TxDirtyEvict: begin
        if (entry.owner == dev) begin
          entry.owner = NoOwner;
          if (txn.kind == TxDirtyEvict) mem.write(txn.line, txn.data);
        end else if (entry.sharers[dev]) begin
          entry.sharers[dev] = 1'b0;
          if (txn.kind == TxDirtyEvict)
            report_error($sformatf(
                         "device %0d: DirtyEvict for line %h that it shares", dev, txn.line));
        end else begin
          count(txn.kind == TxDirtyEvict ? "stale_dirty" : "stale_clean");
          foreach (observers[i])
          observers[i].stale_writeback(dev, txn.line, txn.kind == TxDirtyEvict);
        end
        set_dir(txn.line, entry);
        if (hold_wbacks[dev]) hold_answer(dev, txn, RspWbAck, GrantS);
        else void'(send_rsp(dev, RspWbAck, GrantS, 1'b0, txn.tag, txn.line, 1'b0));
        finish(txn);
      end

      TxHostRead: begin
        if (host_state(txn.line) != StI) begin
          txn.result = host_data[txn.line];
          count("host_hit");
          finish(txn);
          return;
        end
        if (region_refuses(txn.line)) begin
          txn.refused = 1;
          finish(txn);
          return;
        end
        if (entry.owner != NoOwner && entry.owner != HostAgent)
          snoop(entry.owner, txn.probe ? SnpProbe : SnpData, txn);
        if (txn.pending == 0) complete(txn);
      end

      TxHostWrite: begin
        if (host_state(txn.line) inside {StE, StM}) begin
          host_data[txn.line] = chc_merge(host_data[txn.line], txn.data, txn.strb);
          set_host_state(txn.line, StM);
          count("host_hit");
          finish(txn);
          return;
        end
        if (region_refuses(txn.line)) begin
          txn.refused = 1;
          finish(txn);
          return;
        end
        for (int other = 0; other < Devices; other++) begin
          if (holds(entry, other)) snoop(other, SnpInv, txn);
        end
        if (txn.pending == 0) complete(txn);
      end

      TxHostEvict: begin
        if (holds(entry, HostAgent)) host_invalidate(txn.line);
        finish(txn);
      end

      TxRecall: begin
        for (int other = 0; other < Devices; other++) begin
          if (!holds(entry, other)) continue;
          if (other == txn.agent)
            report_error($sformatf(
                         "device %0d: claims the region of line %h, which it holds", other, txn.line
                         ));
          snoop(other, SnpInv, txn);
        end
        if (holds(entry, HostAgent)) host_invalidate(txn.line);
        if (txn.pending == 0) complete(txn);
      end

      default: ;
    endcase
  endfunction

  function void complete(chc_home_txn txn);
    dir_entry_t entry = dir_of(txn.line);
    int dev = txn.agent;
    logic [Agents-1:0] others;

    if (txn.aborted) count("aborted_done");
    case (txn.kind)
      TxRdShared: begin
        if (!txn.aborted) begin
          if (entry.owner != NoOwner)
            report_error($sformatf(
                         "line %h still owned by agent %0d at a shared grant", txn.line, entry.owner
                         ));
          others = entry.sharers;
          others[dev] = 1'b0;
          if (others == '0) begin
            entry.owner   = dev;
            entry.sharers = '0;
            grant(dev, txn, GrantE);
          end else begin
            entry.sharers[dev] = 1'b1;
            grant(dev, txn, GrantS);
          end
          set_dir(txn.line, entry);
        end
      end

      TxRdOwn: begin
        if (!txn.aborted) begin
          others = entry.sharers;
          others[dev] = 1'b0;
          if (others != '0 || (entry.owner != NoOwner && entry.owner != dev))
            report_error($sformatf("line %h still held by others at an exclusive grant", txn.line));
          entry.owner   = dev;
          entry.sharers = '0;
          set_dir(txn.line, entry);
          grant(dev, txn, GrantE);
        end
      end

      TxHostRead: begin
        if (txn.probe) begin
          txn.result = mem.read(txn.line);
          count("host_probe");
        end else begin
          if (entry.owner != NoOwner)
            report_error($sformatf(
                         "line %h still owned by agent %0d at a host read", txn.line, entry.owner));
          host_data[txn.line] = mem.read(txn.line);
          txn.result = host_data[txn.line];
          if (entry.sharers == '0) begin
            entry.owner = HostAgent;
            set_host_state(txn.line, StE);
          end else begin
            entry.sharers[HostAgent] = 1'b1;
            set_host_state(txn.line, StS);
          end
          set_dir(txn.line, entry);
        end
      end

      TxHostWrite: begin
        if (entry.owner != NoOwner || (entry.sharers & ~(1 << HostAgent)) != '0)
          report_error($sformatf("line %h still held by a device at a host write", txn.line));
        host_data[txn.line] = chc_merge(mem.read(txn.line), txn.data, txn.strb);
        set_host_state(txn.line, StM);
        entry.owner   = HostAgent;
        entry.sharers = '0;
        set_dir(txn.line, entry);
      end

      TxRecall: begin
        txn.region_op.pending--;
        if (txn.region_op.pending == 0 && !txn.region_op.dropped) region_claimed(txn.region_op);
      end

      default: ;
    endcase
    finish(txn);
  endfunction

  function void finish(chc_home_txn txn);
    txn.finished = 1;
    txn.t_end = cycle_count;
    if (cfg.trace)
      $display(
          "home %0d: done %s%s%s",
          cycle_count,
          txn.describe(),
          txn.refused ? " refused" : "",
          txn.kind == TxHostRead ? $sformatf(
              " data %h", txn.result[63:0]
          ) : ""
      );
    if (active.exists(txn.line) && active[txn.line] == txn) active.delete(txn.line);
    if (txn.refused) begin
      count("host_refused");
      foreach (observers[i]) observers[i].host_refused(txn.line, txn.kind == TxHostWrite);
    end else if (txn.kind == TxHostRead) begin
      foreach (observers[i])
      observers[i].host_read_done(txn.line, txn.result, txn.t_start, txn.t_end);
    end else if (txn.kind == TxHostWrite) begin
      foreach (observers[i])
      observers[i].host_write_done(txn.line, txn.data, txn.strb, txn.t_start, txn.t_end);
    end
    start_line(txn.line);
  endfunction

  // messages to the devices

  function void snoop(int dev, snp_op_e op, chc_home_txn txn);
    chc_home_snoop record = new();
    snp_msg_t msg;
    if (!link[dev].active) begin
      report_error($sformatf("directory holds device %0d, whose link is down", dev));
      return;
    end
    for (int i = 0; i < held_grants[dev].size(); i++) begin
      if (held_grants[dev][i].line == txn.line && !held_grants[dev][i].go_sent)
        report_error($sformatf("snoop of line %h ahead of its held GO to device %0d", txn.line, dev
                     ));
    end
    record.dev = dev;
    record.op = op;
    record.line = txn.line;
    record.txn = txn;
    record.tag = link[dev].alloc_tag();
    link[dev].snoops[int'(record.tag)] = record;
    txn.pending++;
    msg.op   = op;
    msg.addr = txn.line;
    msg.tag  = record.tag;
    link[dev].queue_snp(msg, cycle_count);
    count({"snoop_", op.name()});
  endfunction

  function longint send_rsp(int dev, rsp_op_e op, grant_e grant_state, logic err,
                            logic [TrackerWidth-1:0] tag, line_t line, bit is_go);
    rsp_msg_t msg;
    if (!link[dev].active) begin
      count("rsp_dropped");
      return 0;
    end
    msg.op = op;
    msg.grant = grant_state;
    msg.err = err;
    msg.tag = tag;
    return link[dev].queue_rsp(msg, line, is_go, cycle_count);
  endfunction

  function void grant(int dev, chc_home_txn txn, grant_e grant_state);
    dat_msg_t data;
    longint   due;
    if (hold_grants[dev]) begin
      count(grant_state == GrantE ? "go_e" : "go_s");
      hold_answer(dev, txn, RspGo, grant_state);
      return;
    end
    due = send_rsp(dev, RspGo, grant_state, 1'b0, txn.tag, txn.line, 1'b1);
    if (!link[dev].active) return;
    data.tag  = txn.tag;
    data.data = mem.read(txn.line);
    link[dev].queue_fdat(data, due, cycle_count);
    count(grant_state == GrantE ? "go_e" : "go_s");
  endfunction

  // held answers, with the fill data read at the grant as a GO would carry it

  function void hold_answer(int dev, chc_home_txn txn, rsp_op_e op, grant_e grant_state);
    chc_home_held held = new();
    held.line = txn.line;
    held.msg.op = op;
    held.msg.grant = grant_state;
    held.msg.err = 1'b0;
    held.msg.tag = txn.tag;
    held.has_fill = op == RspGo;
    held.fill.tag = txn.tag;
    held.fill.data = mem.read(txn.line);
    if (op == RspWbAck) held_wbacks[dev].push_back(held);
    else held_grants[dev].push_back(held);
  endfunction

  function int find_held(chc_home_held list[$], line_t line);
    foreach (list[i]) if (list[i].line == line) return i;
    return -1;
  endfunction

  function bit grant_held(int dev, line_t line);
    return find_held(held_grants[dev], line) >= 0;
  endfunction

  function bit wback_held(int dev, line_t line);
    return find_held(held_wbacks[dev], line) >= 0;
  endfunction

  // the GO alone goes out, and its data beat stays held
  function void release_go(int dev, line_t line);
    int i = find_held(held_grants[dev], line);
    chc_home_held held;
    if (i < 0 || held_grants[dev][i].go_sent) return;
    held = held_grants[dev][i];
    held.go_due = send_rsp(dev, held.msg.op, held.msg.grant, 1'b0, held.msg.tag, line, 1'b1);
    held.go_sent = 1;
    if (!held.has_fill) held_grants[dev].delete(i);
  endfunction

  function void release_grant(int dev, line_t line);
    int i = find_held(held_grants[dev], line);
    chc_home_held held;
    if (i < 0) return;
    held = held_grants[dev][i];
    if (!held.go_sent) begin
      held.go_due = send_rsp(dev, held.msg.op, held.msg.grant, 1'b0, held.msg.tag, line, 1'b1);
    end else begin
      held.go_due = cycle_count + cfg.latency_out();
    end
    if (held.has_fill && link[dev].active)
      link[dev].queue_fdat(held.fill, held.go_due, cycle_count);
    held_grants[dev].delete(i);
  endfunction

  function void release_grants(int dev);
    while (held_grants[dev].size() != 0) release_grant(dev, held_grants[dev][0].line);
  endfunction

  function void release_wback(int dev, line_t line);
    int i = find_held(held_wbacks[dev], line);
    if (i < 0) return;
    void'(send_rsp(dev, RspWbAck, GrantS, 1'b0, held_wbacks[dev][i].msg.tag, line, 1'b0));
    held_wbacks[dev].delete(i);
  endfunction

  function void release_wbacks(int dev);
    while (held_wbacks[dev].size() != 0) release_wback(dev, held_wbacks[dev][0].line);
  endfunction

  // messages that no state of the device expects
  function void inject_rsp(int dev, rsp_msg_t msg);
    count("injected_rsp");
    void'(link[dev].queue_rsp(msg, '0, 1'b0, cycle_count, 1'b1));
  endfunction

  function void inject_fdat(int dev, dat_msg_t msg);
    count("injected_fdat");
    link[dev].queue_fdat(msg, cycle_count + cfg.latency_out(), cycle_count);
  endfunction

  // a snoop outside the directory, whose answer is kept for the test; a reserved opcode has none
  function chc_home_snoop inject_snoop(int dev, logic [1:0] op, line_t line);
    chc_home_snoop record = new();
    snp_msg_t msg;
    record.dev = dev;
    record.op = snp_op_e'(op);
    record.line = line;
    msg.op = snp_op_e'(op);
    msg.addr = line;
    msg.tag = link[dev].alloc_tag();
    record.tag = msg.tag;
    if (op != 2'd3) link[dev].snoops[int'(msg.tag)] = record;
    link[dev].queue_snp(msg, cycle_count);
    count("injected_snp");
    return record;
  endfunction

  // host agent copies

  function void set_host_state(line_t line, line_state_e state);
    if (state == StI) begin
      host_states.delete(line);
      host_data.delete(line);
    end else begin
      host_states[line] = state;
    end
    if (watch_host) host_touched.push_back(line);
  endfunction

  function void host_downgrade(line_t line);
    dir_entry_t entry = dir_of(line);
    if (host_state(line) == StM) mem.write(line, host_data[line]);
    set_host_state(line, StS);
    entry.owner = NoOwner;
    entry.sharers[HostAgent] = 1'b1;
    set_dir(line, entry);
  endfunction

  function void host_invalidate(line_t line);
    dir_entry_t entry = dir_of(line);
    if (host_state(line) == StM) mem.write(line, host_data[line]);
    set_host_state(line, StI);
    if (entry.owner == HostAgent) entry.owner = NoOwner;
    entry.sharers[HostAgent] = 1'b0;
    set_dir(line, entry);
  endfunction

  // regions

  function void region_request(int dev, bit claim, region_t region);
    if (claim) begin
      if (region_busy[region]) begin
        region_ack(dev, 1'b1);
      end else if (region_owner[region] == NoOwner) begin
        chc_region_op op = new();
        line_t lines[$];
        op.dev = dev;
        op.region = region;
        // the region refuses new requests from here on; copies are recalled
        region_owner[region] = dev;
        region_busy[region] = 1;
        claims[int'(region)] = op;
        foreach (observers[i]) observers[i].region_owner_changed(region, dev);
        foreach (dir[line]) begin
          if (mem.in_window(line) && line_region(line) == region) lines.push_back(line);
        end
        op.pending = lines.size();
        foreach (lines[i]) begin
          chc_home_txn txn = new(TxRecall, dev, lines[i]);
          txn.region_op = op;
          count("recall");
          enqueue(txn);
        end
        if (lines.size() == 0) region_claimed(op);
      end else if (region_owner[region] == dev) begin
        region_ack(dev, 1'b0);
      end else begin
        region_ack(dev, 1'b1);
      end
    end else begin
      if (region_owner[region] == dev && !region_busy[region]) begin
        region_owner[region] = NoOwner;
        foreach (observers[i]) observers[i].region_owner_changed(region, NoOwner);
        region_ack(dev, 1'b0);
      end else begin
        region_ack(dev, 1'b1);
      end
    end
  endfunction

  function void region_claimed(chc_region_op op);
    region_busy[op.region] = 0;
    claims.delete(int'(op.region));
    region_ack(op.dev, 1'b0);
  endfunction

  function void region_ack(int dev, logic err);
    count(err ? "region_err" : "region_ok");
    void'(send_rsp(dev, RspRegionAck, GrantS, err, '0, '0, 1'b0));
  endfunction

  // a device link went down: forget the device
  function void link_down(int dev);
    chc_home_snoop answered[$];
    line_t lines[$];

    count("link_down");
    link[dev].in_q.delete();

    foreach (waiting[line]) lines.push_back(line);
    foreach (lines[i]) begin
      chc_home_txn kept[$];
      for (int j = 0; j < waiting[lines[i]].size(); j++) begin
        if (!waiting[lines[i]][j].from_device(dev)) kept.push_back(waiting[lines[i]][j]);
      end
      if (kept.size() == 0) waiting.delete(lines[i]);
      else waiting[lines[i]] = kept;
    end
    // an active request keeps collecting the snoops it sent, but is never answered
    foreach (active[line]) begin
      if (!active[line].from_device(dev)) continue;
      active[line].aborted = 1;
      open_at_abort[line]  = active[line].pending;
      count("aborted");
      if (active[line].pending != 0) count("aborted_open");
    end

    lines.delete();
    foreach (dir[line]) lines.push_back(line);
    foreach (lines[i]) begin
      dir_entry_t entry = dir[lines[i]];
      if (entry.owner == dev) begin
        entry.owner = NoOwner;
        count("line_lost");
        foreach (observers[k]) observers[k].data_lost(dev, lines[i], mem.read(lines[i]));
      end
      entry.sharers[dev] = 1'b0;
      set_dir(lines[i], entry);
    end

    // own snoops to the device are answered as RspI
    foreach (link[dev].snoops[tag]) answered.push_back(link[dev].snoops[tag]);
    link[dev].snoops.delete();
    foreach (answered[i]) begin
      count("snoop_dropped");
      if (answered[i].txn == null) begin
        answered[i].answered = 1;
        answered[i].answer   = SrspRspI;
        answered[i].has_data = 0;
      end else begin
        snoop_done(answered[i], SrspRspI, 1'b0, '0);
      end
    end

    foreach (region_owner[r]) begin
      if (region_owner[r] == dev) begin
        if (claims.exists(r)) begin
          claims[r].dropped = 1;
          claims.delete(r);
        end
        region_owner[r] = NoOwner;
        region_busy[r]  = 0;
        count("region_reclaimed");
        foreach (observers[k]) observers[k].region_reclaimed(dev, region_t'(r));
      end
    end

    held_grants[dev].delete();
    held_wbacks[dev].delete();
    link[dev].clear();
    hbm.port_reset(dev);
  endfunction

  // reset timed from a snoop

  function void arm_reset(int target, line_t line, reset_point_e point, int delay, int cycles);
    reset_armed = 1;
    reset_point = point;
    reset_line = line;
    reset_target = target;
    reset_delay = delay;
    reset_cycles = cycles < 1 ? 1 : cycles;
    reset_due = -1;
    reset_fired_at = -1;
  endfunction

  function bit reset_fired();
    return !reset_armed && reset_due < 0 && reset_fired_at >= 0;
  endfunction

  // called by the links for every snoop sent and every snoop response sampled
  function void snoop_event(int dev, line_t line, bit response, longint now);
    if (!reset_armed || dev == reset_target || line != reset_line) return;
    if (reset_point == AtSnoopSent && !response || reset_point == AtResponseSampled && response)
    begin
      reset_armed = 0;
      reset_due   = now + reset_delay;
    end
  endfunction

  // the outputs have settled at the falling edge, so this is the response of the coming edge
  function bit response_driven();
    foreach (link[dev]) begin
      if (dev == reset_target || !link[dev].active || vif[dev].srsp_valid !== 1'b1) continue;
      if (snoop_of_line(dev, vif[dev].srsp_msg.tag)) return 1;
    end
    return 0;
  endfunction

  function bit response_due(longint now);
    foreach (link[dev]) begin
      if (dev == reset_target) continue;
      foreach (link[dev].in_q[i]) begin
        if (link[dev].in_q[i].due > now) break;
        if (!link[dev].in_q[i].is_req && snoop_of_line(dev, link[dev].in_q[i].srsp.tag)) return 1;
      end
    end
    return 0;
  endfunction

  function bit snoop_of_line(int dev, snp_tag_t tag);
    return link[dev].snoops.exists(int'(tag)) && link[dev].snoops[int'(tag)].line == reset_line;
  endfunction

  // instance reset, asserted and released on falling edges

  task reset_instance(int dev, int cycles);
    reset_request[dev] = cycles < 1 ? 1 : cycles;
    do @(posedge vif[0].clk_i); while (reset_request[dev] != 0 || reset_hold[dev] != 0);
  endtask

  task reset_all(int cycles);
    foreach (reset_request[dev]) reset_request[dev] = cycles;
    foreach (reset_request[dev]) begin
      while (reset_request[dev] != 0 || reset_hold[dev] != 0) @(posedge vif[0].clk_i);
    end
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge vif[0].clk_i);
  endtask

  // host agent

  task host_op(chc_home_txn txn);
    txn.t_start = cycle_count;
    if (txn.kind inside {TxHostRead, TxHostWrite}) begin
      foreach (observers[i])
      observers[i].host_started(txn.line, txn.kind == TxHostWrite, txn.data, txn.strb);
    end
    host_posted.push_back(txn);
    while (!txn.finished) @(posedge vif[0].clk_i);
  endtask

  task host_read_as(addr_t addr, bit probe, output data_t data, output bit refused);
    chc_home_txn txn = new(TxHostRead, HostAgent, addr[AddrWidth-1:LineOffsetWidth]);
    txn.probe = probe;
    host_op(txn);
    data = txn.refused ? '0 : txn.result;
    refused = txn.refused;
  endtask

  task host_try_read(addr_t addr, output data_t data, output bit refused);
    host_read_as(addr, $urandom_range(99) < cfg.host_probe_pct, data, refused);
  endtask

  task host_read(addr_t addr, output data_t data);
    bit refused;
    host_try_read(addr, data, refused);
  endtask

  task host_try_write(addr_t addr, data_t data, strb_t strb, output bit refused);
    chc_home_txn txn = new(TxHostWrite, HostAgent, addr[AddrWidth-1:LineOffsetWidth]);
    txn.data = data;
    txn.strb = strb;
    host_op(txn);
    refused = txn.refused;
  endtask

  task host_write(addr_t addr, data_t data, strb_t strb);
    bit refused;
    host_try_write(addr, data, strb, refused);
  endtask

  task host_evict(addr_t addr);
    chc_home_txn txn = new(TxHostEvict, HostAgent, addr[AddrWidth-1:LineOffsetWidth]);
    host_op(txn);
  endtask

  // register port of an instance

  bit apb_busy[Devices];

  task apb_access(int dev, bit write, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] wdata,
                  output logic [ApbDataWidth-1:0] rdata, output bit slverr);
    while (apb_busy[dev]) @(posedge vif[dev].clk_i);
    apb_busy[dev] = 1;
    @(negedge vif[dev].clk_i);
    vif[dev].apb_psel = 1'b1;
    vif[dev].apb_penable = 1'b0;
    vif[dev].apb_pwrite = write;
    vif[dev].apb_paddr = addr;
    vif[dev].apb_pwdata = wdata;
    vif[dev].apb_pstrb = '1;
    vif[dev].apb_pprot = '0;
    @(negedge vif[dev].clk_i);
    vif[dev].apb_penable = 1'b1;
    do @(posedge vif[dev].clk_i); while (vif[dev].apb_pready !== 1'b1);
    rdata  = vif[dev].apb_prdata;
    slverr = vif[dev].apb_pslverr;
    @(negedge vif[dev].clk_i);
    vif[dev].apb_psel = 1'b0;
    vif[dev].apb_penable = 1'b0;
    apb_busy[dev] = 0;
  endtask

  task apb_write(int dev, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data,
                 output bit slverr);
    logic [ApbDataWidth-1:0] unused;
    apb_access(dev, 1'b1, addr, data, unused, slverr);
  endtask

  task apb_read(int dev, logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data,
                output bit slverr);
    apb_access(dev, 1'b0, addr, '0, data, slverr);
  endtask

  // lines whose only copy was in a reset instance now read as memory holds them
  function void lines_lost(int dev, line_t lines[$]);
    foreach (lines[i]) begin
      foreach (observers[k]) observers[k].data_lost(dev, lines[i], mem.read(lines[i]));
    end
  endfunction

  function void instance_owner_changed(int dev, region_t region, owner_t owner);
    foreach (observers[i]) observers[i].instance_owner_changed(dev, region, owner);
  endfunction

  // tests of the home, run in place of the environment's own

  extern task run_home_test(string name, output bit handled);

  extern task run_race_test(string name, output bit handled);

endclass

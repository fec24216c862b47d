class hport_test_lanes extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "hr7_fdat_credits": hr7_fdat_credits();
      "link_fall_lanes": link_fall_lanes();
      default: found = 0;
    endcase
  endtask

  // helpers

  // the device holds back its returns of the home's RSP and FDAT credits, and GOs to fresh lines
  // use up what the home still has
  task spend_answer_credits(int d);
    hport_tracker t;
    int waited = 0;
    while (devs[d].rsp_owed.size() != 0 || devs[d].fdat_owed.size() != 0) begin
      cycles(1);
      if (++waited == 200) break;
    end
    devs[d].withhold_rsp  = 1;
    devs[d].withhold_fdat = 1;
    while (devs[d].home_rsp > 0 && devs[d].home_fdat > 0)
      env.dev_req(d, ReqRdShared, host_line(), t);
    if (devs[d].home_rsp != 0)
      error($sformatf("device %0d: the home still holds %0d RSP credits", d, devs[d].home_rsp));
  endtask

  function bit read_in(line_t line, longint since);
    hport_mem_op op = env.mem.first_read(line, since);
    return op != null && op.t_rsp >= 0;
  endfunction

  function bit write_in(line_t line, longint since);
    hport_mem_op found[$];
    env.mem.writes_of(line, since, found);
    return found.size() != 0;
  endfunction

  function int slices_of(line_t lines[$]);
    bit seen[int];
    foreach (lines[i]) seen[line_slice(lines[i])] = 1;
    return seen.num();
  endfunction

  // HR-7: FDAT credits at zero toward one device while its GOs with data and WbAcks wait

  task hr7_fdat_credits();
    int d = 1;
    int go_first = 0;
    line_t read_lines[$];
    line_t evict_lines[$];
    hport_tracker reads[$];
    hport_table_entry evicts[$];
    bit go_slice[int];
    longint start;
    longint released;
    int wbacks_at_zero = 0;
    int wbacks_beside_go = 0;
    int gos_early = 0;
    int last_go = 0;
    int last_wback = 0;
    int wbacks_after = 0;
    int wbacks_of[int];
    int both_waiting = 0;

    void'($value$plusargs("GO_FIRST=%d", go_first));
    bring_up();

    // GOs come from slices 0 to 2 and WbAcks from slices 1 to 3, so two slices hold both
    for (int s = 0; s < 3; s++)
      for (int k = 0; k < 2; k++) begin
        read_lines.push_back(host_line(s));
        go_slice[s] = 1;
      end
    for (int s = 1; s < Slices; s++)
      for (int k = 0; k < 2; k++) begin
        line_t line = host_line(s);
        take(d, line, k == 0 ? StM : StE);
        evict_lines.push_back(line);
      end

    spend_answer_credits(d);
    start = env.cycle + 1;

    for (int phase = 0; phase < 2; phase++) begin
      if ((phase == 0) == (go_first != 0)) begin
        foreach (read_lines[i]) begin
          automatic line_t   line = read_lines[i];
          automatic req_op_e op = i % 2 ? ReqRdOwn : ReqRdShared;
          open_forks++;
          fork
            begin
              hport_tracker t;
              env.dev_req(d, op, line, t);
              open_forks--;
            end
          join_none
        end
        wait_until_in(d, read_lines, 0, start, "memory reads of the waiting GOs");
      end else begin
        foreach (evict_lines[i]) begin
          automatic line_t line = evict_lines[i];
          open_forks++;
          fork
            begin
              hport_table_entry w;
              env.dev_evict(d, line, w);
              open_forks--;
            end
          join_none
        end
        wait_until_in(d, evict_lines, 1, start, "memory writes of the waiting WbAcks");
      end
      cycles(20);
    end

    // everything queued behind the credits
    foreach (read_lines[i]) begin
      bit found = 0;
      foreach (devs[d].trk[k])
      if (devs[d].trk[k] != null && devs[d].trk[k].line == read_lines[i]) begin
        reads.push_back(devs[d].trk[k]);
        found = 1;
      end
      if (!found) error($sformatf("request for line %h not found", read_lines[i]));
    end
    foreach (evict_lines[i])
      foreach (devs[d].wbt[k])
        if (devs[d].wbt[k] != null && devs[d].wbt[k].line == evict_lines[i])
          evicts.push_back(devs[d].wbt[k]);
    if (evicts.size() != evict_lines.size()) error("not every eviction is waiting for its WbAck");
    foreach (reads[i]) if (reads[i].done) error("GO sent without an RSP credit");
    foreach (evicts[i]) if (evicts[i].done) error("WbAck sent without an RSP credit");
    if (devs[d].req_credits != int'(ReqCredits))
      error("requests and evictions have not all entered the home");
    foreach (go_slice[s]) begin
      bit wback = 0;
      foreach (evicts[i]) if (int'(line_slice(evicts[i].line)) == s) wback = 1;
      if (wback) both_waiting++;
    end
    if (both_waiting < 2) error("fewer than two slices hold both a waiting GO and a waiting WbAck");

    // RSP credits return, FDAT stays at zero
    devs[d].withhold_rsp = 0;
    released = env.cycle;
    for (int waited = 0; waited < 400; waited++) begin
      int done = 0;
      cycles(1);
      foreach (evicts[i]) if (evicts[i].done) done++;
      if (done == evicts.size()) break;
    end
    foreach (reads[i]) if (reads[i].done) gos_early++;
    cycles(10);

    // A lane shows its message until the link grants it. With the GOs first, the lane of a slice
    // that has a GO shows that GO, so the slice's WbAcks may wait for FDAT. With the WbAcks
    // first, every lane showed a WbAck before any GO was ready, and that one needs no FDAT.
    foreach (evicts[i]) begin
      int s = line_slice(evicts[i].line);
      if (!wbacks_of.exists(s)) wbacks_of[s] = 0;
      if (!evicts[i].done) continue;
      wbacks_at_zero++;
      wbacks_of[s]++;
      if (go_slice.exists(s)) wbacks_beside_go++;
    end
    foreach (evicts[i]) begin
      int s = line_slice(evicts[i].line);
      if (!evicts[i].done && !go_slice.exists(s))
        error($sformatf(
              "WbAck for line %h of slice %0d, which has no GO for device %0d, did not leave in %0d cycles while FDAT credits were at zero",
              evicts[i].line,
              s,
              d,
              env.cycle - released
              ));
    end
    if (!go_first)
      foreach (wbacks_of[s])
        if (wbacks_of[s] == 0)
          error($sformatf(
                "no WbAck of slice %0d left while FDAT credits were at zero, though its lane showed one before any GO was ready",
                s
                ));
    if (gos_early != 0) error("GO left while the home held no FDAT credit");
    if (devs[d].home_rsp == 0) error("the home held no RSP credit while its GOs waited for FDAT");

    // FDAT credits return, and every GO and WbAck leaves
    devs[d].withhold_fdat = 0;
    released = env.cycle;
    for (int waited = 0; waited < 400; waited++) begin
      int done = 0;
      cycles(1);
      foreach (reads[i]) if (reads[i].done) done++;
      foreach (evicts[i]) if (evicts[i].done) done++;
      if (done == reads.size() + evicts.size()) break;
    end
    foreach (reads[i]) begin
      if (!reads[i].done)
        error($sformatf(
              "GO for line %h (slice %0d) did not leave in %0d cycles after the FDAT credits returned",
              reads[i].line,
              line_slice(
                  reads[i].line
              ),
              env.cycle - released
              ));
      else if (reads[i].t_done - released > last_go) last_go = int'(reads[i].t_done - released);
    end
    foreach (evicts[i]) begin
      if (!evicts[i].done)
        error($sformatf(
              "WbAck for line %h (slice %0d) did not leave in %0d cycles after the FDAT credits returned",
              evicts[i].line,
              line_slice(
                  evicts[i].line
              ),
              env.cycle - released
              ));
      else if (evicts[i].t_done > released) begin
        wbacks_after++;
        if (evicts[i].t_done - released > last_wback)
          last_wback = int'(evicts[i].t_done - released);
      end
    end
    join_forks();
    env.note($sformatf(
             "hr7 %s first: %0d slices held both kinds; %0d of %0d WbAcks from %0d slices left with FDAT at zero, %0d of them beside a waiting GO; after the FDAT return %0d GOs from %0d slices left within %0d cycles, and %0d WbAcks within %0d",
             go_first ? "GOs" : "WbAcks",
             both_waiting,
             wbacks_at_zero,
             evicts.size(),
             slices_of(
                 evict_lines
             ),
             wbacks_beside_go,
             reads.size(),
             slices_of(
                 read_lines
             ),
             last_go,
             wbacks_after,
             last_wback
             ));
    env.finish_checks();
  endtask

  // memory data of each line in, for reads, or memory write accepted, for dirty evictions
  task wait_until_in(int d, line_t lines[$], bit writes, longint since, string what);
    int waited = 0;
    forever begin
      bit all = 1;
      foreach (lines[i]) begin
        if (writes) begin
          bit dirty = 0;
          foreach (devs[d].wbt[k])
          if (devs[d].wbt[k] != null && devs[d].wbt[k].line == lines[i] && devs[d].wbt[k].dirty)
            dirty = 1;
          if (dirty && !write_in(lines[i], since)) all = 0;
        end else if (!read_in(lines[i], since)) begin
          all = 0;
        end
      end
      if (all) return;
      cycles(1);
      if (++waited == 3000) begin
        error($sformatf("%s: not all in after %0d cycles", what, waited));
        return;
      end
    end
  endtask

  // a link falls while the home holds answers and snoops for it

  task wait_walk_end(int d);
    logic [31:0] value;
    bit slverr;
    int reads = 0;
    do begin
      env.reg_read(RegLinkState, value, slverr);
      reads++;
    end while (value[HdrLinkWalkShift+d] && reads < 20000);
    if (value[HdrLinkWalkShift+d]) error($sformatf("directory walk of device %0d did not end", d));
    model.irq_status[HdrIrqWalkDone] = 1'b1;
    model.free_ghosts(d);
  endtask

  task link_fall_lanes();
    int d = 2;
    int others[] = '{0, 1, 3};
    line_t owned[$];
    line_t exclusive[$];
    line_t probed;
    line_t shared;
    line_t dirty;
    line_t own_reads[$];
    line_t evicted[$];
    line_t beside[$];
    data_t dirty_data;
    hport_tracker mine[$];
    hport_table_entry mine_evicts[$];
    hport_tracker dirty_req;
    hport_tracker t;
    longint start;
    longint fell;
    longint risen;
    int answers_held = 0;
    int wbacks_held = 0;
    int snoops_held = 0;
    int beside_open = 0;
    int waiting_at_fall;

    // device 2 never gets an SNP credit before its link falls
    devs[d].give_snp = 0;
    bring_up();

    // lines of device 2 in every slice
    for (int s = 0; s < Slices; s++) begin
      exclusive.push_back(host_line(s));
      take(d, exclusive[s], StE);
      evicted.push_back(host_line(s));
      take(d, evicted[s], StM);
    end
    for (int s = 0; s < Slices; s++) begin
      owned.push_back(host_line(s));
      take(d, owned[s], StE);
    end
    dirty = host_line(1);
    take(d, dirty, StM);
    dirty_data = devs[d].lines[dirty].data;
    probed = host_line(2);
    take(d, probed, StE);
    shared = host_line(3);
    share(4'b0101, shared);

    // lines of the other devices, snooped beside the held snoops
    for (int s = 0; s < Slices; s++) begin
      beside.push_back(host_line(s));
      take(others[s%3], beside[s], StM);
    end
    spend_answer_credits(d);
    start = env.cycle + 1;

    // device 2's own requests and evictions, answered but waiting for RSP credits
    for (int s = 0; s < Slices; s++) begin
      line_t line = host_line(s);
      own_reads.push_back(line);
      mine.push_back(devs[d].request(s % 2 ? ReqRdOwn : ReqRdShared, line));
      mine_evicts.push_back(devs[d].evict(evicted[s]));
    end

    // other agents need snoops of device 2
    for (int s = 0; s < Slices; s++) begin
      automatic line_t line_e = exclusive[s];
      automatic line_t line_o = owned[s];
      automatic int shares = others[s%3];
      automatic int owns = others[(s+1)%3];
      open_forks += 2;
      fork
        begin
          hport_tracker shared_t;
          env.dev_req(shares, ReqRdShared, line_e, shared_t);
          open_forks--;
        end
        begin
          hport_tracker own_t;
          env.dev_req(owns, ReqRdOwn, line_o, own_t);
          open_forks--;
        end
      join_none
    end
    env.own_snoops(dirty);
    dirty_req = devs[3].request(ReqRdOwn, dirty);
    open_forks += 2;
    fork
      begin
        hport_host_op op;
        env.host_read(probed, op);
        open_forks--;
      end
      begin
        hport_host_op op;
        env.host_write(shared, hport_random_data(), hport_random_strb(), op);
        open_forks--;
      end
    join_none

    // all of it has entered the home
    for (int waited = 0; waited < 3000; waited++) begin
      bit all = 1;
      cycles(1);
      foreach (devs[k])
      if (devs[k].req_credits != int'(ReqCredits) || devs[k].out_q.size() != 0) all = 0;
      foreach (own_reads[i]) if (!read_in(own_reads[i], start)) all = 0;
      foreach (evicted[i]) if (!write_in(evicted[i], start)) all = 0;
      if (all) break;
    end
    foreach (evicted[i]) model.clear_device(evicted[i], d);
    cycles(30);

    // snoops of other devices in the same slices go ahead of the held snoops
    foreach (beside[s]) begin
      automatic line_t line = beside[s];
      automatic int owns = others[(s+1)%3];
      open_forks++;
      fork
        begin
          hport_tracker beside_t;
          env.dev_req(owns, ReqRdOwn, line, beside_t);
          open_forks--;
        end
      join_none
    end
    cycles(300);

    // what the home holds for device 2 at the fall
    foreach (mine[i]) if (!mine[i].done && read_in(own_reads[i], start)) answers_held++;
    foreach (mine_evicts[i]) if (!mine_evicts[i].done) wbacks_held++;
    foreach (others[k]) begin
      foreach (devs[others[k]].trk[i]) begin
        hport_tracker pending = devs[others[k]].trk[i];
        if (pending == null || pending.t_sent < 0) continue;
        if (pending.line == dirty) snoops_held++;
        foreach (exclusive[s])
        if (pending.line == exclusive[s] || pending.line == owned[s]) snoops_held++;
        foreach (beside[s]) if (pending.line == beside[s]) beside_open++;
      end
    end
    snoops_held += env.host.reads_open + env.host.writes_open;
    if (devs[d].snoops.size() != 0) error("device 2 got a snoop without an SNP credit");
    if (beside_open != 0)
      error($sformatf(
            "%0d of %0d snoops of other devices, in the slices of the held snoops, did not complete while device 2 held no SNP credit",
            beside_open,
            beside.size()
            ));
    waiting_at_fall = open_forks;

    devs[d].fall();
    fell = devs[d].t_fall;
    model.drop_device(d);

    // others complete, the reset device's dirty data is lost
    begin
      int waited = 0;
      while (!dirty_req.done && waited++ < 3000) cycles(1);
      if (!dirty_req.done) begin
        error("RdOwn of a line that device 2 held in M was not answered after its link fell");
      end else if (dirty_req.go_err || dirty_req.grant != GrantE || dirty_req.data != model.value(
              dirty
          ))
        error($sformatf(
              "RdOwn of line %h after the holder's link fell: go_err %0d grant %0d data %s, expected GrantE and memory %s",
              dirty,
              dirty_req.go_err,
              dirty_req.grant,
              hport_hex(
                  dirty_req.data
              ),
              hport_hex(
                  model.value(dirty)
              )
              ));
      if (env.mem.count(dirty, 1, start) != 0)
        error("the dirty line of the fallen device was written to memory");
      if (dirty_req.done) model.set_entry(dirty, 4'b1000, 1);
      env.free_snoops(dirty);
    end
    join_forks();

    // nothing reaches device 2, its requests and evictions end without answers
    cycles(100);
    foreach (mine[i]) begin
      if (mine[i].done) error($sformatf("device 2 request for line %h was answered", own_reads[i]));
      if (env.mem.count(own_reads[i], 0, start) != 1)
        error($sformatf(
              "discarded request for line %h read memory %0d times, expected once",
              own_reads[i],
              env.mem.count(
                  own_reads[i], 0, start
              )
              ));
    end
    foreach (mine_evicts[i]) begin
      hport_mem_op found[$];
      env.mem.writes_of(evicted[i], start, found);
      if (found.size() != 1 || found[0].t_data >= fell)
        error($sformatf("DirtyEvict of line %h issued before the fall did not complete", evicted[i]
              ));
      else if (found[0].data != mine_evicts[i].data)
        error($sformatf("DirtyEvict of line %h wrote %s", evicted[i], hport_hex(found[0].data)));
      model.write(evicted[i], mine_evicts[i].data);
    end

    // credits only once the link is up and the walk has ended
    cycles(40);
    devs[d].withhold_rsp = 0;
    devs[d].withhold_fdat = 0;
    devs[d].give_snp = cfg.snp_credits;
    devs[d].rise();
    risen = devs[d].t_rise;
    wait_walk_end(d);
    wait_credits(d, 400);
    if (devs[d].t_first_credit <= risen || devs[d].t_first_credit <= env.last_walk_one[d])
      error($sformatf(
            "device 2 got its first credit in cycle %0d, its link rose in %0d and the walk was last seen running in %0d",
            devs[d].t_first_credit,
            risen,
            env.last_walk_one[d]
            ));
    if (devs[d].req_pulses != ReqCredits || devs[d].srsp_pulses != SrspCredits)
      error($sformatf(
            "device 2 got %0d REQ and %0d SRSP credit pulses after it came back, expected %0d and %0d",
            devs[d].req_pulses,
            devs[d].srsp_pulses,
            ReqCredits,
            SrspCredits
            ));

    // the home has forgotten device 2
    foreach (own_reads[i]) env.dev_req(i % 3 == 1 ? 3 : 1, ReqRdOwn, own_reads[i], t);
    env.dev_req(d, ReqRdShared, exclusive[0], t);
    env.dev_req(d, ReqRdOwn, dirty, t);
    if (devs[d].snoops.size() != 0)
      error("device 2 was snooped for a line it held before its reset");

    env.note($sformatf(
             "link fall: %0d GOs, %0d WbAcks and %0d snooping accesses held for device 2 at the fall, %0d accesses of other agents still open then and completed, %0d messages dropped in the fall cycle, first credit %0d cycles after the rise",
             answers_held,
             wbacks_held,
             snoops_held,
             waiting_at_fall,
             devs[d].dropped_after_fall,
             devs[d].t_first_credit - risen
             ));
    if (answers_held != Slices || wbacks_held != Slices || snoops_held < 2 * Slices + 1)
      error("the home did not hold every answer and snoop for device 2 at the fall");
    env.finish_checks();
  endtask

endclass
